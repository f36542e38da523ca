// Formal harness for kfs_dma at the smallest size with a free bus and free sources.
`ifndef DMA_FORMAL_LENGTH_MAX
`define DMA_FORMAL_LENGTH_MAX 512
`endif

module kfs_dma_formal
  import kfs_pkg::*;
(
    input logic clk,

    input kfs_record_ctrl_t                   integrator_dma_ctrl,
    input kfs_record_ctrl_t                   filterbank_dma_ctrl,
    input logic             [RINGS-1:0][31:0] host_tail,
    input logic             [RINGS-1:0][ 7:0] watch_choice,
    input logic                               m_axi_awready,
    input logic                               m_axi_wready,
    input logic                               m_axi_bvalid,
    input logic             [      1:0]       m_axi_bresp
);

  // RESET
  logic       rst_n = 1'b0;
  logic [1:0] reset_count = '0;

  always_ff @(posedge clk) begin
    if (reset_count != 2'd3) begin
      reset_count <= reset_count + 2'd1;
    end
    rst_n <= reset_count == 2'd3;
  end

  // RINGS
  // Both rings are 4 KB, enabled from reset, so every record splits at the ring end.
  kfs_ring_cfg_t [RINGS-1:0] ring;

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      ring[r].enable      = 1'b1;
      ring[r].base        = 52'(r + 1);
      ring[r].size        = 20'd1;
      ring[r].tail        = host_tail[r];
      ring[r].irq_count   = 16'd1;
      ring[r].irq_timeout = '0;
    end
  end

  logic [       RINGS-1:0][31:0] head;
  logic [       RINGS-1:0]       irq;
  logic [       RINGS-1:0]       published_event;
  logic [       RINGS-1:0]       dropped_event;
  logic                          axi_error_event;
  logic                          m_axi_awvalid;
  logic [    AXI_ID_W-1:0]       m_axi_awid;
  logic [  AXI_ADDR_W-1:0]       m_axi_awaddr;
  logic [             7:0]       m_axi_awlen;
  logic [             2:0]       m_axi_awsize;
  logic [             1:0]       m_axi_awburst;
  logic                          m_axi_awlock;
  logic [             3:0]       m_axi_awcache;
  logic [             2:0]       m_axi_awprot;
  logic [             3:0]       m_axi_awqos;
  logic                          m_axi_wvalid;
  logic [  AXI_DATA_W-1:0]       m_axi_wdata;
  logic [AXI_DATA_W/8-1:0]       m_axi_wstrb;
  logic                          m_axi_wlast;
  logic                          m_axi_bready;

  kfs_dma #(
      .LOG2_POINTS(10)
  ) u_dma (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ring                    (ring),
      .integrator_dma_ctrl     (integrator_dma_ctrl),
      .integrator_dma_data     ('0),
      .integrator_dma_header   ('0),
      .filterbank_dma_ctrl     (filterbank_dma_ctrl),
      .filterbank_dma_data     ('0),
      .filterbank_dma_header   ('0),
      .dma_ctrl_head           (head),
      .dma_ctrl_irq            (irq),
      .dma_ctrl_published_event(published_event),
      .dma_ctrl_dropped_event  (dropped_event),
      .dma_ctrl_axi_error_event(axi_error_event),
      .m_axi_awvalid           (m_axi_awvalid),
      .m_axi_awready           (m_axi_awready),
      .m_axi_awid              (m_axi_awid),
      .m_axi_awaddr            (m_axi_awaddr),
      .m_axi_awlen             (m_axi_awlen),
      .m_axi_awsize            (m_axi_awsize),
      .m_axi_awburst           (m_axi_awburst),
      .m_axi_awlock            (m_axi_awlock),
      .m_axi_awcache           (m_axi_awcache),
      .m_axi_awprot            (m_axi_awprot),
      .m_axi_awqos             (m_axi_awqos),
      .m_axi_wvalid            (m_axi_wvalid),
      .m_axi_wready            (m_axi_wready),
      .m_axi_wdata             (m_axi_wdata),
      .m_axi_wstrb             (m_axi_wstrb),
      .m_axi_wlast             (m_axi_wlast),
      .m_axi_bvalid            (m_axi_bvalid),
      .m_axi_bready            (m_axi_bready),
      .m_axi_bid               ('0),
      .m_axi_bresp             (m_axi_bresp)
  );

  // BUS MODEL
  // The slave answers only bursts whose last data beat it has taken.
  logic [6:0] accepted;  // AW handshakes not yet answered
  logic [6:0] completed;  // bursts with WLAST taken, not yet answered
  logic       b_fire;
  logic       aw_fire;
  logic       w_last_fire;

  assign aw_fire     = m_axi_awvalid && m_axi_awready;
  assign w_last_fire = m_axi_wvalid && m_axi_wready && m_axi_wlast;
  assign b_fire      = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted  <= '0;
      completed <= '0;
    end else begin
      accepted  <= accepted + 7'(aw_fire) - 7'(b_fire);
      completed <= completed + 7'(w_last_fire) - 7'(b_fire);
    end
  end

  // HOST
  // The host starts both rings at an aligned tail inside the ring, and later
  // moves each tail only up to the published head.
  logic [RINGS-1:0][31:0] tail_q;

  always_ff @(posedge clk) begin
    tail_q <= host_tail;
  end

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      assume (host_tail[r] < 32'd4096 && host_tail[r][3:0] == 4'd0);
      if (reset_count == 2'd3) begin
        assume (host_tail[r] == tail_q[r] || host_tail[r] == head[r]);
      end
    end
  end

  // SOURCES
  // Records are short, so that whole records pass inside the bound. Data and
  // headers are tied to zero at the instance because no property reads them,
  // which keeps the solver off the wide datapath.
  always_comb begin
    assume (integrator_dma_ctrl.length <= 24'(`DMA_FORMAL_LENGTH_MAX));
    assume (filterbank_dma_ctrl.length <= 24'(`DMA_FORMAL_LENGTH_MAX));
  end

  // SLAVE
  // A response follows the last data beat of its burst, and is held with its
  // code until it is taken.
  logic       b_hold_q;
  logic [1:0] b_resp_q;

  always_ff @(posedge clk) begin
    b_hold_q <= rst_n && m_axi_bvalid && !m_axi_bready;
    b_resp_q <= m_axi_bresp;
  end

  always_comb begin
    if (rst_n) begin
      assume (!m_axi_bvalid || completed != 0);
      if (b_hold_q) begin
        assume (m_axi_bvalid && m_axi_bresp == b_resp_q);
      end
    end
  end

  // RING VIEW
  logic [RINGS-1:0] publish;
  logic [RINGS-1:0] ring_start;
  logic [RINGS-1:0] slot_ready;

  assign publish[0]    = u_dma.u_ring0.publish;
  assign publish[1]    = u_dma.u_ring1.publish;
  assign ring_start[0] = u_dma.u_ring0.start_ring;
  assign ring_start[1] = u_dma.u_ring1.start_ring;
  // A publication takes a closed slot that is not aborted, and every slot it
  // passes over is aborted.
  always_comb begin
    slot_ready[0] = u_dma.u_ring0.publish_offset < u_dma.u_ring0.issued_slots
                  && u_dma.u_ring0.slot_q[u_dma.u_ring0.publish_next_ptr[3:0]].closed
                  && !u_dma.u_ring0.slot_q[u_dma.u_ring0.publish_next_ptr[3:0]].aborted;
    slot_ready[1] = u_dma.u_ring1.publish_offset < u_dma.u_ring1.issued_slots
                  && u_dma.u_ring1.slot_q[u_dma.u_ring1.publish_next_ptr[3:0]].closed
                  && !u_dma.u_ring1.slot_q[u_dma.u_ring1.publish_next_ptr[3:0]].aborted;
    for (int i = 0; i < 16; i++) begin
      if (5'(i) < u_dma.u_ring0.publish_offset
          && !u_dma.u_ring0.slot_q[4'(u_dma.u_ring0.publish_ptr_q[3:0] + 4'(i))].aborted) begin
        slot_ready[0] = 1'b0;
      end
      if (5'(i) < u_dma.u_ring1.publish_offset
          && !u_dma.u_ring1.slot_q[4'(u_dma.u_ring1.publish_ptr_q[3:0] + 4'(i))].aborted) begin
        slot_ready[1] = 1'b0;
      end
    end
  end

  // HISTORY
  logic                        rst_q;
  logic                        started_q;
  logic [     RINGS-1:0][31:0] head_q;
  logic [     RINGS-1:0]       publish_q;
  logic [     RINGS-1:0]       ring_start_q;
  logic                        aw_hold_q;
  logic [AXI_ADDR_W-1:0]       aw_addr_q;
  logic [           7:0]       aw_len_q;

  always_ff @(posedge clk) begin
    rst_q        <= rst_n;
    started_q    <= rst_q;
    head_q       <= head;
    publish_q    <= publish;
    ring_start_q <= ring_start;
    aw_hold_q    <= rst_n && m_axi_awvalid && !m_axi_awready;
    aw_addr_q    <= m_axi_awaddr;
    aw_len_q     <= m_axi_awlen;
  end

  // WATCHED WORD
  // One free word of each ring is followed from write to publication. Its
  // latest write must have returned OKAY, after the record that holds it was
  // admitted, before head moves past it.
  logic [RINGS-1:0][7:0] watch_word;
  logic [RINGS-1:0][7:0] watch_first;
  logic [RINGS-1:0]      watch_pending;  // the latest write of the word has no response yet
  logic [RINGS-1:0][5:0] watch_ahead;  // responses due before that write's
  logic [RINGS-1:0]      watch_written;  // the latest write returned OKAY
  logic [RINGS-1:0]      watch_covered;
  logic [RINGS-1:0]      watch_admitted;
  logic [RINGS-1:0]      watch_published;
  logic [RINGS-1:0][7:0] head_word_q;
  logic [RINGS-1:0][7:0] head_word;
  logic [RINGS-1:0]      admit;
  logic [RINGS-1:0][7:0] admit_start;
  logic [RINGS-1:0][7:0] admit_end;
  logic [      7:0]      aw_word;
  logic                  b_okay;

  assign watch_word = watch_choice;
  assign aw_word = m_axi_awaddr[11:4];
  assign b_okay = b_fire && !m_axi_bresp[1];
  assign admit[0] = u_dma.u_ring0.alloc_valid;
  assign admit[1] = u_dma.u_ring1.alloc_valid;
  assign admit_start[0] = u_dma.u_ring0.alloc_start[7:0];
  assign admit_start[1] = u_dma.u_ring1.alloc_start[7:0];
  assign admit_end[0] = u_dma.u_ring0.alloc_end[7:0];
  assign admit_end[1] = u_dma.u_ring1.alloc_end[7:0];

  // A word lies in [first, end) of a ring of 256 words, the range wrapping at
  // the ring end, and an empty range when first equals end.
  function automatic logic in_range(logic [7:0] word, logic [7:0] first, logic [7:0] last);
    logic [7:0] distance;
    logic [7:0] span;
    distance = word - first;
    span = last - first;
    return distance < span;
  endfunction

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      head_word[r] = head[r][11:4];
      watch_covered[r] = aw_fire && m_axi_awaddr[13:12] == 2'(r + 1)
                       && aw_word <= watch_word[r] && watch_word[r] <= aw_word + 8'(m_axi_awlen);
      watch_admitted[r] = admit[r] && in_range(watch_word[r], admit_start[r], admit_end[r]);
      watch_published[r] = in_range(watch_word[r], head_word_q[r], head_word[r]);
    end
  end

  always_ff @(posedge clk) begin
    watch_first <= watch_choice;
    head_word_q <= head_word;
    if (!rst_n) begin
      watch_pending <= '0;
      watch_ahead   <= '0;
      watch_written <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        if (watch_covered[r]) begin
          watch_pending[r] <= 1'b1;
          watch_ahead[r]   <= 6'(accepted) - 6'(b_fire);
          watch_written[r] <= 1'b0;
        end else if (b_fire && watch_pending[r]) begin
          if (watch_ahead[r] == 0) begin
            watch_pending[r] <= 1'b0;
            watch_written[r] <= !m_axi_bresp[1];
          end else begin
            watch_ahead[r] <= watch_ahead[r] - 6'd1;
          end
        end
        if (watch_admitted[r] || (rst_q && watch_published[r])) begin
          watch_written[r] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (reset_count != 2'd0) begin
      assume (watch_choice == watch_first);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      // Outstanding-write tracking
      assert (accepted <= 7'(AXI_OUTSTANDING_MAX));
      assert (7'(u_dma.outstanding) == accepted + 7'(m_axi_awvalid));
      assert (!b_fire || accepted != 0);

      for (int r = 0; r < RINGS; r++) begin
        // Record atomicity
        if (publish[r]) begin
          assert (b_okay && slot_ready[r]);
        end
        if (started_q && head[r] != head_q[r]) begin
          assert (publish_q[r] || ring_start_q[r]);
        end
        if (started_q && watch_published[r] && !ring_start_q[r]) begin
          assert (watch_written[r]);
        end
        assert (head[r][3:0] == 4'd0);
        assert (head[r] < 32'd4096);
      end

      // Address channel
      if (aw_hold_q) begin
        assert (m_axi_awvalid && m_axi_awaddr == aw_addr_q && m_axi_awlen == aw_len_q);
      end
      if (m_axi_awvalid) begin
        assert (13'(m_axi_awaddr[11:0]) + ((13'(m_axi_awlen) + 13'd1) << 4) <= 13'd4096);
      end
    end else begin
      assert (!m_axi_awvalid && !m_axi_wvalid);
    end
  end

endmodule
