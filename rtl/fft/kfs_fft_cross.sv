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
  localparam logic signed [TWIDDLE_W-1:0] HALF_ROOT = 16'sd23170;  // 32768 cos(pi/4), rounded down

  function automatic kfs_complex_t minus_j(input kfs_complex_t value);
    minus_j.re = value.im;
    minus_j.im = -value.re;
  endfunction

  // STAGE M
  kfs_complex_t             first_sum       [4];
  kfs_complex_t             first_difference[4];
  logic               [3:0] first_lane_over;
  kfs_complex_lanes_t       first_s1;
  logic                     first_over;
  logic                     valid_s1;
  logic               [1:0] shift_s1;

  for (genvar l = 0; l < 4; l++) begin : g_first
    kfs_fft_butterfly u_butterfly (
        .a         (data_in[l]),
        .b         (data_in[l+4]),
        .shift     (upstream_shift[FIRST_STAGE]),
        .rotate    (1'b0),
        .sum       (first_sum[l]),
        .difference(first_difference[l]),
        .saturated (first_lane_over[l])
    );
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < 4; l++) begin
      first_s1[l]   <= first_sum[l];
      first_s1[l+4] <= first_difference[l];
    end
    first_over <= |first_lane_over;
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
  kfs_complex_t             second_sum       [4];
  kfs_complex_t             second_difference[4];
  logic               [3:0] second_lane_over;
  kfs_complex_lanes_t       second_s5;
  logic                     second_over;
  logic                     valid_s5;
  logic                     shift_s5;
  logic                     stage_m_over_s5;

  for (genvar g = 0; g < LANES; g += 4) begin : g_second_group
    for (genvar l = 0; l < 2; l++) begin : g_second
      kfs_fft_butterfly u_butterfly (
          .a         (rotated_s4[g+l]),
          .b         (rotated_s4[g+l+2]),
          .shift     (shift_q[MULTIPLY_CYCLES-1][0]),
          .rotate    (1'b0),
          .sum       (second_sum[g/2+l]),
          .difference(second_difference[g/2+l]),
          .saturated (second_lane_over[g/2+l])
      );
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < LANES; g += 4) begin
      for (int l = 0; l < 2; l++) begin
        second_s5[g+l]   <= second_sum[g/2+l];
        second_s5[g+l+2] <= second_difference[g/2+l];
      end
    end
    second_over <= |second_lane_over;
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
  kfs_complex_t       third_sum       [4];
  kfs_complex_t       third_difference[4];
  logic         [3:0] third_lane_over;
  logic               third_over;
  logic               valid_s6;
  logic               earlier_over_s6;

  for (genvar l = 0; l < LANES; l += 2) begin : g_third
    kfs_fft_butterfly u_butterfly (
        .a         (second_s5[l]),
        .b         (second_s5[l+1]),
        .shift     (shift_s5),
        .rotate    ((l % 4) == 2),
        .sum       (third_sum[l/2]),
        .difference(third_difference[l/2]),
        .saturated (third_lane_over[l/2])
    );
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l += 2) begin
      data_out[l]   <= third_sum[l/2];
      data_out[l+1] <= third_difference[l/2];
    end
    third_over <= |third_lane_over;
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
