// One host ring: input stream, FIFO, record slots, bursts and publication.
module kfs_dma_ring
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT,
    parameter int unsigned RING = 0,
    parameter int unsigned BEAT_W = DUMP_W,
    localparam int unsigned POINTS = 1 << LOG2_POINTS,
    localparam int unsigned FIFO_BANKS = (RING == 0) ? 8 : 1,
    localparam int unsigned MAX_WRITE = (RING == 0) ? 5 : 1,
    localparam int unsigned FIFO_WORDS = (RING == 0)
        ? ((5 * POINTS / 128 > 64) ? 5 * POINTS / 128 : 64)
        : ((POINTS / 128 > 128) ? POINTS / 128 : 128),
    localparam int unsigned FIFO_ROWS = FIFO_WORDS / FIFO_BANKS,
    localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_WORDS + 1),
    localparam int unsigned SLOTS = 16
) (
    input logic clk,
    input logic rst_n,

    input kfs_ring_cfg_t cfg,

    // SOURCE
    input kfs_record_ctrl_t              src_ctrl,
    input logic             [BEAT_W-1:0] src_data,
    input kfs_header_t                   src_header,

    // ERROR RECOVERY
    input  logic error_hold,  // from the first error response until both rings recover
    input  logic flush,       // every outstanding response is back
    output logic recovered,

    // BURST OFFER
    output logic                  offer_valid,
    output logic [AXI_ADDR_W-1:0] offer_addr,
    output logic [           3:0] offer_len,          // beats minus one
    output logic                  offer_header,
    output logic                  offer_last,         // last burst of a record
    output logic [           2:0] offer_header_word,
    input  logic                  offer_accept,

    // WRITE DATA
    input  logic                  read_valid,
    input  logic                  read_header,
    input  logic [           2:0] read_header_word,
    output logic [AXI_DATA_W-1:0] read_data,         // RAM_READ_LATENCY cycles after read_valid

    // RESPONSES
    input logic publish,  // OKAY response to the last burst of the oldest record

    // STATUS
    output logic [31:0] head,
    output logic        irq,
    output logic        published_event,
    output logic        dropped_event,

    // CHECKER VIEW
    output logic [FIFO_COUNT_W-1:0] fifo_occupancy,
    output logic                    fifo_write,
    output logic [             2:0] fifo_write_count,
    output logic                    head_move,
    output logic [            27:0] head_next,
    output logic                    ring_start,
    output logic                    burst_claim,
    output logic [             4:0] burst_claim_count,
    output logic [FIFO_COUNT_W-1:0] fifo_unclaimed_words,
    output logic                    fifo_read
);

  localparam int unsigned HEADER_WORDS = HEADER_BYTES / 16;

  // CONFIGURATION
  logic [           27:0] ring_words_q;
  logic [           27:0] tail_words_q;
  logic [AXI_ADDR_W-1:12] base_q;
  logic                   enable_q;
  logic [           15:0] irq_count_q;
  logic [           31:0] irq_timeout_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_words_q  <= '0;
      enable_q      <= 1'b0;
      irq_count_q   <= '0;
      irq_timeout_q <= '0;
    end else begin
      tail_words_q  <= cfg.tail[31:4];
      enable_q      <= cfg.enable;
      irq_count_q   <= cfg.irq_count;
      irq_timeout_q <= cfg.irq_timeout;
    end
  end

  // RECORD SLOTS
  typedef struct packed {
    logic [27:0] start;
    logic [27:0] finish;      // offset after the record
    logic [19:0] words;       // payload words
    logic        closed;
    logic        aborted;
    logic [31:0] drop_count;
  } slot_t;

  slot_t       slot_q        [SLOTS];
  logic  [4:0] alloc_ptr_q;
  logic  [4:0] issue_ptr_q;
  logic  [4:0] publish_ptr_q;
  logic        slot_full;
  logic        slots_empty;

  assign slot_full   = (alloc_ptr_q - publish_ptr_q) == 5'(SLOTS);
  assign slots_empty = alloc_ptr_q == publish_ptr_q;

  // INGEST
  logic                                                  fifo_wr_valid;
  logic        [$clog2(MAX_WRITE+1)-1:0]                 fifo_wr_count;
  logic        [          MAX_WRITE-1:0][AXI_DATA_W-1:0] fifo_wr_words;
  logic                                                  alloc_valid;
  logic        [                   27:0]                 alloc_start;
  logic        [                   27:0]                 alloc_end;
  logic        [                   19:0]                 alloc_words;
  logic                                                  close_valid;
  logic                                                  close_new;
  logic                                                  close_aborted;
  logic        [                   19:0]                 close_words;
  logic        [                   31:0]                 close_drop_count;
  kfs_header_t                                           close_header;
  logic        [                    1:0]                 drop_count_inc;
  logic                                                  reloading;
  logic                                                  reload;
  logic        [                   27:0]                 reload_offset;
  logic                                                  discard_valid;
  logic        [                   31:0]                 discard_drops;
  logic                                                  active_q;
  logic                                                  header_free;
  logic                                                  hold;

  kfs_dma_ingest #(
      .RING      (RING),
      .BEAT_W    (BEAT_W),
      .MAX_WRITE (MAX_WRITE),
      .FIFO_DEPTH(FIFO_WORDS)
  ) u_ingest (
      .clk             (clk),
      .rst_n           (rst_n),
      .src_ctrl        (src_ctrl),
      .src_data        (src_data),
      .src_header      (src_header),
      .active          (active_q),
      .hold            (hold),
      .slot_full       (slot_full),
      .header_free     (header_free),
      .ring_words      (ring_words_q),
      .tail_words      (tail_words_q),
      .reload          (reload),
      .reload_offset   (reload_offset),
      .discard_valid   (discard_valid),
      .discard_drops   (discard_drops),
      .fifo_occupancy  (fifo_occupancy),
      .fifo_wr_valid   (fifo_wr_valid),
      .fifo_wr_count   (fifo_wr_count),
      .fifo_wr_words   (fifo_wr_words),
      .alloc_valid     (alloc_valid),
      .alloc_start     (alloc_start),
      .alloc_end       (alloc_end),
      .alloc_words     (alloc_words),
      .close_valid     (close_valid),
      .close_new       (close_new),
      .close_aborted   (close_aborted),
      .close_words     (close_words),
      .close_drop_count(close_drop_count),
      .close_header    (close_header),
      .drop_count_inc  (drop_count_inc),
      .reload_busy     (reloading)
  );

  assign fifo_write       = fifo_wr_valid;
  assign fifo_write_count = 3'(fifo_wr_count);

  // FIFO
  logic                    fifo_flush;
  logic                    claim_valid;
  logic [             4:0] claim_count;
  logic [FIFO_COUNT_W-1:0] fifo_unclaimed;
  logic [  AXI_DATA_W-1:0] fifo_rd_data;

  kfs_dma_fifo #(
      .WORD_W   (AXI_DATA_W),
      .BANKS    (FIFO_BANKS),
      .ROWS     (FIFO_ROWS),
      .MAX_WRITE(MAX_WRITE)
  ) u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (fifo_flush),
      .wr_valid   (fifo_wr_valid),
      .wr_count   (fifo_wr_count),
      .wr_words   (fifo_wr_words),
      .occupancy  (fifo_occupancy),
      .claim_valid(claim_valid),
      .claim_count(claim_count),
      .unclaimed  (fifo_unclaimed),
      .rd_en      (read_valid && !read_header),
      .rd_data    (fifo_rd_data)
  );

  // HEADER SLOTS
  // Two headers wait for the bus. They are read in record order, so the
  // oldest slot is always the one being sent.
  logic [               1:0][  HEADER_W-1:0] header_q;
  logic [               1:0]                 header_count_q;
  logic                                      header_wr_ptr_q;
  logic                                      header_rd_ptr_q;
  logic                                      header_push;
  logic                                      header_pop;
  // Header words take the same number of cycles as FIFO words
  logic [RAM_READ_LATENCY:1][AXI_DATA_W-1:0] header_out_q;  // index: cycles since the read
  logic [RAM_READ_LATENCY:1]                 read_header_q;

  assign header_free = header_count_q != 2'd2;
  assign header_push = close_valid && !close_aborted;
  assign header_pop  = read_valid && read_header && read_header_word == 3'd7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_count_q  <= '0;
      header_wr_ptr_q <= 1'b0;
      header_rd_ptr_q <= 1'b0;
      read_header_q   <= '0;
    end else begin
      read_header_q <= {read_header_q[RAM_READ_LATENCY-1:1], read_header};
      if (fifo_flush) begin
        header_count_q  <= '0;
        header_wr_ptr_q <= 1'b0;
        header_rd_ptr_q <= 1'b0;
      end else begin
        header_count_q <= header_count_q + 2'(header_push) - 2'(header_pop);
        if (header_push) begin
          header_wr_ptr_q <= !header_wr_ptr_q;
        end
        if (header_pop) begin
          header_rd_ptr_q <= !header_rd_ptr_q;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (header_push) begin
      header_q[header_wr_ptr_q] <= HEADER_W'(close_header);
    end
    header_out_q <= {
      header_out_q[RAM_READ_LATENCY-1:1],
      header_q[header_rd_ptr_q][read_header_word*AXI_DATA_W+:AXI_DATA_W]
    };
  end

  assign read_data = read_header_q[RAM_READ_LATENCY] ? header_out_q[RAM_READ_LATENCY] : fifo_rd_data;

  // RECOVERY AND RING START
  typedef enum logic [2:0] {
    REC_NORMAL,
    REC_WAIT,
    REC_DISCARD,
    REC_RELOAD,
    REC_SETTLE,
    REC_DONE
  } recovery_state_e;

  recovery_state_e        recovery_q;
  logic            [27:0] head_q;
  logic                   start_ring;
  logic                   discard_step;
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t                  publish_slot;  // skips and discards read only flags and drop count
  /* verilator lint_on UNUSEDSIGNAL */

  assign hold          = error_hold || recovery_q != REC_NORMAL;
  assign publish_slot  = slot_q[publish_ptr_q[3:0]];
  assign discard_step  = recovery_q == REC_DISCARD && !slots_empty;
  assign discard_valid = discard_step && !publish_slot.aborted;
  assign discard_drops = publish_slot.drop_count + 32'd1;
  assign start_ring    = !active_q && enable_q && slots_empty && !hold && !reloading;
  assign reload        = start_ring || recovery_q == REC_RELOAD;
  assign reload_offset = start_ring ? tail_words_q : head_q;
  assign fifo_flush    = flush;
  assign recovered     = recovery_q == REC_DONE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recovery_q <= REC_NORMAL;
      active_q   <= 1'b0;
    end else begin
      if (start_ring) begin
        active_q <= 1'b1;
      end else if (!enable_q) begin
        active_q <= 1'b0;
      end
      case (recovery_q)
        REC_NORMAL: if (error_hold) recovery_q <= REC_WAIT;
        REC_WAIT:   if (flush) recovery_q <= REC_DISCARD;
        REC_DISCARD: if (slots_empty) recovery_q <= REC_RELOAD;
        REC_RELOAD: recovery_q <= REC_SETTLE;
        REC_SETTLE: if (!reloading) recovery_q <= REC_DONE;
        REC_DONE:   if (!error_hold) recovery_q <= REC_NORMAL;
        default:    recovery_q <= REC_NORMAL;
      endcase
    end
  end

  // RING GEOMETRY
  // Base and size are taken only while the ring is inactive and holds no
  // record. A record admitted before a base or size write then finishes in
  // the ring it was admitted to, and a ring start, which needs the same
  // condition, always loads the copy in its own cycle.
  logic geometry_load;

  assign geometry_load = !active_q && slots_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_words_q <= '0;
      base_q       <= '0;
    end else if (geometry_load) begin
      ring_words_q <= {cfg.size, 8'b0};
      base_q       <= cfg.base;
    end
  end

  // BURST GENERATOR
  typedef enum logic [2:0] {
    BURST_IDLE,
    BURST_WRAP,
    BURST_CALC,
    BURST_FORM,
    BURST_ADDR_LOW,
    BURST_ADDR_HIGH,
    BURST_OFFER
  } burst_state_e;

  burst_state_e                    burst_q;
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t                           issue_slot;  // the burst side reads only start, words and flags
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [            28:0] payload_start_q;
  logic         [            27:0] position_q;
  logic         [            19:0] issued_q;
  logic                            header_phase_q;
  logic         [            19:0] left_q;
  logic         [             8:0] boundary_q;
  logic         [FIFO_COUNT_W-1:0] avail_q;
  logic                            closed_q;
  logic                            aborted_q;
  logic         [             4:0] length_q;
  logic         [             4:0] length_now;
  logic                            last_q;
  logic         [            32:0] addr_low_q;
  logic         [            28:0] wrap_diff;
  logic         [            27:0] position_next;
  logic                            offer_valid_q;
  logic         [  AXI_ADDR_W-1:0] offer_addr_q;
  logic         [             2:0] header_word_q;
  logic                            issue_done;

  assign issue_slot = slot_q[issue_ptr_q[3:0]];
  assign wrap_diff = payload_start_q - {1'b0, ring_words_q};
  assign position_next = position_q + 28'(length_q);

  always_comb begin
    length_now = 5'(AXI_BURST_MAX);
    if (left_q < 20'(length_now)) begin
      length_now = 5'(left_q);
    end
    if (boundary_q < 9'(length_now)) begin
      length_now = 5'(boundary_q);
    end
  end

  assign claim_valid = burst_q == BURST_FORM && !hold && !header_phase_q && left_q != 0
                     && 32'(avail_q) >= 32'(length_now);
  assign claim_count = length_now;
  assign issue_done  = burst_q == BURST_FORM && !hold && left_q == 0 && closed_q
                     && (header_phase_q || aborted_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_q         <= BURST_IDLE;
      issue_ptr_q     <= '0;
      payload_start_q <= '0;
      position_q      <= '0;
      issued_q        <= '0;
      header_phase_q  <= 1'b0;
      left_q          <= '0;
      boundary_q      <= '0;
      avail_q         <= '0;
      closed_q        <= 1'b0;
      aborted_q       <= 1'b0;
      length_q        <= '0;
      last_q          <= 1'b0;
      addr_low_q      <= '0;
      offer_valid_q   <= 1'b0;
      offer_addr_q    <= '0;
      header_word_q   <= '0;
    end else if (hold) begin
      burst_q       <= BURST_IDLE;
      offer_valid_q <= 1'b0;
      if (recovery_q == REC_DISCARD && slots_empty) begin
        issue_ptr_q <= alloc_ptr_q;
      end
    end else begin
      case (burst_q)
        BURST_IDLE: begin
          if (issue_ptr_q != alloc_ptr_q) begin
            payload_start_q <= {1'b0, issue_slot.start} + 29'(HEADER_WORDS);
            issued_q        <= '0;
            header_phase_q  <= 1'b0;
            burst_q         <= BURST_WRAP;
          end
        end
        BURST_WRAP: begin
          position_q <= wrap_diff[28] ? payload_start_q[27:0] : wrap_diff[27:0];
          burst_q    <= BURST_CALC;
        end
        BURST_CALC: begin
          left_q     <= (header_phase_q ? 20'(HEADER_WORDS) : issue_slot.words) - issued_q;
          boundary_q <= 9'd256 - 9'(position_q[7:0]);
          avail_q    <= fifo_unclaimed;
          closed_q   <= issue_slot.closed;
          aborted_q  <= issue_slot.aborted;
          burst_q    <= BURST_FORM;
        end
        BURST_FORM: begin
          if (issue_done) begin
            issue_ptr_q <= issue_ptr_q + 5'd1;
            burst_q     <= BURST_IDLE;
          end else if (left_q == 0) begin
            if (closed_q && !header_phase_q) begin
              header_phase_q <= 1'b1;
              issued_q       <= '0;
              position_q     <= issue_slot.start;
            end
            burst_q <= BURST_CALC;
          end else if (header_phase_q || claim_valid) begin
            length_q      <= length_now;
            last_q        <= header_phase_q && 20'(length_now) == left_q;
            header_word_q <= issued_q[2:0];
            burst_q       <= BURST_ADDR_LOW;
          end else begin
            burst_q <= BURST_CALC;
          end
        end
        BURST_ADDR_LOW: begin
          addr_low_q <= {1'b0, base_q[31:12], 12'b0} + {1'b0, position_q[27:0], 4'b0};
          position_q <= (position_next == ring_words_q) ? '0 : position_next;
          issued_q   <= issued_q + 20'(length_q);
          burst_q    <= BURST_ADDR_HIGH;
        end
        BURST_ADDR_HIGH: begin
          offer_addr_q  <= {base_q[AXI_ADDR_W-1:32] + 32'(addr_low_q[32]), addr_low_q[31:0]};
          offer_valid_q <= 1'b1;
          burst_q       <= BURST_OFFER;
        end
        BURST_OFFER: begin
          if (offer_accept) begin
            offer_valid_q <= 1'b0;
            burst_q       <= BURST_CALC;
          end
        end
        default: burst_q <= BURST_IDLE;
      endcase
    end
  end

  assign offer_valid       = offer_valid_q;
  assign offer_addr        = offer_addr_q;
  assign offer_len         = 4'(length_q - 5'd1);
  assign offer_header      = header_phase_q;
  assign offer_last        = last_q;
  assign offer_header_word = header_word_q;

  // SLOT TABLE AND PUBLICATION
  logic [3:0] close_index;
  logic       skip_aborted;
  logic [4:0] issued_slots;
  logic [4:0] publish_offset;
  logic [4:0] publish_next_ptr;

  assign close_index = close_new ? alloc_ptr_q[3:0] : alloc_ptr_q[3:0] - 4'd1;
  assign skip_aborted = !slots_empty && publish_ptr_q != issue_ptr_q && publish_slot.closed
                      && publish_slot.aborted && !publish && recovery_q == REC_NORMAL;

  // Aborted slots leave one per cycle, so aborted records without bursts can
  // still sit ahead of a record whose last response arrives. A publication
  // therefore takes the first issued slot that is not aborted.
  assign issued_slots = issue_ptr_q - publish_ptr_q;

  always_comb begin
    publish_offset = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (5'(i) < issued_slots && !slot_q[4'(publish_ptr_q[3:0]+4'(i))].aborted) begin
        publish_offset = 5'(i);
      end
    end
  end

  assign publish_next_ptr = publish_ptr_q + publish_offset;
  assign head_move = publish;
  assign head_next = slot_q[publish_next_ptr[3:0]].finish;

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      slot_q[alloc_ptr_q[3:0]].start   <= alloc_start;
      slot_q[alloc_ptr_q[3:0]].finish  <= alloc_end;
      slot_q[alloc_ptr_q[3:0]].words   <= alloc_words;
      slot_q[alloc_ptr_q[3:0]].closed  <= 1'b0;
      slot_q[alloc_ptr_q[3:0]].aborted <= 1'b0;
    end
    if (close_valid) begin
      slot_q[close_index].closed     <= 1'b1;
      slot_q[close_index].aborted    <= close_aborted;
      slot_q[close_index].words      <= close_words;
      slot_q[close_index].drop_count <= close_drop_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q   <= '0;
      publish_ptr_q <= '0;
      head_q        <= '0;
    end else begin
      if (alloc_valid) begin
        alloc_ptr_q <= alloc_ptr_q + 5'd1;
      end
      if (publish) begin
        head_q        <= head_next;
        publish_ptr_q <= publish_next_ptr + 5'd1;
      end else if (skip_aborted || discard_step) begin
        publish_ptr_q <= publish_ptr_q + 5'd1;
      end
      if (start_ring) begin
        head_q <= tail_words_q;
      end
    end
  end

  assign head                 = {head_q, 4'b0};

  assign ring_start           = start_ring;
  assign burst_claim          = claim_valid;
  assign burst_claim_count    = claim_count;
  assign fifo_unclaimed_words = fifo_unclaimed;
  assign fifo_read            = read_valid && !read_header;

  // DROP EVENTS
  logic [7:0] drops_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drops_pending_q <= '0;
      dropped_event   <= 1'b0;
      published_event <= 1'b0;
    end else begin
      drops_pending_q <= drops_pending_q + 8'(drop_count_inc) + 8'(discard_valid)
                       - 8'(drops_pending_q != 0);
      dropped_event <= drops_pending_q != 0;
      published_event <= publish;
    end
  end

  // INTERRUPT COALESCING
  logic [15:0] irq_published_q;
  logic [31:0] irq_timer_q;
  logic [15:0] irq_threshold;
  logic        irq_request;

  assign irq_threshold = (irq_count_q == 0) ? 16'd1 : irq_count_q;
  assign irq_request = irq_published_q != 0 && (irq_published_q >= irq_threshold
                     || (irq_timeout_q != 0 && irq_timer_q >= irq_timeout_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_published_q <= '0;
      irq_timer_q     <= '0;
      irq             <= 1'b0;
    end else begin
      irq <= irq_request;
      if (irq_request) begin
        irq_published_q <= 16'(publish);
        irq_timer_q     <= '0;
      end else begin
        if (publish && irq_published_q != 16'hFFFF) begin
          irq_published_q <= irq_published_q + 16'd1;
        end
        irq_timer_q <= (irq_published_q != 0) ? irq_timer_q + 32'd1 : '0;
      end
    end
  end

endmodule
