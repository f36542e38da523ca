// One trial lane of the dedispersion walk: delay, bin placement and run gathering.
module kfs_dedisp_walk_lane
  import kfs_pkg::*;
#(
    parameter  int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT,
    localparam int unsigned WORD_W      = LOG2_POINTS - 4,
    localparam int unsigned PRODUCT_W   = 28,
    localparam int unsigned RUNS_W      = 176                   // used, opening and 8 run sums
) (
    input logic clk,
    input logic rst_n,

    // GROUP
    input logic        run_end,    // run_end mark, abandons the group
    input logic        advance,    // the stream moves on
    input logic        flush,      // the stream has ended, hand over the last word
    input logic        load,       // word A of this lane is on the read data
    input logic [11:0] group_time, // t_in, saturating at 4,095

    // WORD A FIELDS
    input logic [WORD_W-1:0] state_base,
    input logic [       9:0] state_ring_words,
    input logic [      12:0] state_pointer,
    input logic [      11:0] state_m,

    // SHARED DELAY PIPELINE
    input logic [PRODUCT_W-1:0] coarse_s4,  // k_16g.u + 2^15 + 4i.(dk.u)
    input logic [PRODUCT_W-1:0] fine_s4,    // j.(dk.u), lane 4i + j
    input logic                 valid_s5,
    input logic [          7:0] value_s6,

    // RUN HANDOVER
    input  logic              selected,         // the pending word is the next read
    input  logic              rmw_read_grant,
    output logic              leave,            // the walk leaves the current word
    output logic              cur_valid,
    output logic              pending_valid,
    output logic [WORD_W-1:0] pending_address,
    output logic [RUNS_W-1:0] pending_runs
);

  localparam int unsigned FIELDS = 8;  // bins per word
  localparam int unsigned RUN_W = 20;  // a sample is below 2^20
  localparam int unsigned DELAY_W = 12;
  localparam int unsigned BIN_INDEX_W = 15;

  typedef struct packed {
    logic [FIELDS-1:0]            used;
    logic [FIELDS-1:0]            opening;
    logic [FIELDS-1:0][RUN_W-1:0] total;
  } runs_t;

  typedef struct packed {
    logic [WORD_W-1:0] address;
    runs_t             runs;
  } gather_t;

  if ($bits(runs_t) != RUNS_W) begin : g_runs_width_check
    $error("kfs_dedisp_walk_lane: RUNS_W does not match the run fields");
  end

  // DELAY
  logic [DELAY_W-1:0] s5_delay_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      s5_delay_q <= DELAY_W'((coarse_s4 + fine_s4) >> 16);
    end
  end

  // LANE CONSTANTS
  // From word A: p + m and p + B + m place a delay in the ring without a
  // subtraction chain, and t_in + m gives the skip test.
  logic [     WORD_W-1:0] lane_base_q;
  logic [    DELAY_W-1:0] lane_m_q;
  logic [BIN_INDEX_W-1:0] lane_open_bin_q;  // p + m
  logic [BIN_INDEX_W-1:0] lane_wrap_bin_q;  // p + B + m
  logic [      DELAY_W:0] lane_reach_q;  // t_in + m

  always_ff @(posedge clk) begin
    if (load) begin
      lane_base_q <= state_base;
      lane_m_q <= state_m;
      lane_open_bin_q <= BIN_INDEX_W'(state_pointer) + BIN_INDEX_W'(state_m);
      lane_wrap_bin_q <= BIN_INDEX_W'(state_pointer) + BIN_INDEX_W'(state_m)
                       + BIN_INDEX_W'({state_ring_words, 3'b000});
      lane_reach_q <= (DELAY_W + 1)'(group_time) + (DELAY_W + 1)'(state_m);
    end
  end

  // BIN PLACEMENT
  logic                   s6_hit_q;  // the channel adds into this lane
  logic                   s6_open_q;
  logic [            2:0] s6_field_q;
  logic [     WORD_W-1:0] s6_address_q;
  logic [BIN_INDEX_W-1:0] delay;
  logic [BIN_INDEX_W-1:0] bin;

  assign delay = BIN_INDEX_W'(s5_delay_q);
  assign bin   = (delay > lane_open_bin_q) ? lane_wrap_bin_q - delay : lane_open_bin_q - delay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_hit_q <= 1'b0;
    end else if (run_end) begin
      s6_hit_q <= 1'b0;
    end else if (advance) begin
      s6_hit_q <= valid_s5 && {1'b0, s5_delay_q} <= lane_reach_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      s6_open_q <= s5_delay_q == lane_m_q;
      s6_field_q <= bin[2:0];
      s6_address_q <= lane_base_q + WORD_W'(bin[BIN_INDEX_W-1:3]);
    end
  end

  // RUN GATHERING
  // The lane sums the channels of one word in cur_q and hands the word to
  // pending_q when the walk leaves it.
  gather_t cur_q;
  gather_t pending_q;
  logic    cur_valid_q;
  logic    pending_valid_q;
  logic    handover;

  assign leave = s6_hit_q && cur_valid_q && s6_address_q != cur_q.address;
  assign handover = flush ? cur_valid_q && !pending_valid_q : advance && leave;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q     <= 1'b0;
      pending_valid_q <= 1'b0;
    end else if (run_end) begin
      cur_valid_q     <= 1'b0;
      pending_valid_q <= 1'b0;
    end else begin
      pending_valid_q <= (pending_valid_q && !(rmw_read_grant && selected)) || handover;
      if (flush) begin
        cur_valid_q <= cur_valid_q && !handover;
      end else if (advance) begin
        cur_valid_q <= cur_valid_q || s6_hit_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (handover) begin
      pending_q <= cur_q;
    end
    if (!flush && advance && s6_hit_q) begin
      if (!cur_valid_q || leave) begin
        cur_q.address <= s6_address_q;
        cur_q.runs.used <= '0;
        cur_q.runs.opening <= '0;
        cur_q.runs.total <= '0;
        cur_q.runs.used[s6_field_q] <= 1'b1;
        cur_q.runs.opening[s6_field_q] <= s6_open_q;
        cur_q.runs.total[s6_field_q] <= RUN_W'(value_s6);
      end else begin
        cur_q.runs.used[s6_field_q] <= 1'b1;
        cur_q.runs.opening[s6_field_q] <= s6_open_q;
        cur_q.runs.total[s6_field_q] <= cur_q.runs.total[s6_field_q] + RUN_W'(value_s6);
      end
    end
  end

  assign cur_valid       = cur_valid_q;
  assign pending_valid   = pending_valid_q;
  assign pending_address = pending_q.address;
  assign pending_runs    = pending_q.runs;

endmodule
