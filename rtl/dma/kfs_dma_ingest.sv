// Record admission, length check and FIFO write for one input stream.
module kfs_dma_ingest
  import kfs_pkg::*;
#(
    parameter int unsigned RING = 0,
    parameter int unsigned BEAT_W = DUMP_W,
    parameter int unsigned MAX_WRITE = 5,
    parameter int unsigned FIFO_DEPTH = 64,
    localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1),
    localparam int unsigned NWRITE_W = $clog2(MAX_WRITE + 1)
) (
    input logic clk,
    input logic rst_n,

    // SOURCE
    input kfs_record_ctrl_t              src_ctrl,
    input logic             [BEAT_W-1:0] src_data,
    input kfs_header_t                   src_header,

    // RING STATE
    input logic                    active,         // ring enabled and started
    input logic                    hold,           // error recovery, drop every record
    input logic                    slot_full,      // no record slot free
    input logic                    header_free,    // a header slot is free
    input logic [            27:0] ring_words,     // ring size in words
    input logic [            27:0] tail_words,
    input logic                    reload,         // reserve and free space from reload_offset
    input logic [            27:0] reload_offset,
    input logic                    discard_valid,
    input logic [            31:0] discard_drops,
    input logic [FIFO_COUNT_W-1:0] fifo_occupancy,

    // FIFO WRITE
    output logic                                 fifo_wr_valid,
    output logic [ NWRITE_W-1:0]                 fifo_wr_count,
    output logic [MAX_WRITE-1:0][AXI_DATA_W-1:0] fifo_wr_words,

    // RECORD SLOTS
    output logic               alloc_valid,
    output logic        [27:0] alloc_start,
    output logic        [27:0] alloc_end,
    output logic        [19:0] alloc_words,       // payload words expected
    output logic               close_valid,
    output logic               close_new,         // the closed record was allocated this cycle
    output logic               close_aborted,
    output logic        [19:0] close_words,       // payload words written
    output logic        [31:0] close_drop_count,
    output kfs_header_t        close_header,

    output logic [1:0] drop_count_inc,
    output logic       reload_busy
);

  localparam int unsigned HEADER_WORDS = HEADER_BYTES / 16;

  // INPUT REGISTER
  kfs_record_ctrl_t              ctrl_s1;
  logic             [BEAT_W-1:0] data_s1;
  kfs_header_t                   header_s1;
  logic             [      20:0] length_words_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_s1 <= '0;
    end else begin
      ctrl_s1 <= src_ctrl;
    end
  end

  always_ff @(posedge clk) begin
    data_s1         <= src_data;
    header_s1       <= src_header;
    length_words_s1 <= 21'((25'(src_ctrl.length) + 25'd15) >> 4);
  end

  // RECORD STATE
  logic                                 open_q;
  logic                                 parity_q;  // odd beat count so far, ring 0 only
  logic [         19:0]                 written_q;
  logic [         19:0]                 remaining_q;  // payload words the open record still expects
  logic [         27:0]                 record_start_q;
  logic [         20:0]                 record_words_q;
  logic [         27:0]                 reserve_q;
  logic [         27:0]                 free_q;
  logic [         27:0]                 credit_q;
  logic [         31:0]                 drop_counter_q;

  logic [MAX_WRITE-1:0][AXI_DATA_W-1:0] words;
  logic [ NWRITE_W-1:0]                 beat_count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 parity_now;  // parity this beat sees, ring 0 only
  /* verilator lint_on UNUSEDSIGNAL */

  // ADMISSION
  logic                                 start_beat;
  logic [         19:0]                 payload_expect;
  logic                                 space_ok;
  logic                                 admit;
  logic [         19:0]                 written_base;
  logic [         19:0]                 written_next;
  logic                                 fifo_ok;
  logic                                 length_ok;
  logic                                 beat_ok;
  logic                                 end_ok;
  logic                                 reload_s1_q;
  logic                                 reload_s2_q;
  logic                                 reloading;

  assign start_beat = ctrl_s1.valid && ctrl_s1.record_start;
  assign payload_expect = 20'(length_words_s1 - 21'(HEADER_WORDS));
  assign space_ok = {8'b0, length_words_s1} <= {1'b0, free_q};
  assign length_ok = length_words_s1 > 21'(HEADER_WORDS) && !length_words_s1[20];
  assign admit = start_beat && !open_q && !ctrl_s1.abort && active && !hold && !slot_full
               && !reloading && length_ok && space_ok;

  assign parity_now = open_q ? parity_q : 1'b0;
  assign written_base = open_q ? written_q : '0;
  assign written_next = written_base + 20'(beat_count);

  // FIFO room for every beat size, compared against constants, so that the
  // beat count only picks a result and no adder sits before the close decision
  logic [MAX_WRITE:0] fifo_room;

  for (genvar size = 0; size <= MAX_WRITE; size++) begin : g_fifo_room
    assign fifo_room[size] = 32'(fifo_occupancy) <= FIFO_DEPTH - size;
  end

  assign fifo_ok = fifo_room[beat_count];

  // Length checks for both cases, picked by open_q last. The open record
  // keeps its remaining words in a register, so the checks that decide a
  // close compare only against the small beat count and hold no wide adder.
  logic [20:0] beat_with_header;
  logic        remaining_high;
  logic        beat_ok_open;
  logic        beat_ok_new;
  logic        end_ok_open;
  logic        end_ok_new;

  assign beat_with_header = 21'(HEADER_WORDS) + 21'(beat_count);
  assign remaining_high = |remaining_q[19:NWRITE_W];
  assign beat_ok_open = remaining_high || (remaining_q[NWRITE_W-1:0] >= beat_count);
  assign beat_ok_new = beat_with_header <= length_words_s1;
  assign end_ok_open = !remaining_high && (remaining_q[NWRITE_W-1:0] == beat_count);
  assign end_ok_new = beat_with_header == length_words_s1;
  assign beat_ok = fifo_ok && (open_q ? beat_ok_open : beat_ok_new);
  assign end_ok = (open_q ? end_ok_open : end_ok_new) && header_free;

  // Outcome of this cycle for the open or newly admitted record
  logic abort_open;  // close the open record as aborted
  logic write_beat;
  logic close_ok;
  logic abort_new;  // admitted this cycle and aborted on its first beat
  logic drop_start;  // record start refused

  always_comb begin
    abort_open = 1'b0;
    write_beat = 1'b0;
    close_ok   = 1'b0;
    abort_new  = 1'b0;
    drop_start = 1'b0;
    if (open_q) begin
      if (hold || ctrl_s1.abort || start_beat) begin
        abort_open = 1'b1;
        drop_start = start_beat;
      end else if (ctrl_s1.valid) begin
        if (!beat_ok || (ctrl_s1.record_end && !end_ok)) begin
          abort_open = 1'b1;
        end else begin
          write_beat = 1'b1;
          close_ok   = ctrl_s1.record_end;
        end
      end
    end else if (start_beat) begin
      if (!admit) begin
        drop_start = 1'b1;
      end else if (!beat_ok || (ctrl_s1.record_end && !end_ok)) begin
        abort_new = 1'b1;
      end else begin
        write_beat = 1'b1;
        close_ok   = ctrl_s1.record_end;
      end
    end
  end

  assign fifo_wr_valid = write_beat;
  assign fifo_wr_count = beat_count;
  assign fifo_wr_words = words;

  // GEARBOX
  if (BEAT_W == AXI_DATA_W) begin : g_narrow
    assign parity_q = 1'b0;

    always_comb begin
      words      = '0;
      words[0]   = AXI_DATA_W'(data_s1);
      beat_count = NWRITE_W'(1);
    end
  end else begin : g_wide
    logic [AXI_DATA_W/2-1:0] residue_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        parity_q <= 1'b0;
      end else if (write_beat) begin
        parity_q <= !parity_now;
      end else if (admit) begin
        parity_q <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (write_beat) begin
        residue_q <= data_s1[BEAT_W-1-:AXI_DATA_W/2];
      end
    end

    // A 72-byte beat gives four words and an 8-byte residue, or five words
    // when it completes the residue of the previous beat.
    always_comb begin
      words = '0;
      if (!parity_now) begin
        for (int i = 0; i < 4; i++) begin
          words[i] = data_s1[i*AXI_DATA_W+:AXI_DATA_W];
        end
        words[4]   = {{(AXI_DATA_W / 2) {1'b0}}, data_s1[BEAT_W-1-:AXI_DATA_W/2]};
        beat_count = ctrl_s1.record_end ? NWRITE_W'(5) : NWRITE_W'(4);
      end else begin
        words[0] = {data_s1[AXI_DATA_W/2-1:0], residue_q};
        for (int i = 1; i < 5; i++) begin
          words[i] = data_s1[i*AXI_DATA_W-AXI_DATA_W/2+:AXI_DATA_W];
        end
        beat_count = NWRITE_W'(5);
      end
    end
  end

  // SLOT UPDATES
  logic [28:0] reserve_sum;
  logic [28:0] reserve_wrap;
  logic [27:0] reserve_end;

  assign reserve_sum      = {1'b0, reserve_q} + {8'b0, length_words_s1};
  assign reserve_wrap     = reserve_sum - {1'b0, ring_words};
  assign reserve_end      = reserve_wrap[28] ? reserve_sum[27:0] : reserve_wrap[27:0];

  assign alloc_valid      = admit;
  assign alloc_start      = reserve_q;
  assign alloc_end        = reserve_end;
  assign alloc_words      = payload_expect;
  assign close_valid      = abort_open || abort_new || close_ok;
  assign close_new        = admit;
  assign close_aborted    = abort_open || abort_new;
  assign close_words      = abort_new ? '0 : (abort_open ? written_q : written_next);
  assign close_drop_count = drop_counter_q;

  always_comb begin
    close_header             = header_s1;
    close_header.record_type = (RING == 0) ? RECORD_TYPE_INTEGRATOR : RECORD_TYPE_FILTERBANK;
    close_header.version     = HEADER_VERSION;
    close_header.magic       = HEADER_MAGIC;
    close_header.length      = 32'(ctrl_s1.length);
    close_header.drop_count  = drop_counter_q;
  end

  assign drop_count_inc = 2'(abort_open) + 2'(abort_new) + 2'(drop_start);

  // RECORD STATE UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q         <= 1'b0;
      written_q      <= '0;
      remaining_q    <= '0;
      record_start_q <= '0;
      record_words_q <= '0;
    end else begin
      if (admit) begin
        record_start_q <= reserve_q;
        record_words_q <= length_words_s1;
      end
      if (abort_open || abort_new || close_ok) begin
        open_q <= 1'b0;
      end else if (admit) begin
        open_q <= 1'b1;
      end
      if (write_beat) begin
        written_q <= written_next;
        remaining_q <= open_q ? remaining_q - 20'(beat_count)
                              : 20'(length_words_s1 - beat_with_header);
      end else if (admit) begin
        written_q <= '0;
      end
    end
  end

  // TAIL CREDIT
  // A tail write frees (tail_new - tail_old) mod size words. The difference
  // and its wrap are taken over two stages, so free space lags tail.
  logic [27:0] tail_s1_q;
  logic [27:0] tail_prev_q;
  logic [28:0] tail_delta_q;
  logic        tail_delta_valid_q;
  logic [27:0] tail_credit_q;
  logic [27:0] tail_delta_wrap;
  logic [27:0] credit_release;  // tail credit and the aborted record's words
  logic [28:0] reload_diff_q;

  assign tail_delta_wrap = tail_delta_q[27:0] + ring_words;
  assign credit_release  = tail_credit_q + 28'(record_words_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_s1_q          <= '0;
      tail_prev_q        <= '0;
      tail_delta_q       <= '0;
      tail_delta_valid_q <= 1'b0;
      tail_credit_q      <= '0;
      credit_q           <= '0;
    end else begin
      tail_s1_q <= tail_words;
      if (reload) begin
        tail_prev_q        <= tail_s1_q;
        tail_delta_valid_q <= 1'b0;
      end else begin
        tail_delta_valid_q <= tail_s1_q != tail_prev_q;
        tail_delta_q       <= {1'b0, tail_s1_q} - {1'b0, tail_prev_q};
        tail_prev_q        <= tail_s1_q;
      end
      if (reload || !tail_delta_valid_q) begin
        tail_credit_q <= '0;
      end else begin
        tail_credit_q <= tail_delta_q[28] ? tail_delta_wrap[27:0] : tail_delta_q[27:0];
      end
      if (reload) begin
        credit_q <= '0;
      end else begin
        credit_q <= abort_open ? credit_release : tail_credit_q;
      end
    end
  end

  // FREE SPACE AND RESERVE
  // Both sums are formed from registers, and the admission only picks one.
  logic [27:0] free_keep;
  logic [27:0] free_take;

  assign free_keep = free_q + credit_q;
  assign free_take = free_q + credit_q - 28'(length_words_s1);

  // DROP COUNTER
  // A cycle's outcome adds at most three, so the sums before it and their
  // upper bits plus one are formed from registers. The outcome then only
  // adds to the low two bits and picks the upper bits. The upper bits are
  // picked with AND-OR, because Yosys moves a multiplexer between two adders
  // ahead of them, which would put the increment back behind close_ok.
  logic [31:0] discard_add;
  logic [31:0] drop_keep;
  logic [29:0] drop_keep_up;
  logic [29:0] drop_clear_up;
  logic [31:0] drop_base;
  logic [29:0] drop_base_up;
  logic [ 2:0] drop_low;
  logic [31:0] drop_counter_next;

  assign discard_add       = discard_valid ? discard_drops : 32'd0;
  assign drop_keep         = drop_counter_q + discard_add;
  assign drop_keep_up      = drop_keep[31:2] + 30'd1;
  assign drop_clear_up     = discard_add[31:2] + 30'd1;
  assign drop_base         = close_ok ? discard_add : drop_keep;
  assign drop_base_up      = ({30{close_ok}} & drop_clear_up) | ({30{!close_ok}} & drop_keep_up);
  assign drop_low          = {1'b0, drop_base[1:0]} + 3'(drop_count_inc);
  assign drop_counter_next = {drop_low[2] ? drop_base_up : drop_base[31:2], drop_low[1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_q      <= '0;
      free_q         <= '0;
      reload_s1_q    <= 1'b0;
      reload_s2_q    <= 1'b0;
      reload_diff_q  <= '0;
      drop_counter_q <= '0;
    end else begin
      reload_s1_q <= reload;
      reload_s2_q <= reload_s1_q;

      if (reload) begin
        reserve_q <= reload_offset;
        free_q    <= '0;
      end else if (reload_s1_q) begin
        reload_diff_q <= {1'b0, tail_prev_q} - {1'b0, reserve_q} - 29'd1;
      end else if (reload_s2_q) begin
        free_q <= reload_diff_q[28] ? 28'(reload_diff_q + {1'b0, ring_words}) : reload_diff_q[27:0];
      end else begin
        if (admit && !abort_new) begin
          reserve_q <= reserve_end;
          free_q    <= free_take;
        end else begin
          free_q <= free_keep;
        end
        if (abort_open) begin
          reserve_q <= record_start_q;
        end
      end

      drop_counter_q <= drop_counter_next;
    end
  end

  assign reload_busy = reload_s1_q || reload_s2_q;
  assign reloading   = reload || reload_busy;

endmodule
