// Protocol and invariant assertions for kfs_dma, bound from the testbench.
/* verilator lint_off SYNCASYNCNET */  // reset both disables properties and clears the bus model
module kfs_dma_checker
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT,
    localparam int unsigned POINTS = 1 << LOG2_POINTS,
    localparam int unsigned FIFO0_WORDS = (5 * POINTS / 128 > 64) ? 5 * POINTS / 128 : 64,
    localparam int unsigned FIFO1_WORDS = (POINTS / 128 > 128) ? POINTS / 128 : 128
) (
    input logic clk,
    input logic rst_n,

    // AXI
    input logic                    m_axi_awvalid,
    input logic                    m_axi_awready,
    input logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [             7:0] m_axi_awlen,
    input logic [             2:0] m_axi_awsize,
    input logic [             1:0] m_axi_awburst,
    input logic [    AXI_ID_W-1:0] m_axi_awid,
    input logic                    m_axi_wvalid,
    input logic                    m_axi_wready,
    input logic [  AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    input logic                    m_axi_wlast,
    input logic                    m_axi_bvalid,
    input logic                    m_axi_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [             1:0] m_axi_bresp,    // only the error bit matters
    /* verilator lint_on UNUSEDSIGNAL */

    // INTERNAL VIEW
    input logic [      5:0]       outstanding,
    input logic [RINGS-1:0][15:0] fifo_occupancy,
    input logic [RINGS-1:0]       fifo_write,
    input logic [RINGS-1:0][ 2:0] fifo_write_count,
    input logic [RINGS-1:0]       fifo_read,
    input logic [RINGS-1:0]       burst_claim,
    input logic [RINGS-1:0][ 4:0] burst_claim_count,
    input logic [RINGS-1:0][15:0] fifo_unclaimed,
    input logic [RINGS-1:0]       head_move,
    input logic [RINGS-1:0]       ring_start,
    input logic [RINGS-1:0][31:0] dma_ctrl_head,

    // PUBLICATION VIEW
    input kfs_ring_cfg_t [RINGS-1:0] ring,
    input logic          [RINGS-1:0] offer_accept,
    input logic          [RINGS-1:0] offer_last,
    input logic          [RINGS-1:0] publish,
    input logic                      flush
);

  // RESET
  // Valids come from reset flops, so they are low whenever reset is asserted.
  // Sampled on the falling edge, after the first rising edge has reset them.
  always @(negedge clk) begin
    if (!rst_n) begin
      assert (!m_axi_awvalid && !m_axi_wvalid)
      else $error("AXI valid high during reset");
    end
  end

  // ADDRESS CHANNEL
  property p_aw_stable;
    @(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
        m_axi_awaddr
    ) && $stable(
        m_axi_awlen
    );
  endproperty
  a_aw_stable :
  assert property (p_aw_stable);

  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01 && m_axi_awid == '0
          && m_axi_awlen < 8'd16 && m_axi_awaddr[3:0] == 4'd0);

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> 13'(m_axi_awaddr[11:0]) + ((13'(m_axi_awlen) + 13'd1) << 4) <= 13'd4096);

  // DATA CHANNEL
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));

  a_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> &m_axi_wstrb);

  // WLAST on beat AWLEN, and no data beat ahead of its address
  logic [7:0] aw_len_queue  [$];
  logic [7:0] w_beat;
  logic       w_expect_last;
  logic       w_has_burst;

  always_comb begin
    w_has_burst   = aw_len_queue.size() != 0;
    w_expect_last = w_has_burst && w_beat == aw_len_queue[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_len_queue.delete();
      w_beat <= '0;
    end else begin
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wlast) begin
          w_beat <= '0;
          void'(aw_len_queue.pop_front());
        end else begin
          w_beat <= w_beat + 8'd1;
        end
      end
      if (m_axi_awvalid && m_axi_awready) begin
        aw_len_queue.push_back(m_axi_awlen);
      end
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> w_has_burst);

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && w_has_burst |-> m_axi_wlast == w_expect_last);

  // OUTSTANDING BURSTS
  int unsigned accepted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted <= 0;
    end else begin
      accepted <= accepted + 32'(m_axi_awvalid && m_axi_awready)
                - 32'(m_axi_bvalid && m_axi_bready && accepted != 0);
    end
  end

  a_outstanding_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      accepted <= AXI_OUTSTANDING_MAX && outstanding <= 6'(AXI_OUTSTANDING_MAX));

  // The internal count includes the address that is being presented
  a_outstanding_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(outstanding) == accepted + 32'(m_axi_awvalid));

  // RESPONSE WITH NO BURST OUTSTANDING
  // The slave breaks the protocol. The DMA recovers as from an error response
  // and counts the response against no burst, so its count stays at zero.
  logic stray_response;

  assign stray_response = m_axi_bvalid && m_axi_bready && accepted == 0;

  a_stray_publishes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) stray_response |-> publish == '0);

  a_stray_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      kfs_dma.u_axi_write.response_empty_q == (accepted == 0));

  a_stray_is_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      stray_response |=> kfs_dma.dma_ctrl_axi_error_event);

  a_stray_keeps_count :
  assert property (@(posedge clk) disable iff (!rst_n) stray_response |=> outstanding == $past(
      outstanding
  ) + 6'($past(
      |offer_accept
  )));

  // FIFOS
  a_fifo0_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_write[0] |-> 32'(fifo_occupancy[0]) + 32'(fifo_write_count[0]) <= FIFO0_WORDS);

  a_fifo1_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_write[1] |-> 32'(fifo_occupancy[1]) + 32'(fifo_write_count[1]) <= FIFO1_WORDS);

  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    a_fifo_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_read[r] |-> fifo_occupancy[r] != 0);

    // A burst is cut only from words already in the FIFO
    a_claim_in_fifo :
    assert property (@(posedge clk) disable iff (!rst_n)
        burst_claim[r] |-> fifo_unclaimed[r] >= 16'(burst_claim_count[r])
            && burst_claim_count[r] != 0 && burst_claim_count[r] <= 5'd16);

    // Head moves only on an OKAY response or at a ring start
    a_publish_okay :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_move[r] |-> m_axi_bvalid && m_axi_bready && !m_axi_bresp[1]);

    a_head_steady :
    assert property (@(posedge clk) disable iff (!rst_n)
        !head_move[r] && !ring_start[r] |=> $stable(
        dma_ctrl_head[r]
    ));

    a_head_aligned :
    assert property (@(posedge clk) disable iff (!rst_n) dma_ctrl_head[r][3:0] == 4'd0);

    a_publish_last_burst :
    assert property (@(posedge clk) disable iff (!rst_n)
        publish[r] |-> response_tags.size() != 0 && response_tags[0].ring == 1'(r)
            && response_tags[0].last);

    a_publish_after_recovery :
    assert property (@(posedge clk) disable iff (!rst_n) publish[r] |-> !error_since_flush);

    a_publish_written :
    assert property (@(posedge clk) disable iff (!rst_n) !published_unwritten[r]);
  end

  a_publish_slot0 :
  assert property (@(posedge clk) disable iff (!rst_n) publish[0] |-> publish_target_ready(0));

  a_publish_slot1 :
  assert property (@(posedge clk) disable iff (!rst_n) publish[1] |-> publish_target_ready(1));

  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush |-> accepted == 0 && !m_axi_awvalid && !m_axi_wvalid);

  a_no_offer_after_error :
  assert property (@(posedge clk) disable iff (!rst_n) error_since_flush |-> offer_accept == '0);

  // PUBLICATION
  // Every burst carries its ring and last flag in AW order, so the response
  // that publishes can be checked against the burst it answers.
  typedef struct packed {
    logic                  ring;
    logic                  last;
    logic [7:0]            len;
    logic [AXI_ADDR_W-1:0] addr;
  } burst_tag_t;

  burst_tag_t address_tag;
  burst_tag_t response_tags     [$];
  logic       error_since_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_tags.delete();
      error_since_flush <= 1'b0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        response_tags.push_back('{ring: address_tag.ring, last: address_tag.last,
                                len: m_axi_awlen, addr: m_axi_awaddr});
      end
      if (m_axi_bvalid && m_axi_bready && response_tags.size() != 0) begin
        void'(response_tags.pop_front());
      end
      if (m_axi_bvalid && m_axi_bready && (m_axi_bresp[1] || stray_response)) begin
        error_since_flush <= 1'b1;
      end else if (flush) begin
        error_since_flush <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (|offer_accept) begin
      address_tag.ring <= offer_accept[1];
      address_tag.last <= offer_last[offer_accept[1]];
    end
  end

  // A publication takes the first issued slot that is not aborted, and that
  // slot is closed.
  function automatic logic publish_target_ready(int r);
    if (r == 0) begin
      return kfs_dma.u_ring0.publish_offset < kfs_dma.u_ring0.issued_slots
          && kfs_dma.u_ring0.slot_q[kfs_dma.u_ring0.publish_next_ptr[3:0]].closed
          && !kfs_dma.u_ring0.slot_q[kfs_dma.u_ring0.publish_next_ptr[3:0]].aborted;
    end
    return kfs_dma.u_ring1.publish_offset < kfs_dma.u_ring1.issued_slots
        && kfs_dma.u_ring1.slot_q[kfs_dma.u_ring1.publish_next_ptr[3:0]].closed
        && !kfs_dma.u_ring1.slot_q[kfs_dma.u_ring1.publish_next_ptr[3:0]].aborted;
  endfunction

  // Each ring word is marked when a write of it returns OKAY, and unmarked
  // when a record that holds it is admitted and when it is published. Every
  // word that head passes must be marked.
  logic [RINGS-1:0][31:0] ring_words;
  bit                     written             [RINGS][int unsigned];
  logic [RINGS-1:0]       published_unwritten;
  logic [RINGS-1:0]       head_move_q;
  logic [RINGS-1:0][27:0] head_before_q;
  logic [RINGS-1:0]       admit;
  logic [RINGS-1:0][27:0] admit_start;
  logic [RINGS-1:0][27:0] admit_end;

  assign ring_words[0]  = {ring[0].size, 8'b0};
  assign ring_words[1]  = {ring[1].size, 8'b0};
  assign admit[0]       = kfs_dma.u_ring0.alloc_valid;
  assign admit[1]       = kfs_dma.u_ring1.alloc_valid;
  assign admit_start[0] = kfs_dma.u_ring0.alloc_start;
  assign admit_start[1] = kfs_dma.u_ring1.alloc_start;
  assign admit_end[0]   = kfs_dma.u_ring0.alloc_end;
  assign admit_end[1]   = kfs_dma.u_ring1.alloc_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < RINGS; r++) begin
        written[r].delete();
      end
      published_unwritten <= '0;
      head_move_q         <= '0;
      head_before_q       <= '0;
    end else begin
      published_unwritten <= '0;
      for (int r = 0; r < RINGS; r++) begin
        if (admit[r]) begin
          for (
              int unsigned w = admit_start[r];
              w != admit_end[r];
              w = (w + 1 == ring_words[r]) ? 0 : w + 1
          ) begin
            written[r].delete(w);
          end
        end
        if (head_move_q[r]) begin
          for (
              int unsigned w = head_before_q[r];
              w != dma_ctrl_head[r][31:4];
              w = (w + 1 == ring_words[r]) ? 0 : w + 1
          ) begin
            if (!written[r].exists(w)) begin
              published_unwritten[r] <= 1'b1;
            end
            written[r].delete(w);
          end
        end
      end
      if (m_axi_bvalid && m_axi_bready && !m_axi_bresp[1] && response_tags.size() != 0) begin
        for (int unsigned i = 0; i <= response_tags[0].len; i++) begin
          written[response_tags[0].ring][32'((response_tags[0].addr
              - {ring[response_tags[0].ring].base, 12'b0}) >> 4) + i] = 1'b1;
        end
      end
      head_move_q   <= head_move;
      head_before_q <= {dma_ctrl_head[1][31:4], dma_ctrl_head[0][31:4]};
    end
  end

endmodule
