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
  localparam logic signed [DATA_W:0] DATA_MAX = (DATA_W + 1)'((1 << (DATA_W - 1)) - 1);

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
  // The stage's -j is folded into the choice of add or subtract, and the
  // rounding one into the same adder, so no negation sits on the path.
  function automatic logic [DATA_W:0] combine(input logic signed [DATA_W-1:0] a,
                                              input logic signed [DATA_W-1:0] b,
                                              input logic subtract, input logic shift);
    logic signed [  DATA_W:0] total;
    logic signed [DATA_W-1:0] value;
    logic                     over;
    if (subtract) begin
      total = (DATA_W + 1)'(a) - (DATA_W + 1)'(b) + (DATA_W + 1)'(shift);
    end else begin
      total = (DATA_W + 1)'(a) + (DATA_W + 1)'(b) + (DATA_W + 1)'(shift);
    end
    value = shift ? DATA_W'(total >>> 1) : DATA_W'(total);
    over = !shift && ((total[DATA_W] ^ total[DATA_W-1])
        || (total[DATA_W] && total[DATA_W-1] && !(|total[DATA_W-2:0])));
    if (over) begin
      value = total[DATA_W] ? -DATA_W'(DATA_MAX) : DATA_W'(DATA_MAX);
    end
    return {over, value};
  endfunction

  kfs_complex_lanes_t delay_in;
  kfs_complex_lanes_t delay_out;
  kfs_complex_lanes_t result;
  logic [LANES-1:0] lane_over;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      kfs_complex_t              point;
      kfs_complex_t              head;
      logic                      shift;
      logic signed  [DATA_W-1:0] operand_re;
      logic signed  [DATA_W-1:0] operand_im;
      logic         [  DATA_W:0] sum_re;
      logic         [  DATA_W:0] sum_im;
      logic         [  DATA_W:0] difference_re;
      logic         [  DATA_W:0] difference_im;

      point = data_in[lane];
      head = delay_out[lane];
      shift = compute_shift_q[STAGE];

      // -j (re, im) is (im, -re)
      operand_re = rotate ? point.im : point.re;
      operand_im = rotate ? point.re : point.im;
      sum_re = combine(head.re, operand_re, 1'b0, shift);
      sum_im = combine(head.im, operand_im, rotate, shift);
      difference_re = combine(head.re, operand_re, 1'b1, shift);
      difference_im = combine(head.im, operand_im, !rotate, shift);
      lane_over[lane] = sum_re[DATA_W] | sum_im[DATA_W] | difference_re[DATA_W]
          | difference_im[DATA_W];

      if (second_half) begin
        result[lane].re   = sum_re[DATA_W-1:0];
        result[lane].im   = sum_im[DATA_W-1:0];
        delay_in[lane].re = difference_re[DATA_W-1:0];
        delay_in[lane].im = difference_im[DATA_W-1:0];
      end else begin
        result[lane]   = head;
        delay_in[lane] = point;
      end
    end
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
