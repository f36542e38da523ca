// Tap and coefficient memories of the polyphase FIR, with frame control and the table port.
module kfs_pfb_memory
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT,
    localparam int unsigned TAPS = 4
) (
    input logic clk,
    input logic rst_n,

    input kfs_frame_t        ingress_pfb_frame,
    input kfs_sample_lanes_t ingress_pfb_x,
    input kfs_sample_lanes_t ingress_pfb_y,

    input  kfs_table_req_t table_req,
    output kfs_table_rsp_t table_rsp,

    output kfs_sample_t [LANES-1:0][TAPS-1:0]             memory_lane_x,     // tap 0 is frame S-3
    output kfs_sample_t [LANES-1:0][TAPS-1:0]             memory_lane_y,
    output logic        [LANES-1:0][TAPS-1:0][COEF_W-1:0] memory_lane_coef,
    output kfs_frame_t                                    pfb_fft_frame
);

  // SIZES
  localparam int unsigned POINTS = 1 << LOG2_POINTS;
  localparam int unsigned ROW_W = log2_frame_cycles(LOG2_POINTS);
  localparam int unsigned ROWS = 1 << ROW_W;
  localparam int unsigned PAIR_W = ROW_W - 1;  // double-width word address
  localparam int unsigned POLS = 2;
  localparam int unsigned SLOTS = 3;  // stored frames S-3, S-2, S-1
  localparam int unsigned TAPS_STORED = 2;
  localparam int unsigned WARM_FRAMES = 3;
  localparam int unsigned STAGES = 6;  // registered input to output register

  // TYPES
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef coef_t [LANES-1:0] coef_lanes_t;
  typedef coef_lanes_t [TAPS_STORED-1:0] coef_row_t;  // [tap][lane]
  typedef kfs_sample_lanes_t [POLS-1:0] pol_samples_t;  // pol 0 is X
  typedef pol_samples_t [SLOTS-1:0] frame_slots_t;  // slot 0 is the oldest frame
  typedef frame_slots_t [1:0] tap_word_t;  // [row parity]

  typedef struct packed {
    logic valid;
    logic frame_start;
    logic frame_end;
    logic emit;
    logic odd;
  } beat_t;

  // INPUT REGISTER
  beat_t                    in_beat_q;
  logic         [ROW_W-1:0] in_row_q;
  logic         [ROW_W-1:0] row_count_q;
  pol_samples_t             in_samples_q;
  pol_samples_t             even_samples_q;  // frame S samples of the even row of a pair
  kfs_tag_t                 in_tag_q;
  kfs_status_t              in_status_q;
  logic         [      1:0] warm_count_q;
  logic         [SLOTS-1:0] zero_filled_history_q;  // frames S-1, S-2, S-3

  logic         [ROW_W-1:0] row_next;
  assign row_next = ingress_pfb_frame.frame_start ? '0 : row_count_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_beat_q   <= '0;
      row_count_q <= '0;
    end else begin
      in_beat_q.valid       <= ingress_pfb_frame.valid;
      in_beat_q.frame_start <= ingress_pfb_frame.valid & ingress_pfb_frame.frame_start;
      in_beat_q.frame_end   <= ingress_pfb_frame.valid & ingress_pfb_frame.frame_end;
      in_beat_q.emit        <= 1'b0;
      in_beat_q.odd         <= row_next[0];
      if (ingress_pfb_frame.valid) begin
        row_count_q <= row_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    in_row_q        <= row_next;
    in_samples_q[0] <= ingress_pfb_x;
    in_samples_q[1] <= ingress_pfb_y;
    in_tag_q        <= ingress_pfb_frame.tag;
    in_status_q     <= ingress_pfb_frame.status;
    if (in_beat_q.valid && !in_row_q[0]) begin
      even_samples_q <= in_samples_q;
    end
  end

  // WARM-UP AND STATUS HISTORY
  logic in_emit;
  assign in_emit = (warm_count_q == 2'(WARM_FRAMES));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_count_q          <= '0;
      zero_filled_history_q <= '0;
    end else if (!in_beat_q.valid) begin
      warm_count_q <= '0;
    end else if (in_beat_q.frame_end) begin
      if (!in_emit) begin
        warm_count_q <= warm_count_q + 1'b1;
      end
      zero_filled_history_q <= {zero_filled_history_q[SLOTS-2:0], in_status_q.zero_filled};
    end
  end

  // TAG AND STATUS HOLD
  // One register each carries the tag and status of the frame in flight,
  // because frames are far longer than the pipeline.
  kfs_tag_t    tag_hold_q;
  kfs_status_t status_hold_q;

  always_ff @(posedge clk) begin
    if (in_beat_q.frame_start) begin
      tag_hold_q <= in_tag_q;
    end
    if (in_beat_q.frame_end) begin
      status_hold_q             <= in_status_q;
      status_hold_q.zero_filled <= in_status_q.zero_filled | (|zero_filled_history_q);
    end
  end

  // TABLE ACCESS SIGNALS
  logic                  table_write_row;
  logic                  table_read;
  logic      [ROW_W-1:0] table_row;
  coef_row_t             staging_q;
  coef_row_t             staging_next;

  // READ-AHEAD ROW
  // Reads are issued RAM_READ_LATENCY - 1 cycles ahead of their beat, at the
  // row that beat will have. Rows run on without a gap inside a run, and the
  // first beats of a run read ahead wrongly only in the warm-up frames, whose
  // taps are shifted out before the first emitted frame.
  localparam int unsigned READ_AHEAD = RAM_READ_LATENCY - 1;

  if (READ_AHEAD % 2 != 0) begin : g_latency_check
    $error("kfs_pfb: RAM_READ_LATENCY - 1 must be even, so that reads stay on even rows");
  end

  logic [ROW_W-1:0] ahead_row;
  assign ahead_row = in_row_q + ROW_W'(READ_AHEAD);

  // TAP MEMORY
  // Even frame cycles read the row pair of the read-ahead row, and odd cycles
  // write back the pair of the current row shifted by one frame. The write
  // data is pure wiring from the RAM output, which holds the pair read for
  // the even row before it.
  tap_word_t tap_rdata;
  tap_word_t tap_wdata;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      tap_wdata[half][0] = tap_rdata[half][1];
      tap_wdata[half][1] = tap_rdata[half][2];
    end
    tap_wdata[0][2] = even_samples_q;
    tap_wdata[1][2] = in_samples_q;
  end

  kfs_ram_sp #(
      .WIDTH($bits(tap_word_t)),
      .DEPTH(ROWS / 2)
  ) u_tap_ram (
      .clk  (clk),
      .en   (in_beat_q.valid),
      .we   (in_row_q[0]),
      .addr (in_row_q[0] ? in_row_q[ROW_W-1:1] : ahead_row[ROW_W-1:1]),
      .wdata(tap_wdata),
      .rdata(tap_rdata)
  );

  // COEFFICIENT BANKS
  // Row r and its mirror row ~r have opposite parity. Each bank serves one of
  // them every cycle.
  logic      [PAIR_W-1:0]             mirror_pair;
  logic      [       1:0]             coef_en;
  logic      [       1:0]             coef_we;
  logic      [       1:0][PAIR_W-1:0] coef_addr;
  coef_row_t [       1:0]             coef_rdata;

  assign mirror_pair = ~ahead_row[ROW_W-1:1];

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      coef_en[bank]   = in_beat_q.valid;
      coef_we[bank]   = 1'b0;
      coef_addr[bank] = (ahead_row[0] == bank[0]) ? ahead_row[ROW_W-1:1] : mirror_pair;
      if (table_write_row || table_read) begin
        coef_en[bank]   = (table_row[0] == bank[0]);
        coef_we[bank]   = table_write_row;
        coef_addr[bank] = table_row[ROW_W-1:1];
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_coef_bank
    kfs_ram_sp #(
        .WIDTH($bits(coef_row_t)),
        .DEPTH(ROWS / 2)
    ) u_coef_ram (
        .clk  (clk),
        .en   (coef_en[bank]),
        .we   (coef_we[bank]),
        .addr (coef_addr[bank]),
        .wdata(staging_next),
        .rdata(coef_rdata[bank])
    );
  end

  // PIPELINE CONTROL
  beat_t [STAGES-1:0] beat_q;  // beat_q[0] is one cycle after the input register

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else begin
      beat_q[0]      <= in_beat_q;
      beat_q[0].emit <= in_beat_q.valid & in_emit;
      for (int stage = 1; stage < STAGES; stage++) begin
        beat_q[stage] <= beat_q[stage-1];
      end
    end
  end

  // LANE OPERANDS
  // Lane l takes taps 0 and 1 from lane l of the near row and taps 2 and 3
  // from lane 7-l of the mirror row.
  pol_samples_t                                   samples_s1_q;
  kfs_sample_t  [LANES-1:0][TAPS-1:0]             lane_x_q;
  kfs_sample_t  [LANES-1:0][TAPS-1:0]             lane_y_q;
  logic         [LANES-1:0][TAPS-1:0][COEF_W-1:0] lane_coef_q;

  always_ff @(posedge clk) begin
    samples_s1_q <= in_samples_q;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        lane_x_q[lane][slot] <= tap_rdata[beat_q[0].odd][slot][0][lane];
        lane_y_q[lane][slot] <= tap_rdata[beat_q[0].odd][slot][1][lane];
      end
      lane_x_q[lane][TAPS-1] <= samples_s1_q[0][lane];
      lane_y_q[lane][TAPS-1] <= samples_s1_q[1][lane];
      lane_coef_q[lane][0]   <= coef_rdata[beat_q[0].odd][0][lane];
      lane_coef_q[lane][1]   <= coef_rdata[beat_q[0].odd][1][lane];
      lane_coef_q[lane][2]   <= coef_rdata[~beat_q[0].odd][1][LANES-1-lane];
      lane_coef_q[lane][3]   <= coef_rdata[~beat_q[0].odd][0][LANES-1-lane];
    end
  end

  assign memory_lane_x    = lane_x_q;
  assign memory_lane_y    = lane_y_q;
  assign memory_lane_coef = lane_coef_q;

  // OUTPUT
  // The operands line up with beat_q[1] and every lane adds four registers,
  // so the last beat register meets the lane results.
  /* verilator lint_off UNUSEDSIGNAL */
  // The row parity is not needed past the tap memory.
  beat_t out_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  assign out_beat = beat_q[STAGES-1];

  always_comb begin
    pfb_fft_frame             = '0;
    pfb_fft_frame.valid       = out_beat.valid & out_beat.emit;
    pfb_fft_frame.frame_start = out_beat.valid & out_beat.emit & out_beat.frame_start;
    pfb_fft_frame.frame_end   = out_beat.valid & out_beat.emit & out_beat.frame_end;
    pfb_fft_frame.tag         = tag_hold_q;
    pfb_fft_frame.status      = status_hold_q;
  end

  // TABLE ACCESS
  // An access is refused in any cycle with an input beat or a beat in the
  // pipeline, because the coefficient RAMs are read on every beat.
  localparam int unsigned INDEX_W = LOG2_POINTS + 1;

  logic                        table_hit;
  logic                        table_answered_q;
  logic                        table_busy;
  logic                        table_in_range;
  logic [         INDEX_W-1:0] table_index;
  logic                        table_tap;
  logic [      LOG2_LANES-1:0] table_lane;
  logic [RAM_READ_LATENCY-1:0] read_pending_q;  // bit i: read issued i + 1 cycles ago
  logic                        read_bank_q;
  logic                        read_tap_q;
  logic [      LOG2_LANES-1:0] read_lane_q;
  logic                        done_q;
  logic                        error_q;
  logic [     TABLE_TAG_W-1:0] tag_q;
  logic [      APB_DATA_W-1:0] rdata_q;

  assign table_hit = table_req.valid & (table_req.table_id == TABLE_PFB_COEF) & !table_answered_q
                   & !(|read_pending_q) & !done_q;
  logic pipeline_valid;

  always_comb begin
    pipeline_valid = in_beat_q.valid;
    for (int stage = 0; stage < STAGES; stage++) begin
      pipeline_valid |= beat_q[stage].valid;
    end
  end

  assign table_busy = ingress_pfb_frame.valid | pipeline_valid;
  assign table_in_range = (table_req.index < TABLE_INDEX_W'(2 * POINTS));
  assign table_index = table_req.index[INDEX_W-1:0];
  assign table_tap = table_index[LOG2_POINTS];
  assign table_lane = table_index[LOG2_LANES-1:0];
  assign table_row = table_index[LOG2_POINTS-1:LOG2_LANES];
  assign table_write_row = table_hit & !table_busy & table_in_range & table_req.write & table_tap
                         & (table_lane == LOG2_LANES'(LANES - 1));
  assign table_read = table_hit & !table_busy & table_in_range & !table_req.write;

  always_comb begin
    staging_next = staging_q;
    staging_next[table_tap][table_lane] = table_req.wdata[COEF_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (table_hit && !table_busy && table_in_range && table_req.write) begin
      staging_q <= staging_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_answered_q <= 1'b0;
      read_pending_q   <= '0;
      done_q           <= 1'b0;
      error_q          <= 1'b0;
      tag_q            <= '0;
    end else begin
      done_q         <= 1'b0;
      error_q        <= 1'b0;
      read_pending_q <= {read_pending_q[RAM_READ_LATENCY-2:0], 1'b0};
      if (!table_req.valid) begin
        table_answered_q <= 1'b0;
      end else if (done_q) begin
        table_answered_q <= 1'b1;
      end
      if (table_hit) begin
        tag_q <= table_req.tag;
        if (table_busy || !table_in_range) begin
          done_q  <= 1'b1;
          error_q <= 1'b1;
        end else if (table_req.write) begin
          done_q <= 1'b1;
        end else begin
          read_pending_q[0] <= 1'b1;
        end
      end
      if (read_pending_q[RAM_READ_LATENCY-1]) begin
        done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (table_read) begin
      read_bank_q <= table_row[0];
      read_tap_q  <= table_tap;
      read_lane_q <= table_lane;
    end
    if (read_pending_q[RAM_READ_LATENCY-1]) begin
      rdata_q <= APB_DATA_W'(coef_rdata[read_bank_q][read_tap_q][read_lane_q]);
    end else if (table_hit) begin
      rdata_q <= '0;
    end
  end

  assign table_rsp.done  = done_q;
  assign table_rsp.error = error_q;
  assign table_rsp.tag   = tag_q;
  assign table_rsp.rdata = rdata_q;

endmodule
