// Radix-2 single-path delay-feedback stage, eight lanes in lockstep.
module kfs_fft_sdf_stage
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT,
    parameter int unsigned STAGE = 0,
    parameter int unsigned LATENCY = 0,  // input register to this stage's input
    localparam int unsigned POSITION_W = LOG2_POINTS - LOG2_LANES
) (
    input logic clk,
    input logic rst_n,
    input logic [POSITION_W-1:0] frame_position_next,  // input register, next cycle
    input kfs_complex_lanes_t data_in,
    input logic upstream_valid,
    input logic [FFT_STAGES_MAX-1:0] upstream_shift,
    input logic upstream_overflow,
    output kfs_complex_lanes_t data_out,
    output logic frame_valid,  // with data_out
    output logic [FFT_STAGES_MAX-1:0] frame_shift,  // with data_out
    output logic frame_overflow,  // last frame that left
    output logic saturated
);

  localparam int unsigned FRAME_CYCLES = 1 << POSITION_W;
  localparam int unsigned SPAN = 1 << (POSITION_W - 1 - STAGE);
  localparam int unsigned HALF_BIT = POSITION_W - 1 - STAGE;
  localparam bit SECOND_OF_PAIR = (STAGE % 2) == 1;

  // POSITIONS
  // Positions are registered from the input counter's next value, so the
  // butterfly controls leave flops.
  logic [POSITION_W-1:0] position_in_q;
  logic [POSITION_W-1:0] position_out_q;
  logic                  second_half;
  logic                  rotate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_in_q  <= '0;
      position_out_q <= '0;
    end else begin
      position_in_q  <= frame_position_next - POSITION_W'(LATENCY % FRAME_CYCLES);
      position_out_q <= frame_position_next - POSITION_W'((LATENCY + SPAN + 1) % FRAME_CYCLES);
    end
  end

  assign second_half = position_in_q[HALF_BIT];

  if (SECOND_OF_PAIR) begin : g_rotate
    assign rotate = position_in_q[HALF_BIT+1] & second_half;
  end else begin : g_no_rotate
    assign rotate = 1'b0;
  end

  // FRAME ATTRIBUTES
  // The compute copy switches one cycle before the first result of a frame
  // is formed, the output copy when that result leaves.
  logic                      compute_valid_q;
  logic [FFT_STAGES_MAX-1:0] compute_shift_q;
  logic                      overflow_q;
  logic                      frame_last;
  logic                      compute_last;

  assign compute_last = position_out_q == POSITION_W'(FRAME_CYCLES - 2);
  assign frame_last   = position_out_q == POSITION_W'(FRAME_CYCLES - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compute_valid_q <= 1'b0;
      compute_shift_q <= '0;
      frame_valid     <= 1'b0;
      frame_shift     <= '0;
      overflow_q      <= 1'b0;
      frame_overflow  <= 1'b0;
    end else begin
      if (compute_last) begin
        compute_valid_q <= upstream_valid;
        compute_shift_q <= upstream_shift;
      end
      if (frame_last) begin
        frame_valid    <= compute_valid_q;
        frame_shift    <= compute_shift_q;
        frame_overflow <= overflow_q | saturated | upstream_overflow;
        overflow_q     <= 1'b0;
      end else begin
        overflow_q <= overflow_q | saturated;
      end
    end
  end

  // BUTTERFLY
  // The stage's -j is applied inside the butterfly, so no negation sits on
  // the path.
  kfs_complex_lanes_t delay_in;
  kfs_complex_lanes_t delay_out;
  kfs_complex_lanes_t result;
  logic [LANES-1:0] lane_over;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    kfs_complex_t sum;
    kfs_complex_t difference;

    kfs_fft_butterfly u_butterfly (
        .a         (delay_out[lane]),
        .b         (data_in[lane]),
        .shift     (compute_shift_q[STAGE]),
        .rotate    (rotate),
        .sum       (sum),
        .difference(difference),
        .saturated (lane_over[lane])
    );

    assign result[lane]   = second_half ? sum : delay_out[lane];
    assign delay_in[lane] = second_half ? difference : data_in[lane];
  end

  kfs_fft_delay #(
      .WIDTH($bits(kfs_complex_lanes_t)),
      .DEPTH(SPAN)
  ) u_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .data_in (delay_in),
      .data_out(delay_out)
  );

  always_ff @(posedge clk) begin
    data_out <= result;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saturated <= 1'b0;
    end else begin
      saturated <= second_half & compute_valid_q & (|lane_over);
    end
  end

endmodule
