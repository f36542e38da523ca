// Ring view and slot invariants of kfs_dma, shared by its checker and its formal harness.

// RING VIEW
// The including module binds every ring it watches with
// `KFS_DMA_RING_VIEW(index, path), where path names a kfs_dma_ring instance.
localparam int unsigned SLOTS = 16;
localparam int unsigned HEADER_WORDS = HEADER_BYTES / 16;
localparam logic [2:0] BURST_IDLE = 3'd0;
localparam logic [2:0] BURST_WRAP = 3'd1;
localparam logic [2:0] BURST_CALC = 3'd2;
localparam logic [2:0] BURST_FORM = 3'd3;
localparam logic [2:0] BURST_ADDR_LOW = 3'd4;
localparam logic [2:0] BURST_ADDR_HIGH = 3'd5;
localparam logic [2:0] BURST_OFFER = 3'd6;
localparam logic [2:0] REC_NORMAL = 3'd0;
localparam logic [2:0] REC_WAIT = 3'd1;
localparam logic [2:0] REC_DISCARD = 3'd2;
localparam logic [2:0] REC_RELOAD = 3'd3;
localparam logic [2:0] REC_DONE = 3'd5;
localparam logic [1:0] ERR_NONE = 2'd0;
localparam logic [1:0] ERR_DRAIN = 2'd1;
localparam logic [1:0] ERR_FLUSH = 2'd2;

logic [RINGS-1:0][4:0] publish_ptr;
logic [RINGS-1:0][4:0] issue_ptr;
logic [RINGS-1:0][4:0] alloc_ptr;
logic [RINGS-1:0][4:0] publish_offset;
logic [RINGS-1:0][4:0] publish_next_ptr;
logic [RINGS-1:0] publish_skip;  // an aborted slot leaves without a publication
logic [RINGS-1:0] slot_alloc;
logic [RINGS-1:0][SLOTS-1:0] slot_closed;
logic [RINGS-1:0][SLOTS-1:0] slot_aborted;
logic [RINGS-1:0][SLOTS-1:0][19:0] slot_words;
logic [RINGS-1:0][SLOTS-1:0][27:0] slot_start;
logic [RINGS-1:0][SLOTS-1:0][27:0] slot_finish;
logic [RINGS-1:0] record_open;
logic [RINGS-1:0][19:0] record_expect;
logic [RINGS-1:0][27:0] record_start;
logic [RINGS-1:0][27:0] reserve_words;
logic [RINGS-1:0] reserve_reload;  // free space being recomputed
logic [RINGS-1:0][27:0] head_words;
logic [RINGS-1:0] ring_enable;  // the ring's copy of enable
logic [RINGS-1:0] ring_active;
logic [RINGS-1:0][27:0] size_words;  // the ring's own copies of size and base
logic [RINGS-1:0][AXI_ADDR_W-1:12] ring_base;
logic [RINGS-1:0][2:0] burst_state;
logic [RINGS-1:0][2:0] recovery_state;
logic [RINGS-1:0] header_phase;
logic [RINGS-1:0] burst_last;
logic [RINGS-1:0] burst_closed;
logic [RINGS-1:0] burst_aborted;
logic [RINGS-1:0] ring_offer_valid;
logic [RINGS-1:0][19:0] burst_issued;
logic [RINGS-1:0][19:0] burst_left;
logic [RINGS-1:0][4:0] burst_length;
logic [RINGS-1:0][27:0] burst_position;
logic [RINGS-1:0][28:0] burst_payload_start;
logic [RINGS-1:0][32:0] burst_addr_low;
logic [RINGS-1:0][AXI_ADDR_W-1:0] burst_addr;

`define KFS_DMA_RING_VIEW(R, RING) \
  assign publish_ptr[R] = RING.publish_ptr_q; \
  assign issue_ptr[R] = RING.issue_ptr_q; \
  assign alloc_ptr[R] = RING.alloc_ptr_q; \
  assign publish_offset[R] = RING.publish_offset; \
  assign publish_next_ptr[R] = RING.publish_next_ptr; \
  assign publish_skip[R] = RING.skip_aborted || RING.discard_step; \
  assign slot_alloc[R] = RING.alloc_valid; \
  assign record_open[R] = RING.u_ingest.open_q; \
  assign record_expect[R] = RING.u_ingest.written_q + RING.u_ingest.remaining_q; \
  assign record_start[R] = RING.u_ingest.record_start_q; \
  assign reserve_words[R] = RING.u_ingest.reserve_q; \
  assign reserve_reload[R] = RING.u_ingest.reload_busy; \
  assign head_words[R] = RING.head_q; \
  assign ring_enable[R] = RING.enable_q; \
  assign ring_active[R] = RING.active_q; \
  assign size_words[R] = RING.ring_words_q; \
  assign ring_base[R] = RING.base_q; \
  assign burst_state[R] = RING.burst_q; \
  assign recovery_state[R] = RING.recovery_q; \
  assign header_phase[R] = RING.header_phase_q; \
  assign burst_last[R] = RING.last_q; \
  assign burst_closed[R] = RING.closed_q; \
  assign burst_aborted[R] = RING.aborted_q; \
  assign ring_offer_valid[R] = RING.offer_valid_q; \
  assign burst_issued[R] = RING.issued_q; \
  assign burst_left[R] = RING.left_q; \
  assign burst_length[R] = RING.length_q; \
  assign burst_position[R] = RING.position_q; \
  assign burst_payload_start[R] = RING.payload_start_q; \
  assign burst_addr_low[R] = RING.addr_low_q; \
  assign burst_addr[R] = RING.offer_addr_q; \
  always_comb begin \
    for (int s = 0; s < SLOTS; s++) begin \
      slot_closed[R][s] = RING.slot_q[s].closed; \
      slot_aborted[R][s] = RING.slot_q[s].aborted; \
      slot_words[R][s] = RING.slot_q[s].words; \
      slot_start[R][s] = RING.slot_q[s].start; \
      slot_finish[R][s] = RING.slot_q[s].finish; \
    end \
  end

// An offset that may have passed the ring end once, taken back into the ring
function automatic logic [27:0] ring_wrap(logic [28:0] offset, logic [27:0] size);
  return (offset >= {1'b0, size}) ? 28'(offset - {1'b0, size}) : offset[27:0];
endfunction

// SLOT TABLE
logic [RINGS-1:0]            pending;
logic [RINGS-1:0][      4:0] issued_slots;
logic [RINGS-1:0][      4:0] allocated_slots;
logic [RINGS-1:0]            slot_window_ok;
logic [RINGS-1:0]            slot_table_ok;
logic [RINGS-1:0]            open_record_ok;
logic [RINGS-1:0]            slot_first;
logic [RINGS-1:0][      4:0] slot_first_offset;
logic [RINGS-1:0][SLOTS-1:0] live_slots;  // slots whose last burst must be in flight
logic [RINGS-1:0]            slot_chain_ok;
logic [RINGS-1:0]            publish_span_ok;
logic [RINGS-1:0]            ring_idle;  // inactive with no record held, so the copies follow

always_comb begin
  for (int r = 0; r < RINGS; r++) begin
    logic [27:0] chain_end;
    logic [ 3:0] last;
    logic [ 3:0] target;

    issued_slots[r] = issue_ptr[r] - publish_ptr[r];
    allocated_slots[r] = alloc_ptr[r] - publish_ptr[r];
    ring_idle[r] = !ring_active[r] && allocated_slots[r] == 0;
    pending[r] = burst_last[r] && header_phase[r]
               && (burst_state[r] == BURST_CALC || burst_state[r] == BURST_FORM);

    // Pointers
    slot_window_ok[r] = allocated_slots[r] <= 5'(SLOTS)
        && (recovery_state[r] == REC_DISCARD || issued_slots[r] <= allocated_slots[r]);

    // Slots between the pointers, and the first slot a publication may take
    slot_table_ok[r] = 1'b1;
    slot_first[r] = 1'b0;
    slot_first_offset[r] = '0;
    live_slots[r] = '0;
    for (int i = 0; i < SLOTS; i++) begin
      logic [4:0] position;
      logic [3:0] index;
      position = publish_ptr[r] + 5'(i);
      index = position[3:0];
      if (5'(i) < allocated_slots[r]) begin
        if (!slot_closed[r][index] && !(record_open[r] && position == alloc_ptr[r] - 5'd1)) begin
          slot_table_ok[r] = 1'b0;
        end
        if (!slot_closed[r][index] && slot_aborted[r][index]) begin
          slot_table_ok[r] = 1'b0;
        end
        if (slot_closed[r][index] && !slot_aborted[r][index] && slot_words[r][index] == 0) begin
          slot_table_ok[r] = 1'b0;
        end
      end
      if (5'(i) < issued_slots[r] && !slot_aborted[r][index] && !slot_first[r]) begin
        slot_first[r] = 1'b1;
        slot_first_offset[r] = 5'(i);
      end
      if ((5'(i) < issued_slots[r] && !slot_aborted[r][index])
          || (5'(i) == issued_slots[r] && pending[r])) begin
        live_slots[r][index] = 1'b1;
      end
    end

    // The burst former cuts an open record against its slot's expected
    // words, so they must match the ingest's own count
    open_record_ok[r] = !record_open[r]
        || (record_expect[r] != 0 && alloc_ptr[r] != issue_ptr[r]
            && !slot_closed[r][4'(alloc_ptr[r][3:0] - 4'd1)]
            && slot_words[r][4'(alloc_ptr[r][3:0] - 4'd1)] == record_expect[r]);

    // Held records follow each other from head without gap, an aborted one
    // taking no space, and R is the end of the last. The discard of a
    // recovery frees slots without moving head, and the reload then moves R.
    // A ring whose size is still zero, in the cycle after reset, is skipped.
    // Head lies inside the ring only while the ring is active or holds
    // records, because an idle ring may take a size below its head.
    slot_chain_ok[r] = size_words[r] == 0 || ring_idle[r] || head_words[r] < size_words[r];
    for (int i = 0; i < SLOTS; i++) begin
      logic [3:0] index;
      logic [3:0] previous;
      index = publish_ptr[r][3:0] + 4'(i);
      previous = index - 4'd1;
      if (5'(i) < allocated_slots[r] && recovery_state[r] != REC_DISCARD && size_words[r] != 0) begin
        if (slot_start[r][index] != ((i == 0) ? head_words[r]
            : (slot_aborted[r][previous] ? slot_start[r][previous] : slot_finish[r][previous]))) begin
          slot_chain_ok[r] = 1'b0;
        end
        if (slot_start[r][index] >= size_words[r]) begin
          slot_chain_ok[r] = 1'b0;
        end
        if (!slot_aborted[r][index] && slot_finish[r][index] != ring_wrap(
                29'(slot_start[r][index]) + 29'(slot_words[r][index]) + 29'(HEADER_WORDS),
                size_words[r]
            )) begin
          slot_chain_ok[r] = 1'b0;
        end
      end
    end
    last = alloc_ptr[r][3:0] - 4'd1;
    chain_end = (allocated_slots[r] == 0) ? head_words[r]
        : (slot_aborted[r][last] ? slot_start[r][last] : slot_finish[r][last]);
    if (!(recovery_state[r] inside {REC_DISCARD, REC_RELOAD}) && size_words[r] != 0
        && reserve_words[r] != chain_end) begin
      slot_chain_ok[r] = 1'b0;
    end
    if (reserve_reload[r] && allocated_slots[r] != 0) begin
      slot_chain_ok[r] = 1'b0;
    end
    if (record_open[r] && record_start[r] != slot_start[r][4'(alloc_ptr[r][3:0]-4'd1)]) begin
      slot_chain_ok[r] = 1'b0;
    end

    // A publication moves head from the start to the end of its record
    target = publish_next_ptr[r][3:0];
    publish_span_ok[r] = head_words[r] == slot_start[r][target]
        && slot_finish[r][target] == ring_wrap(
        29'(slot_start[r][target]) + 29'(slot_words[r][target]) + 29'(HEADER_WORDS), size_words[r]);
  end
end

// BURST ADDRESSES
// Payload words are cut from record offset 8 on, the header from offset 0.
// The former's word position follows the words issued from that base, and a
// burst ends at the ring end or 4 KB boundary at the latest. The record
// offset in payload-then-header order of the next burst is burst_taken.
logic [RINGS-1:0]       burst_position_ok;
logic [RINGS-1:0]       burst_offer_ok;
logic [RINGS-1:0][20:0] burst_taken;

always_comb begin
  for (int r = 0; r < RINGS; r++) begin
    logic [ 3:0] index;
    logic [27:0] phase_base;
    logic [19:0] phase_words;
    logic [27:0] first_word;
    logic        offered;
    logic        in_phase;
    logic        checked;

    index = issue_ptr[r][3:0];
    phase_base = header_phase[r] ? slot_start[r][index] :
        ring_wrap(29'(slot_start[r][index]) + 29'(HEADER_WORDS), size_words[r]);
    phase_words = header_phase[r] ? 20'(HEADER_WORDS) : slot_words[r][index];
    offered = burst_state[r] inside {BURST_ADDR_HIGH, BURST_OFFER};
    in_phase = burst_issued[r] <= phase_words;
    checked = in_phase && !slot_aborted[r][index] && size_words[r] != 0;
    first_word = ring_wrap(29'(phase_base) + 29'(burst_issued[r]) -
                           29'(offered ? burst_length[r] : 5'd0), size_words[r]);

    burst_taken[r] = '0;
    if (burst_state[r] != BURST_IDLE) begin
      burst_taken[r] = 21'(header_phase[r] ? slot_words[r][index] : 20'd0)
          + 21'(burst_issued[r]) - 21'(offered ? burst_length[r] : 5'd0);
    end

    burst_position_ok[r] = 1'b1;
    if (burst_state[r] == BURST_WRAP
        && burst_payload_start[r] != 29'(slot_start[r][index]) + 29'(HEADER_WORDS)) begin
      burst_position_ok[r] = 1'b0;
    end
    if (burst_state[r] inside {BURST_CALC, BURST_FORM, BURST_ADDR_LOW, BURST_ADDR_HIGH, BURST_OFFER}
        && checked && burst_position[r] != ring_wrap(
            29'(phase_base) + 29'(burst_issued[r]), size_words[r]
        )) begin
      burst_position_ok[r] = 1'b0;
    end
    // Only an aborted record may be cut past its words
    if (!slot_aborted[r][index] && burst_state[r]
        inside {BURST_CALC, BURST_FORM, BURST_ADDR_LOW, BURST_ADDR_HIGH, BURST_OFFER}) begin
      if (!in_phase) begin
        burst_position_ok[r] = 1'b0;
      end
      if (burst_state[r] == BURST_FORM && burst_left[r] != phase_words - burst_issued[r]) begin
        burst_position_ok[r] = 1'b0;
      end
      if (burst_state[r] == BURST_ADDR_LOW
          && 21'(burst_issued[r]) + 21'(burst_length[r]) > 21'(phase_words)) begin
        burst_position_ok[r] = 1'b0;
      end
    end
    if (burst_state[r] inside {BURST_ADDR_LOW, BURST_ADDR_HIGH, BURST_OFFER}
        && (burst_length[r] == 0 || burst_length[r] > 5'(AXI_BURST_MAX))) begin
      burst_position_ok[r] = 1'b0;
    end
    if (burst_state[r] == BURST_ADDR_LOW
        && 9'(burst_position[r][7:0]) + 9'(burst_length[r]) > 9'd256) begin
      burst_position_ok[r] = 1'b0;
    end
    if (offered && checked) begin
      if (burst_issued[r] < 20'(burst_length[r])
          || 9'(first_word[7:0]) + 9'(burst_length[r]) > 9'd256) begin
        burst_position_ok[r] = 1'b0;
      end
      if (burst_state[r] == BURST_ADDR_HIGH
          && burst_addr_low[r] != {1'b0, ring_base[r][31:12], 12'b0} + {1'b0, first_word, 4'b0}) begin
        burst_position_ok[r] = 1'b0;
      end
      if (burst_state[r] == BURST_OFFER
          && burst_addr[r] != {ring_base[r], 12'b0} + {32'b0, first_word, 4'b0}) begin
        burst_position_ok[r] = 1'b0;
      end
    end

    // An offered burst lies inside the payload or inside the header of its
    // record, unless the record is aborted
    burst_offer_ok[r] = burst_state[r] == BURST_OFFER && burst_position_ok[r]
        && (checked || slot_aborted[r][index]);
  end
end
