// Stokes products of one channel, scaled, rounded and saturated to 16 bits.
module kfs_stokes_channel
  import kfs_pkg::*;
(
    input  logic               clk,
    input  kfs_complex_t       x_s0,
    input  kfs_complex_t       y_s0,
    input  logic         [4:0] shift_s1,
    output kfs_stokes_t        data_s7,
    output logic               saturated_s5  // clip changed one of the four values
);

  // SIZES
  localparam int unsigned SPLIT_W = 9;  // multiplier low part
  localparam int unsigned PARTIAL_W = DATA_W + SPLIT_W + 2;
  localparam int unsigned VALUE_W = 2 * DATA_W + 1;  // 37-bit full-precision sum
  localparam int unsigned CLAMP_W = STOKES_W + 2;

  typedef logic signed [DATA_W-1:0] data_t;
  typedef logic signed [PARTIAL_W-1:0] partial_t;
  typedef logic signed [VALUE_W-1:0] value_t;
  typedef logic signed [CLAMP_W-1:0] clamp_t;

  // Products: xx, yy, xy_re, xy_im
  localparam int unsigned PRODUCTS = 4;

  // STAGE 1, INPUT REGISTER
  data_t s1_xr;
  data_t s1_xi;
  data_t s1_yr;
  data_t s1_yi;

  always_ff @(posedge clk) begin
    s1_xr <= x_s0.re;
    s1_xi <= x_s0.im;
    s1_yr <= y_s0.re;
    s1_yi <= y_s0.im;
  end

  // STAGE 2, PARTIAL PRODUCTS
  // Each 18 x 18 product is split on the second factor into a signed high
  // part and an unsigned 9-bit low part.
  /* verilator lint_off UNUSEDSIGNAL */  // each function uses its own half of b
  function automatic partial_t times_high(data_t a, data_t b);
    logic signed [DATA_W-SPLIT_W-1:0] high;
    high = b[DATA_W-1:SPLIT_W];
    return PARTIAL_W'(a * high);
  endfunction

  function automatic partial_t times_low(data_t a, data_t b);
    logic signed [SPLIT_W:0] low;
    low = {1'b0, b[SPLIT_W-1:0]};
    return PARTIAL_W'(a * low);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Operands of each output, value = a.b + c.d (or a.b - c.d for xy_im)
  data_t [PRODUCTS-1:0] factor_a;
  data_t [PRODUCTS-1:0] factor_b;
  data_t [PRODUCTS-1:0] factor_c;
  data_t [PRODUCTS-1:0] factor_d;

  assign factor_a = {s1_xi, s1_xr, s1_yr, s1_xr};
  assign factor_b = {s1_yr, s1_yr, s1_yr, s1_xr};
  assign factor_c = {s1_yi, s1_xi, s1_yi, s1_xi};
  assign factor_d = {s1_xr, s1_yi, s1_yi, s1_xi};

  // The two products of an output are summed in stage 3, not here, because a
  // multiply followed by a sum did not fit the cycle with the margin.
  partial_t [PRODUCTS-1:0] s2_high_ab;
  partial_t [PRODUCTS-1:0] s2_low_ab;
  partial_t [PRODUCTS-1:0] s2_high_cd;
  partial_t [PRODUCTS-1:0] s2_low_cd;
  logic     [         4:0] s2_shift;

  always_ff @(posedge clk) begin
    for (int p = 0; p < PRODUCTS; p++) begin
      s2_high_ab[p] <= times_high(factor_a[p], factor_b[p]);
      s2_low_ab[p]  <= times_low(factor_a[p], factor_b[p]);
      s2_high_cd[p] <= times_high(factor_c[p], factor_d[p]);
      s2_low_cd[p]  <= times_low(factor_c[p], factor_d[p]);
    end
    s2_shift <= shift_s1;
  end

  // STAGE 3, FULL-PRECISION VALUES
  // The low 9 bits are summed on their own and their carry joins the upper
  // sum, so no adder is wider than 28 bits.
  localparam int unsigned UPPER_W = VALUE_W - SPLIT_W;
  localparam int unsigned XY_IM = 3;

  typedef logic signed [SPLIT_W+1:0] low_t;
  typedef logic signed [UPPER_W-1:0] upper_t;

  value_t [PRODUCTS-1:0] s3_value;
  logic   [         4:0] s3_shift;

  always_ff @(posedge clk) begin
    for (int p = 0; p < PRODUCTS; p++) begin
      low_t   low_ab;
      low_t   low_cd;
      low_t   low_sum;
      low_t   low_carry;
      upper_t upper;
      low_ab = low_t'({1'b0, s2_low_ab[p][SPLIT_W-1:0]});
      low_cd = low_t'({1'b0, s2_low_cd[p][SPLIT_W-1:0]});
      if (p == XY_IM) begin
        low_sum = low_ab - low_cd;
        low_carry = low_sum >>> SPLIT_W;
        upper = upper_t'(s2_high_ab[p]) - upper_t'(s2_high_cd[p])
              + upper_t'(s2_low_ab[p] >>> SPLIT_W) - upper_t'(s2_low_cd[p] >>> SPLIT_W)
              + upper_t'(low_carry);
      end else begin
        low_sum = low_ab + low_cd;
        low_carry = low_sum >>> SPLIT_W;
        upper = upper_t'(s2_high_ab[p]) + upper_t'(s2_high_cd[p])
              + upper_t'(s2_low_ab[p] >>> SPLIT_W) + upper_t'(s2_low_cd[p] >>> SPLIT_W)
              + upper_t'(low_carry);
      end
      s3_value[p] <= {upper, low_sum[SPLIT_W-1:0]};
    end
    s3_shift <= s2_shift;
  end

  // STAGE 4, SHIFT AND CLAMP
  // Shift by one less than the setting and keep the round bit. Values beyond
  // the clamp saturate whatever the rounding does, so 18 bits are enough.
  localparam clamp_t CLAMP_MAX = (1 <<< (CLAMP_W - 1)) - 1;
  localparam clamp_t CLAMP_MIN = -(1 <<< (CLAMP_W - 1));

  clamp_t [PRODUCTS-1:0] s4_value;
  logic                  s4_round;

  always_ff @(posedge clk) begin
    logic [4:0] pre_shift;
    pre_shift = (s3_shift == '0) ? '0 : s3_shift - 1'b1;
    for (int p = 0; p < PRODUCTS; p++) begin
      value_t shifted;
      shifted = s3_value[p] >>> pre_shift;
      if (shifted > VALUE_W'(CLAMP_MAX)) begin
        s4_value[p] <= CLAMP_MAX;
      end else if (shifted < VALUE_W'(CLAMP_MIN)) begin
        s4_value[p] <= CLAMP_MIN;
      end else begin
        s4_value[p] <= shifted[CLAMP_W-1:0];
      end
    end
    s4_round <= (s3_shift != '0);
  end

  // STAGE 5, ROUND AND SATURATE
  localparam int unsigned ROUND_W = CLAMP_W + 1;
  typedef logic signed [ROUND_W-1:0] round_t;
  localparam round_t UNSIGNED_MAX = (1 <<< STOKES_W) - 1;
  localparam round_t SIGNED_MAX = (1 <<< (STOKES_W - 1)) - 1;
  localparam round_t SIGNED_MIN = -(1 <<< (STOKES_W - 1));

  kfs_stokes_t s5_data;

  always_ff @(posedge clk) begin
    round_t rounded[PRODUCTS];
    logic [PRODUCTS-1:0] saturated;
    for (int p = 0; p < PRODUCTS; p++) begin
      round_t widened;
      widened = ROUND_W'(s4_value[p]);
      rounded[p] = s4_round ? (widened + round_t'(1)) >>> 1 : widened;
    end

    saturated[0] = rounded[0] > UNSIGNED_MAX;
    saturated[1] = rounded[1] > UNSIGNED_MAX;
    saturated[2] = (rounded[2] > SIGNED_MAX) | (rounded[2] < SIGNED_MIN);
    saturated[3] = (rounded[3] > SIGNED_MAX) | (rounded[3] < SIGNED_MIN);

    s5_data.xx <= saturated[0] ? '1 : rounded[0][STOKES_W-1:0];
    s5_data.yy <= saturated[1] ? '1 : rounded[1][STOKES_W-1:0];
    s5_data.xy_re <= !saturated[2] ? rounded[2][STOKES_W-1:0]
                   : rounded[2][ROUND_W-1] ? SIGNED_MIN[STOKES_W-1:0] : SIGNED_MAX[STOKES_W-1:0];
    s5_data.xy_im <= !saturated[3] ? rounded[3][STOKES_W-1:0]
                   : rounded[3][ROUND_W-1] ? SIGNED_MIN[STOKES_W-1:0] : SIGNED_MAX[STOKES_W-1:0];
    saturated_s5 <= |saturated;
  end

  // STAGES 6 AND 7, ALIGN WITH THE STATUS
  kfs_stokes_t s6_data;

  always_ff @(posedge clk) begin
    s6_data <= s5_data;
    data_s7 <= s6_data;
  end

endmodule
