// Cross-lane 8-point DFT in three radix-2 stages, output in bit-reversed lane order.
module kfs_fft_cross
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT,
    parameter int unsigned LATENCY = 64,
    localparam int unsigned POSITION_W = LOG2_POINTS - LOG2_LANES
) (
    input logic clk,
    input logic rst_n,
    input logic [POSITION_W-1:0] frame_position_next,
    input kfs_complex_lanes_t data_in,
    input logic upstream_valid,
    input logic [FFT_STAGES_MAX-1:0] upstream_shift,
    input logic upstream_overflow,
    output kfs_complex_lanes_t data_out,
    output logic frame_valid,
    output logic frame_last,  // last beat of a frame on data_out
    output logic frame_overflow,  // with frame_last
    output logic [2:0] saturated  // stages m, m+1, m+2
);

  localparam int unsigned FRAME_CYCLES = 1 << POSITION_W;
  localparam int unsigned FIRST_STAGE = POSITION_W;
  localparam int unsigned MULTIPLY_CYCLES = 3;
  localparam int unsigned CYCLES = 3 + MULTIPLY_CYCLES;
  localparam logic signed [DATA_W:0] DATA_MAX = (DATA_W + 1)'((1 << (DATA_W - 1)) - 1);
  localparam logic signed [TWIDDLE_W-1:0] HALF_ROOT = 16'sd23170;  // 32768 cos(pi/4), rounded down

  // a + b or a - b with the rounding one in the same adder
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

  // Sum and difference of two points. With rotate set, b is taken as -j b,
  // which only swaps parts and flips one operation.
  function automatic logic [4*DATA_W:0] butterfly(input kfs_complex_t a, input kfs_complex_t b,
                                                  input logic shift, input logic rotate);
    logic signed [DATA_W-1:0] operand_re;
    logic signed [DATA_W-1:0] operand_im;
    logic        [  DATA_W:0] sum_re;
    logic        [  DATA_W:0] sum_im;
    logic        [  DATA_W:0] difference_re;
    logic        [  DATA_W:0] difference_im;
    operand_re = rotate ? b.im : b.re;
    operand_im = rotate ? b.re : b.im;
    sum_re = combine(a.re, operand_re, 1'b0, shift);
    sum_im = combine(a.im, operand_im, rotate, shift);
    difference_re = combine(a.re, operand_re, 1'b1, shift);
    difference_im = combine(a.im, operand_im, !rotate, shift);
    return {
      sum_re[DATA_W] | sum_im[DATA_W] | difference_re[DATA_W] | difference_im[DATA_W],
      sum_re[DATA_W-1:0],
      sum_im[DATA_W-1:0],
      difference_re[DATA_W-1:0],
      difference_im[DATA_W-1:0]
    };
  endfunction

  function automatic kfs_complex_t minus_j(input kfs_complex_t value);
    minus_j.re = value.im;
    minus_j.im = -value.re;
  endfunction

  // STAGE M
  kfs_complex_lanes_t       first_s1;
  logic                     first_over;
  logic                     valid_s1;
  logic               [1:0] shift_s1;

  always_ff @(posedge clk) begin
    logic [3:0] over;
    for (int l = 0; l < 4; l++) begin
      logic [4*DATA_W:0] result;
      result = butterfly(data_in[l], data_in[l+4], upstream_shift[FIRST_STAGE], 1'b0);
      first_s1[l]   <= {result[4*DATA_W-1:3*DATA_W], result[3*DATA_W-1:2*DATA_W]};
      first_s1[l+4] <= {result[2*DATA_W-1:DATA_W], result[DATA_W-1:0]};
      over[l] = result[4*DATA_W];
    end
    first_over <= |over;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      shift_s1 <= '0;
    end else begin
      valid_s1 <= upstream_valid;
      shift_s1 <= upstream_shift[FIRST_STAGE+1+:2];
    end
  end

  // EIGHTH-TURN ROTATIONS
  // Lanes 5 and 7 are multiplied by W_8^1 and W_8^3, lane 6 by -j, and the
  // other lanes wait for the multipliers.
  kfs_complex_lanes_t       rotated_s4;
  kfs_complex_t             wait_q           [MULTIPLY_CYCLES] [LANES];
  logic               [1:0] rotate_saturated;
  logic                     over_q           [MULTIPLY_CYCLES];
  logic                     valid_q          [MULTIPLY_CYCLES];
  logic               [1:0] shift_q          [MULTIPLY_CYCLES];

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      wait_q[0][l] <= (l == 6) ? minus_j(first_s1[l]) : first_s1[l];
    end
    over_q[0] <= first_over;
    for (int i = 1; i < MULTIPLY_CYCLES; i++) begin
      wait_q[i] <= wait_q[i-1];
      over_q[i] <= over_q[i-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < MULTIPLY_CYCLES; i++) begin
        valid_q[i] <= 1'b0;
        shift_q[i] <= '0;
      end
    end else begin
      valid_q[0] <= valid_s1;
      shift_q[0] <= shift_s1;
      for (int i = 1; i < MULTIPLY_CYCLES; i++) begin
        valid_q[i] <= valid_q[i-1];
        shift_q[i] <= shift_q[i-1];
      end
    end
  end

  kfs_fft_cmul #(
      .FIXED_TWIDDLE(1'b1)
  ) u_cmul_eighth (
      .clk       (clk),
      .data_in   (first_s1[5]),
      .twiddle_re(HALF_ROOT),
      .twiddle_im(-HALF_ROOT),
      .data_out  (rotated_s4[5]),
      .saturated (rotate_saturated[0])
  );

  kfs_fft_cmul #(
      .FIXED_TWIDDLE(1'b1)
  ) u_cmul_three_eighths (
      .clk       (clk),
      .data_in   (first_s1[7]),
      .twiddle_re(-HALF_ROOT),
      .twiddle_im(-HALF_ROOT),
      .data_out  (rotated_s4[7]),
      .saturated (rotate_saturated[1])
  );

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      if (l != 5 && l != 7) begin
        rotated_s4[l] = wait_q[MULTIPLY_CYCLES-1][l];
      end
    end
  end

  logic valid_s4;
  logic stage_m_over_s4;

  assign valid_s4 = valid_q[MULTIPLY_CYCLES-1];
  assign stage_m_over_s4 = valid_s4 & (over_q[MULTIPLY_CYCLES-1] | (|rotate_saturated));

  // STAGE M+1
  // The -j on lanes 3 and 7 is applied inside the next butterfly.
  kfs_complex_lanes_t second_s5;
  logic               second_over;
  logic               valid_s5;
  logic               shift_s5;
  logic               stage_m_over_s5;

  always_ff @(posedge clk) begin
    logic [3:0] over;
    for (int g = 0; g < LANES; g += 4) begin
      for (int l = 0; l < 2; l++) begin
        logic         [4*DATA_W:0] result;
        kfs_complex_t              difference;
        result = butterfly(rotated_s4[g+l], rotated_s4[g+l+2], shift_q[MULTIPLY_CYCLES-1][0], 1'b0);
        difference = {result[2*DATA_W-1:DATA_W], result[DATA_W-1:0]};
        second_s5[g+l]   <= {result[4*DATA_W-1:3*DATA_W], result[3*DATA_W-1:2*DATA_W]};
        second_s5[g+l+2] <= difference;
        over[g/2+l] = result[4*DATA_W];
      end
    end
    second_over <= |over;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5        <= 1'b0;
      shift_s5        <= 1'b0;
      stage_m_over_s5 <= 1'b0;
    end else begin
      valid_s5        <= valid_s4;
      shift_s5        <= shift_q[MULTIPLY_CYCLES-1][1];
      stage_m_over_s5 <= stage_m_over_s4;
    end
  end

  // STAGE M+2
  logic third_over;
  logic valid_s6;
  logic earlier_over_s6;

  always_ff @(posedge clk) begin
    logic [3:0] over;
    for (int l = 0; l < LANES; l += 2) begin
      logic [4*DATA_W:0] result;
      result = butterfly(second_s5[l], second_s5[l+1], shift_s5, (l % 4) == 2);
      data_out[l]   <= {result[4*DATA_W-1:3*DATA_W], result[3*DATA_W-1:2*DATA_W]};
      data_out[l+1] <= {result[2*DATA_W-1:DATA_W], result[DATA_W-1:0]};
      over[l/2] = result[4*DATA_W];
    end
    third_over <= |over;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6        <= 1'b0;
      earlier_over_s6 <= 1'b0;
    end else begin
      valid_s6        <= valid_s5;
      earlier_over_s6 <= stage_m_over_s5 | (valid_s5 & second_over);
    end
  end

  assign frame_valid  = valid_s6;
  assign saturated[0] = stage_m_over_s4;
  assign saturated[1] = valid_s5 & second_over;
  assign saturated[2] = valid_s6 & third_over;

  // FRAME OVERFLOW
  logic [POSITION_W-1:0] position_out;
  logic                  beat_over;
  logic                  overflow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_out <= '0;
    end else begin
      position_out <= frame_position_next - POSITION_W'((LATENCY + CYCLES) % FRAME_CYCLES);
    end
  end
  assign frame_last = position_out == POSITION_W'(FRAME_CYCLES - 1);
  assign beat_over = earlier_over_s6 | saturated[2];
  assign frame_overflow = overflow_q | beat_over | upstream_overflow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= 1'b0;
    end else begin
      overflow_q <= frame_last ? 1'b0 : (overflow_q | beat_over);
    end
  end

endmodule
