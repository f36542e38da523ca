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
    input logic [    AXI_ID_W-1:0] m_axi_bid,
    input logic [             1:0] m_axi_bresp,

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
    input logic                   dma_ctrl_axi_error_event,
    input logic                   dma_ctrl_axi_halted,

    // PUBLICATION VIEW
    input kfs_ring_cfg_t [RINGS-1:0] ring,
    input logic          [RINGS-1:0] offer_valid,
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

  // OUTSTANDING BURSTS AND RESPONSE LEGALITY
  // A response answers the oldest waiting burst when that burst had its AW
  // and WLAST handshakes in earlier cycles, with BID 0 and BRESP not EXOKAY.
  // Anything else halts the DMA, and from then on no response answers.
  int unsigned accepted;  // AW handshakes minus answering responses
  int unsigned completed;  // bursts with WLAST taken, not yet answered
  logic        b_handshake;
  logic        legal_response;
  logic        protocol_error;
  logic        halted_seen;

  assign b_handshake = m_axi_bvalid && m_axi_bready;
  assign legal_response = b_handshake && !halted_seen && accepted != 0 && completed != 0
                        && m_axi_bid == '0 && m_axi_bresp != 2'b01;
  assign protocol_error = b_handshake && !halted_seen && !legal_response;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted    <= 0;
      completed   <= 0;
      halted_seen <= 1'b0;
    end else begin
      accepted <= accepted + 32'(m_axi_awvalid && m_axi_awready) - 32'(legal_response);
      completed <= completed + 32'(m_axi_wvalid && m_axi_wready && m_axi_wlast)
                 - 32'(legal_response);
      if (protocol_error) begin
        halted_seen <= 1'b1;
      end
    end
  end

  // Exact count until the halt, never below zero
  a_count_positive :
  assert property (@(posedge clk) disable iff (!rst_n)
      kfs_dma.u_axi_write.b_answer |-> outstanding != 0 && completed != 0);

  a_answer_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      kfs_dma.u_axi_write.b_answer == legal_response);

  // HALT
  a_halt_flag :
  assert property (@(posedge clk) disable iff (!rst_n) dma_ctrl_axi_halted == halted_seen);

  a_halt_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      protocol_error |=> dma_ctrl_axi_error_event && dma_ctrl_axi_halted);

  a_halt_no_event :
  assert property (@(posedge clk) disable iff (!rst_n) halted_seen |=> !dma_ctrl_axi_error_event);

  a_halt_no_publish :
  assert property (@(posedge clk) disable iff (!rst_n)
      halted_seen || protocol_error |-> publish == '0 && head_move == '0 && ring_start == '0);

  a_halt_head :
  assert property (@(posedge clk) disable iff (!rst_n) halted_seen |=> $stable(dma_ctrl_head));

  a_halt_no_offer :
  assert property (@(posedge clk) disable iff (!rst_n) halted_seen |-> offer_accept == '0);

  // A burst taken in the protocol error's own cycle is presented in the next
  a_halt_no_new_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      halted_seen && !m_axi_awvalid |=> !m_axi_awvalid);

  // The W channel sends the data of every accepted burst, also after a halt
  int unsigned w_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_wait <= 0;
    end else if (m_axi_wvalid || aw_len_queue.size() == 0) begin
      w_wait <= 0;
    end else begin
      w_wait <= w_wait + 1;
    end
  end

  a_w_progress :
  assert property (@(posedge clk) disable iff (!rst_n) w_wait < 16);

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
      stray_response && !halted_seen |=> dma_ctrl_axi_error_event);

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

  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush |-> (accepted == 0 || halted_seen) && !m_axi_awvalid && !m_axi_wvalid);

  a_no_offer_after_error :
  assert property (@(posedge clk) disable iff (!rst_n) error_since_flush |-> offer_accept == '0);

  // RING VIEW
  // The slot table, burst former and recovery state of both rings, and the
  // write engine, read by hierarchical reference.
  `include "kfs_dma_ring_view.svh"

  `KFS_DMA_RING_VIEW(0, kfs_dma.u_ring0)
  `KFS_DMA_RING_VIEW(1, kfs_dma.u_ring1)
  `undef KFS_DMA_RING_VIEW

  // PUBLICATION
  // Every burst carries its ring and last flag in AW order, so the response
  // that publishes can be checked against the burst it answers. The queue is
  // kept in the written-word block below.
  typedef struct packed {
    logic                  ring;
    logic                  last;
    logic [4:0]            slot;        // publish-order pointer of the record slot
    logic [31:0]           generation;  // allocations of the slot's entry before this record
    logic [20:0]           seq;         // record offset of the first word, payload words first
    logic [7:0]            len;
    logic [AXI_ADDR_W-1:0] addr;
  } burst_tag_t;

  burst_tag_t address_tag;
  burst_tag_t response_tags     [$];
  logic       error_since_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_since_flush <= 1'b0;
    end else begin
      if ((legal_response && m_axi_bresp[1]) || protocol_error) begin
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
      address_tag.slot <= issue_ptr[offer_accept[1]];
      address_tag.generation <= slot_generation[offer_accept[1]][issue_ptr[offer_accept[1]][3:0]];
      address_tag.seq <= burst_taken[offer_accept[1]];
    end
  end

  // SLOT TABLE AND LAST BURSTS
  // The invariants that close the unbounded proof of the slot rule, one
  // assertion per group of the formal harness.
  logic       [1:0] error_state;
  logic       [6:0] lasts_waiting;
  logic       [3:0] inflight_beats;
  logic             youngest_beat_open;
  logic       [5:0] queued_writes;
  logic       [5:0] responses_due;
  burst_tag_t       flight_tags        [$];
  logic             aw_tag_valid;

  assign error_state = kfs_dma.u_axi_write.error_q;
  assign queued_writes = kfs_dma.u_axi_write.write_wr_ptr_q - kfs_dma.u_axi_write.write_rd_ptr_q;
  assign aw_tag_valid = m_axi_awvalid;
  assign responses_due = kfs_dma.u_axi_write.response_wr_ptr_q
                       - kfs_dma.u_axi_write.response_rd_ptr_q;

  // Bursts whose WLAST has not been sent, and whether the latest beat read
  // for the bus leaves its burst open
  always_comb begin
    lasts_waiting = 7'(queued_writes) + 7'(kfs_dma.u_axi_write.burst_active_q);
    inflight_beats = '0;
    youngest_beat_open = kfs_dma.u_axi_write.out_count_q != 0
        && !kfs_dma.u_axi_write.out_last_q[3'(kfs_dma.u_axi_write.out_wr_ptr_q - 3'd1)];
    for (int i = RAM_READ_LATENCY - 1; i >= 0; i--) begin
      if (kfs_dma.u_axi_write.inflight_valid_q[i]) begin
        inflight_beats = inflight_beats + 4'd1;
        youngest_beat_open = !kfs_dma.u_axi_write.inflight_last_q[i];
        if (kfs_dma.u_axi_write.inflight_last_q[i]) begin
          lasts_waiting = lasts_waiting + 7'd1;
        end
      end
    end
    for (int i = 0; i < 8; i++) begin
      if (4'(i) < kfs_dma.u_axi_write.out_count_q
          && kfs_dma.u_axi_write.out_last_q[3'(kfs_dma.u_axi_write.out_rd_ptr_q + 3'(i))]) begin
        lasts_waiting = lasts_waiting + 7'd1;
      end
    end
  end

  logic [RINGS-1:0]            burst_state_ok;
  logic [RINGS-1:0]            burst_sample_ok;
  logic [RINGS-1:0]            header_count_ok;
  logic [RINGS-1:0]            payload_last_ok;
  logic [RINGS-1:0]            recovery_ok;
  logic [RINGS-1:0]            last_window_ok;
  logic [RINGS-1:0]            last_slot_ok;
  logic [RINGS-1:0]            last_order_ok;
  logic [RINGS-1:0]            last_cover_ok;
  logic [RINGS-1:0]            pending_place_ok;
  logic [RINGS-1:0][SLOTS-1:0] last_in_flight;
  logic [RINGS-1:0]            last_ahead_ok;
  logic [RINGS-1:0]            publish_target_ready;

  always_comb begin
    flight_tags = response_tags;
    if (aw_tag_valid) begin
      flight_tags.push_back('{ring: address_tag.ring, last: address_tag.last,
                            slot: address_tag.slot, generation: address_tag.generation,
                            seq: address_tag.seq, len: m_axi_awlen, addr: m_axi_awaddr});
    end
  end

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      logic       seen;
      logic [4:0] distance_last;

      // The publication takes the first issued slot that is not aborted, so
      // every slot it passes over is aborted, and the response is the last
      // burst cut from that slot
      publish_target_ready[r] = slot_first[r]
          && publish_next_ptr[r] == publish_ptr[r] + slot_first_offset[r]
          && slot_closed[r][publish_next_ptr[r][3:0]] && response_tags.size() != 0
          && response_tags[0].slot == publish_next_ptr[r];

      // Burst former
      burst_state_ok[r] = burst_state[r] <= BURST_OFFER
          && ring_offer_valid[r] == (burst_state[r] == BURST_OFFER)
          && (burst_state[r] == BURST_IDLE || issued_slots[r] < allocated_slots[r])
          && (burst_state[r] != BURST_WRAP || (!header_phase[r] && burst_issued[r] == 0));
      burst_sample_ok[r] = 1'b1;
      if (burst_state[r] inside {BURST_FORM, BURST_ADDR_LOW, BURST_ADDR_HIGH, BURST_OFFER}) begin
        if (burst_closed[r]) begin
          burst_sample_ok[r] = slot_closed[r][issue_ptr[r][3:0]]
              && burst_aborted[r] == slot_aborted[r][issue_ptr[r][3:0]];
        end else begin
          burst_sample_ok[r] = !burst_aborted[r];
        end
      end
      header_count_ok[r] = 1'b1;
      if (header_phase[r] && burst_state[r] != BURST_IDLE) begin
        if (!slot_closed[r][issue_ptr[r][3:0]] || slot_aborted[r][issue_ptr[r][3:0]]) begin
          header_count_ok[r] = 1'b0;
        end
        if (burst_state[r] == BURST_ADDR_LOW) begin
          if (21'(burst_issued[r]) + 21'(burst_length[r]) > 21'(HEADER_WORDS)
              || burst_last[r] != (burst_issued[r] + 20'(burst_length[r]) == 20'(HEADER_WORDS))) begin
            header_count_ok[r] = 1'b0;
          end
        end else if (burst_issued[r] > 20'(HEADER_WORDS)
            || burst_last[r] != (burst_issued[r] == 20'(HEADER_WORDS))) begin
          header_count_ok[r] = 1'b0;
        end
        if (burst_state[r] inside {BURST_FORM, BURST_ADDR_LOW, BURST_ADDR_HIGH, BURST_OFFER}
            && (!burst_closed[r] || burst_aborted[r])) begin
          header_count_ok[r] = 1'b0;
        end
        if (burst_state[r] == BURST_FORM
            && burst_left[r] != 20'(HEADER_WORDS) - burst_issued[r]) begin
          header_count_ok[r] = 1'b0;
        end
      end
      payload_last_ok[r] = 1'b1;
      if (!header_phase[r]) begin
        if (burst_state[r] inside {BURST_ADDR_LOW, BURST_ADDR_HIGH, BURST_OFFER} && burst_last[r]) begin
          payload_last_ok[r] = 1'b0;
        end
        if (burst_state[r] != BURST_IDLE && burst_issued[r] != 0 && burst_last[r]) begin
          payload_last_ok[r] = 1'b0;
        end
        if (burst_state[r] == BURST_FORM && burst_closed[r]
            && burst_left[r] != slot_words[r][issue_ptr[r][3:0]] - burst_issued[r]) begin
          payload_last_ok[r] = 1'b0;
        end
      end

      // Recovery
      recovery_ok[r] = recovery_state[r] <= REC_DONE
          && (recovery_state[r] == REC_NORMAL || (burst_state[r] == BURST_IDLE && !record_open[r]))
          && (recovery_state[r] <= REC_DISCARD || (allocated_slots[r] == 0 && issued_slots[r] == 0));
      case (error_state)
        ERR_NONE:  if (!(recovery_state[r] inside {REC_NORMAL, REC_DONE})) recovery_ok[r] = 1'b0;
        ERR_DRAIN: if (!(recovery_state[r] inside {REC_NORMAL, REC_WAIT})) recovery_ok[r] = 1'b0;
        ERR_FLUSH: if (recovery_state[r] != REC_WAIT) recovery_ok[r] = 1'b0;
        default:   if (recovery_state[r] < REC_DISCARD) recovery_ok[r] = 1'b0;
      endcase

      // Last bursts in flight, oldest first, the presented address last
      last_in_flight[r] = '0;
      last_window_ok[r] = 1'b1;
      last_slot_ok[r] = 1'b1;
      last_order_ok[r] = 1'b1;
      seen = 1'b0;
      distance_last = '0;
      last_ahead_ok[r] = 1'b1;
      foreach (flight_tags[k]) begin
        logic [4:0] distance;
        distance = flight_tags[k].slot - publish_ptr[r];
        if (flight_tags[k].ring == 1'(r) && flight_tags[k].last) begin
          // Every slot ahead whose last burst is due has it further ahead
          for (int i = 0; i < SLOTS; i++) begin
            logic [3:0] index;
            index = publish_ptr[r][3:0] + 4'(i);
            if (5'(i) < distance && live_slots[r][index] && !last_in_flight[r][index]) begin
              last_ahead_ok[r] = 1'b0;
            end
          end
          last_in_flight[r][flight_tags[k].slot[3:0]] = 1'b1;
          if (!(distance < issued_slots[r] || (distance == issued_slots[r] && pending[r]))) begin
            last_window_ok[r] = 1'b0;
          end
          if (!slot_closed[r][flight_tags[k].slot[3:0]]
              || slot_aborted[r][flight_tags[k].slot[3:0]]) begin
            last_slot_ok[r] = 1'b0;
          end
          if (seen && distance <= distance_last) begin
            last_order_ok[r] = 1'b0;
          end
          seen = 1'b1;
          distance_last = distance;
        end
      end
      last_cover_ok[r] = 1'b1;
      for (int i = 0; i < SLOTS; i++) begin
        logic [4:0] position;
        position = publish_ptr[r] + 5'(i);
        if (5'(i) < issued_slots[r]) begin
          if (last_in_flight[r][position[3:0]] != !slot_aborted[r][position[3:0]]) begin
            last_cover_ok[r] = 1'b0;
          end
        end else if (5'(i) == issued_slots[r]) begin
          if (last_in_flight[r][position[3:0]] != pending[r]) last_cover_ok[r] = 1'b0;
        end else if (last_in_flight[r][position[3:0]]) begin
          last_cover_ok[r] = 1'b0;
        end
      end

      // A pending last burst waits at the address channel, or is the youngest
      // burst and waits for its write data
      pending_place_ok[r] = !pending[r]
          || (aw_tag_valid && address_tag.ring == 1'(r) && address_tag.last
              && address_tag.slot == issue_ptr[r])
          || (burst_state[r] == BURST_FORM && queued_writes != 0 && response_tags.size() != 0
              && response_tags[$].ring == 1'(r) && response_tags[$].last
              && response_tags[$].slot == issue_ptr[r]);
    end
  end

  a_publish_slot0 :
  assert property (@(posedge clk) disable iff (!rst_n) publish[0] |-> publish_target_ready[0]);

  a_publish_slot1 :
  assert property (@(posedge clk) disable iff (!rst_n) publish[1] |-> publish_target_ready[1]);

  a_write_engine :
  assert property (@(posedge clk) disable iff (!rst_n)
      kfs_dma.u_axi_write.write_wr_ptr_q == kfs_dma.u_axi_write.response_wr_ptr_q
          && 32'(responses_due) == accepted
          && accepted - completed == 32'(lasts_waiting)
          && 5'(kfs_dma.u_axi_write.out_count_q) + 5'(inflight_beats) <= 5'd8
          && (!youngest_beat_open || kfs_dma.u_axi_write.burst_active_q));

  a_write_engine_recovery :
  assert property (@(posedge clk) disable iff (!rst_n)
      error_state[1] |-> (accepted == 0 || halted_seen) && !m_axi_awvalid && lasts_waiting == 0
          && !m_axi_wvalid);

  for (genvar r = 0; r < RINGS; r++) begin : g_slots
    a_slot_window :
    assert property (@(posedge clk) disable iff (!rst_n) slot_window_ok[r]);

    a_slot_table :
    assert property (@(posedge clk) disable iff (!rst_n) slot_table_ok[r]);

    a_open_record :
    assert property (@(posedge clk) disable iff (!rst_n) open_record_ok[r]);

    a_burst_state :
    assert property (@(posedge clk) disable iff (!rst_n) burst_state_ok[r]);

    a_burst_sample :
    assert property (@(posedge clk) disable iff (!rst_n) burst_sample_ok[r]);

    a_header_count :
    assert property (@(posedge clk) disable iff (!rst_n) header_count_ok[r]);

    a_payload_last :
    assert property (@(posedge clk) disable iff (!rst_n) payload_last_ok[r]);

    a_recovery_state :
    assert property (@(posedge clk) disable iff (!rst_n) recovery_ok[r]);

    a_last_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
        error_state == ERR_NONE |-> last_window_ok[r] && last_slot_ok[r] && last_order_ok[r]
            && last_cover_ok[r] && last_ahead_ok[r] && pending_place_ok[r]);
  end


  // RECORD WORDS
  // Each slot entry counts the words of its record answered OKAY since the
  // record was admitted. A tag is live while its slot entry holds the record
  // it was cut from, and the live tags of a record continue that count in
  // record order, payload words first.
  int unsigned             slot_generation   [RINGS][SLOTS];
  int unsigned             okay_words        [RINGS][SLOTS];
  logic                    response_live;
  logic                    response_order_ok;
  logic        [RINGS-1:0] publish_words_ok;
  logic        [RINGS-1:0] record_words_ok;
  logic        [RINGS-1:0] burst_offer_taken;

  assign burst_offer_taken = offer_accept;

  always_comb begin
    response_live = response_tags.size() != 0
        && response_tags[0].generation == slot_generation[response_tags[0].ring][response_tags[0].slot[3:0]]
        && 5'(response_tags[0].slot - publish_ptr[response_tags[0].ring])
           < allocated_slots[response_tags[0].ring];
    response_order_ok = !(m_axi_bvalid && m_axi_bready && !m_axi_bresp[1] && response_live
        && error_state == ERR_NONE)
        || 32'(response_tags[0].seq) == okay_words[response_tags[0].ring][response_tags[0].slot[3:0]];
    for (int r = 0; r < RINGS; r++) begin
      publish_words_ok[r] = response_live && response_tags[0].ring == 1'(r)
          && response_tags[0].slot == publish_next_ptr[r]
          && okay_words[r][publish_next_ptr[r][3:0]] + 32'(response_tags[0].len) + 1
             == 32'(slot_words[r][publish_next_ptr[r][3:0]]) + HEADER_WORDS;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < RINGS; r++) begin
        for (int i = 0; i < SLOTS; i++) begin
          slot_generation[r][i] <= 0;
        end
      end
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        if (slot_alloc[r]) begin
          slot_generation[r][alloc_ptr[r][3:0]] <= slot_generation[r][alloc_ptr[r][3:0]] + 1;
        end
      end
    end
  end

  // Words answered and in flight of every held record, against the words
  // the burst former has cut from it
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      record_words_ok[r] = 1'b1;
      foreach (flight_tags[k]) begin
        logic [4:0] distance;
        distance = flight_tags[k].slot - publish_ptr[r];
        if (flight_tags[k].ring == 1'(r)
            && flight_tags[k].generation == slot_generation[r][flight_tags[k].slot[3:0]]
            && distance < allocated_slots[r]
            && !(distance < issued_slots[r]
                 || (distance == issued_slots[r] && burst_state[r] != BURST_IDLE))) begin
          record_words_ok[r] = 1'b0;
        end
      end
      for (int i = 0; i < SLOTS; i++) begin
        logic [ 4:0] position;
        logic [ 3:0] index;
        logic [31:0] expect_words;
        logic [31:0] total;
        position = publish_ptr[r] + 5'(i);
        index = position[3:0];
        expect_words = okay_words[r][index];
        total = 32'(slot_words[r][index]) + HEADER_WORDS;
        if (5'(i) < allocated_slots[r]) begin
          foreach (flight_tags[k]) begin
            if (flight_tags[k].ring == 1'(r) && flight_tags[k].slot == position
                && flight_tags[k].generation == slot_generation[r][index]) begin
              if (32'(flight_tags[k].seq) != expect_words) begin
                record_words_ok[r] = 1'b0;
              end
              if (!slot_aborted[r][index] && flight_tags[k].last
                  != (expect_words + 32'(flight_tags[k].len) + 1 == total)) begin
                record_words_ok[r] = 1'b0;
              end
              expect_words = expect_words + 32'(flight_tags[k].len) + 1;
            end
          end
          if (5'(i) < issued_slots[r]) begin
            if (!slot_aborted[r][index] && expect_words != total) begin
              record_words_ok[r] = 1'b0;
            end
          end else if (5'(i) == issued_slots[r]) begin
            if (expect_words != 32'(burst_taken[r])) begin
              record_words_ok[r] = 1'b0;
            end
          end else if (expect_words != 0) begin
            record_words_ok[r] = 1'b0;
          end
        end
      end
    end
  end

  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n) response_order_ok);

  for (genvar r = 0; r < RINGS; r++) begin : g_records
    a_slot_chain :
    assert property (@(posedge clk) disable iff (!rst_n) slot_chain_ok[r]);

    a_burst_position :
    assert property (@(posedge clk) disable iff (!rst_n) burst_position_ok[r]);

    a_burst_offer :
    assert property (@(posedge clk) disable iff (!rst_n) burst_offer_taken[r] |-> burst_offer_ok[r]);

    a_record_words :
    assert property (@(posedge clk) disable iff (!rst_n)
        error_state == ERR_NONE |-> record_words_ok[r]);

    a_publish_words :
    assert property (@(posedge clk) disable iff (!rst_n) publish[r] |-> publish_words_ok[r]);

    a_publish_span :
    assert property (@(posedge clk) disable iff (!rst_n) publish[r] |-> publish_span_ok[r]);
  end

  // Each word of host memory is marked when a write of it returns OKAY, and
  // unmarked when a record that holds it is admitted and when it is
  // published. Every word that head passes must be marked. Ring offsets are
  // turned into word addresses with the ring's own copies of base and size,
  // for head those of the cycle in which it moved.
  typedef logic [AXI_ADDR_W-5:0] word_address_t;

  bit                                written             [RINGS][word_address_t];
  logic [RINGS-1:0]                  published_unwritten;
  logic [RINGS-1:0]                  head_move_q;
  logic [RINGS-1:0][           27:0] head_before_q;
  logic [RINGS-1:0][           27:0] head_size_q;
  logic [RINGS-1:0][AXI_ADDR_W-1:12] head_base_q;
  logic [RINGS-1:0]                  admit;
  logic [RINGS-1:0][           27:0] admit_start;
  logic [RINGS-1:0][           27:0] admit_end;

  function automatic word_address_t word_address(logic [AXI_ADDR_W-1:12] base, int unsigned offset);
    return {base, 8'b0} + word_address_t'(offset);
  endfunction

  assign admit[0]       = kfs_dma.u_ring0.alloc_valid;
  assign admit[1]       = kfs_dma.u_ring1.alloc_valid;
  assign admit_start[0] = kfs_dma.u_ring0.alloc_start;
  assign admit_start[1] = kfs_dma.u_ring1.alloc_start;
  assign admit_end[0]   = kfs_dma.u_ring0.alloc_end;
  assign admit_end[1]   = kfs_dma.u_ring1.alloc_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_tags.delete();
      for (int r = 0; r < RINGS; r++) begin
        written[r].delete();
        for (int i = 0; i < SLOTS; i++) begin
          okay_words[r][i] <= 0;
        end
      end
      published_unwritten <= '0;
      head_move_q         <= '0;
      head_before_q       <= '0;
      head_size_q         <= '0;
      head_base_q         <= '0;
    end else begin
      published_unwritten <= '0;
      for (int r = 0; r < RINGS; r++) begin
        if (admit[r]) begin
          for (
              int unsigned w = admit_start[r];
              w != admit_end[r];
              w = (w + 1 == size_words[r]) ? 0 : w + 1
          ) begin
            written[r].delete(word_address(ring_base[r], w));
          end
        end
        if (head_move_q[r]) begin
          for (
              int unsigned w = head_before_q[r];
              w != dma_ctrl_head[r][31:4];
              w = (w + 1 == head_size_q[r]) ? 0 : w + 1
          ) begin
            if (!written[r].exists(word_address(head_base_q[r], w))) begin
              published_unwritten[r] <= 1'b1;
            end
            written[r].delete(word_address(head_base_q[r], w));
          end
        end
      end
      if (legal_response && !m_axi_bresp[1]) begin
        for (int unsigned i = 0; i <= response_tags[0].len; i++) begin
          written[response_tags[0].ring][word_address_t'(response_tags[0].addr >> 4)
              + word_address_t'(i)] = 1'b1;
        end
      end

      // Record words of the answered burst. This is the only block that
      // reads or changes the response queue at the clock edge, and it takes
      // the answered tag off after every read, because a queue changes at
      // once and a block scheduled later would see the next tag.
      for (int r = 0; r < RINGS; r++) begin
        if (slot_alloc[r]) begin
          okay_words[r][alloc_ptr[r][3:0]] <= 0;
        end
      end
      if (legal_response) begin
        if (!m_axi_bresp[1] && response_live) begin
          okay_words[response_tags[0].ring][response_tags[0].slot[3:0]] <=
              okay_words[response_tags[0].ring][response_tags[0].slot[3:0]]
              + 32'(response_tags[0].len) + 1;
        end
        void'(response_tags.pop_front());
      end
      if (m_axi_awvalid && m_axi_awready) begin
        response_tags.push_back('{ring: address_tag.ring, last: address_tag.last,
                                slot: address_tag.slot, generation: address_tag.generation,
                                seq: address_tag.seq, len: m_axi_awlen, addr: m_axi_awaddr});
      end
      head_move_q   <= head_move;
      head_before_q <= {dma_ctrl_head[1][31:4], dma_ctrl_head[0][31:4]};
      head_size_q   <= size_words;
      head_base_q   <= ring_base;
    end
  end

  // RING GEOMETRY
  // The copies of base and size follow the registers one cycle later while
  // the ring is idle, and hold from its start until it is idle again. The
  // registers refuse base and size while enable is set, so an active ring
  // works on the values they hold.
  logic [RINGS-1:0]                  register_enable_q;
  logic [RINGS-1:0][           27:0] register_size_q;
  logic [RINGS-1:0][AXI_ADDR_W-1:12] register_base_q;
  logic [RINGS-1:0][           27:0] copy_size_q;
  logic [RINGS-1:0][AXI_ADDR_W-1:12] copy_base_q;
  logic [RINGS-1:0]                  enable_followed;
  logic [RINGS-1:0]                  geometry_followed;  // copies equal the registers before
  logic [RINGS-1:0]                  geometry_kept;  // copies unchanged

  always_ff @(posedge clk) begin
    for (int r = 0; r < RINGS; r++) begin
      register_enable_q[r] <= ring[r].enable;
      register_size_q[r]   <= {ring[r].size, 8'b0};
      register_base_q[r]   <= ring[r].base;
    end
    copy_size_q <= size_words;
    copy_base_q <= ring_base;
  end

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      enable_followed[r] = ring_enable[r] == register_enable_q[r];
      geometry_followed[r] = size_words[r] == register_size_q[r]
          && ring_base[r] == register_base_q[r];
      geometry_kept[r] = size_words[r] == copy_size_q[r] && ring_base[r] == copy_base_q[r];
    end
  end

  for (genvar r = 0; r < RINGS; r++) begin : g_geometry
    a_enable_copy :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> enable_followed[r]);

    a_geometry_follow :
    assert property (@(posedge clk) disable iff (!rst_n) ring_idle[r] |=> geometry_followed[r]);

    a_geometry_held :
    assert property (@(posedge clk) disable iff (!rst_n) !ring_idle[r] |=> geometry_kept[r]);

    a_geometry_active :
    assert property (@(posedge clk) disable iff (!rst_n) ring_active[r] |-> geometry_followed[r]);
  end

  // ARBITRATION
  // An offer is taken only from a ring that makes it, one ring at a time, and
  // when both rings offer, the ring not served last is taken.
  logic served_ring_q;
  logic served_any_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      served_ring_q <= 1'b0;
      served_any_q  <= 1'b0;
    end else if (|offer_accept) begin
      served_ring_q <= offer_accept[1];
      served_any_q  <= 1'b1;
    end
  end

  a_offer_taken_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      |offer_accept |-> !(&offer_accept) && (offer_accept & ~offer_valid) == '0);

  a_offer_alternates :
  assert property (@(posedge clk) disable iff (!rst_n)
      |offer_accept && (&offer_valid) && served_any_q |-> offer_accept[1] != served_ring_q);

endmodule
