// Kurtosis range test of one polarization, eight register stages.
module kfs_sk_eval
  import kfs_pkg::*;
(
    input  logic                clk,
    input  logic [SK_SUM_W-1:0] s1_e0,
    input  logic [ SK_S2_W-1:0] s2_e0,
    input  logic [  SK_M_W-1:0] sk_m_e0,
    input  logic [         4:0] s2_shift_e1,
    input  logic [        15:0] t_lo_e3,
    input  logic [        15:0] t_hi_e3,
    output logic                flag_e8       // out of range or S2 saturated
);

  localparam int unsigned V_W = SK_S2_W + SK_M_W;  // 37
  localparam int unsigned CLAMP_W = 39;  // values clamp at 2^38
  localparam logic [CLAMP_W-1:0] ClampValue = CLAMP_W'(1) << (CLAMP_W - 1);
  localparam int unsigned SPLIT = 19;
  localparam int unsigned M_PART_W = 3;  // M is taken three bits at a time
  localparam int unsigned PART_W = SK_S2_W + M_PART_W;

  // STAGE 1: M TIMES S2, NORMALIZE S1
  // M times S2 is three 28 x 3 partial products here, summed over stages 2
  // and 3, because v is not needed before stage 6 and a 28 x 4 product did
  // not fit the cycle with the margin.
  logic [PART_W-1:0] part_low_e1;
  logic [PART_W-1:0] part_mid_e1;
  logic [PART_W-1:0] part_high_e1;
  logic [15:0] mantissa_e1;
  logic signed [5:0] exponent_e1;
  logic s1_zero_e1;
  logic saturated_e1;
  logic [4:0] length_s1;
  // The bits below the 16-bit mantissa are dropped by design
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SK_SUM_W-1:0] s1_left;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    length_s1 = '0;
    for (int i = 0; i < SK_SUM_W; i++) begin
      if (s1_e0[i]) begin
        length_s1 = 5'(i + 1);
      end
    end
  end

  assign s1_left = s1_e0 << (5'd24 - length_s1);

  always_ff @(posedge clk) begin
    part_low_e1  <= PART_W'(s2_e0) * PART_W'(sk_m_e0[2:0]);
    part_mid_e1  <= PART_W'(s2_e0) * PART_W'(sk_m_e0[5:3]);
    part_high_e1 <= PART_W'(s2_e0) * PART_W'(sk_m_e0[8:6]);
    mantissa_e1  <= s1_left[SK_SUM_W-1-:16];
    exponent_e1  <= 6'(signed'({1'b0, length_s1})) - 6'sd16;
    s1_zero_e1   <= (s1_e0 == '0);
    saturated_e1 <= (s2_e0 == '1);
  end

  // STAGE 2: LOW SIX BITS OF M, SQUARE PARTIALS, EXPONENT DIFFERENCE
  logic [V_W-1:0] v_low_e2;
  logic [PART_W-1:0] part_high_e2;
  logic [23:0] square_low_e2;
  logic [23:0] square_high_e2;
  logic signed [7:0] shift_e2;
  logic s1_zero_e2;
  logic saturated_e2;

  always_ff @(posedge clk) begin
    v_low_e2 <= V_W'(part_low_e1) + (V_W'(part_mid_e1) << M_PART_W);
    part_high_e2 <= part_high_e1;
    square_low_e2 <= 24'(mantissa_e1) * 24'(mantissa_e1[7:0]);
    square_high_e2 <= 24'(mantissa_e1) * 24'(mantissa_e1[15:8]);
    shift_e2 <= 8'(signed'({1'b0, s2_shift_e1})) - 8'sd4 - 8'(exponent_e1 <<< 1);
    s1_zero_e2 <= s1_zero_e1;
    saturated_e2 <= saturated_e1;
  end

  // STAGE 3: V AND Q FROM THE SQUARE
  logic [V_W-1:0] v_e3;
  logic [15:0] q_e3;
  logic signed [7:0] shift_e3;
  logic s1_zero_e3;
  logic saturated_e3;
  // q keeps the upper half of the square
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] square;
  /* verilator lint_on UNUSEDSIGNAL */

  assign square = 32'(square_low_e2) + (32'(square_high_e2) << 8);

  always_ff @(posedge clk) begin
    v_e3 <= v_low_e2 + (V_W'(part_high_e2) << (2 * M_PART_W));
    q_e3 <= square[31:16];
    shift_e3 <= shift_e2;
    s1_zero_e3 <= s1_zero_e2;
    saturated_e3 <= saturated_e2;
  end

  // STAGE 4: THRESHOLD PARTIALS
  logic [V_W-1:0] v_e4;
  logic [23:0] hi_low_e4;
  logic [23:0] hi_high_e4;
  logic [23:0] lo_low_e4;
  logic [23:0] lo_high_e4;
  logic signed [7:0] shift_e4;
  logic upper_open_e4;
  logic s1_zero_e4;
  logic saturated_e4;

  always_ff @(posedge clk) begin
    v_e4 <= v_e3;
    hi_low_e4 <= 24'(t_hi_e3) * 24'(q_e3[7:0]);
    hi_high_e4 <= 24'(t_hi_e3) * 24'(q_e3[15:8]);
    lo_low_e4 <= 24'(t_lo_e3) * 24'(q_e3[7:0]);
    lo_high_e4 <= 24'(t_lo_e3) * 24'(q_e3[15:8]);
    shift_e4 <= shift_e3;
    upper_open_e4 <= (t_hi_e3 == 16'hFFFF);
    s1_zero_e4 <= s1_zero_e3;
    saturated_e4 <= saturated_e3;
  end

  // STAGE 5: T TIMES Q
  logic [V_W-1:0] v_e5;
  logic [31:0] bound_hi_e5;
  logic [31:0] bound_lo_e5;
  logic signed [7:0] shift_e5;
  logic upper_open_e5;
  logic s1_zero_e5;
  logic saturated_e5;

  always_ff @(posedge clk) begin
    v_e5 <= v_e4;
    bound_hi_e5 <= 32'(hi_low_e4) + (32'(hi_high_e4) << 8);
    bound_lo_e5 <= 32'(lo_low_e4) + (32'(lo_high_e4) << 8);
    shift_e5 <= shift_e4;
    upper_open_e5 <= upper_open_e4;
    s1_zero_e5 <= s1_zero_e4;
    saturated_e5 <= saturated_e4;
  end

  // STAGE 6: ALIGN BOTH SIDES
  // Shift whichever side the exponent difference favours and clamp at 2^38,
  // which is above any unshifted operand, so no comparison changes.
  logic [CLAMP_W-1:0] lhs_e6;
  logic [CLAMP_W-1:0] rhs_hi_e6;
  logic [CLAMP_W-1:0] rhs_lo_e6;
  logic upper_open_e6;
  logic s1_zero_e6;
  logic saturated_e6;
  logic [5:0] left_amount;
  logic [5:0] right_amount;
  logic [127:0] lhs_wide;
  logic [127:0] rhs_hi_wide;
  logic [127:0] rhs_lo_wide;

  assign left_amount = shift_e5[7] ? 6'd0 : shift_e5[5:0];
  assign right_amount = shift_e5[7] ? 6'(-shift_e5) : 6'd0;
  assign lhs_wide = 128'(v_e5) << left_amount;
  assign rhs_hi_wide = 128'(bound_hi_e5) << right_amount;
  assign rhs_lo_wide = 128'(bound_lo_e5) << right_amount;

  function automatic logic [CLAMP_W-1:0] clamp(input logic [127:0] value);
    return (value >= 128'(ClampValue)) ? ClampValue : value[CLAMP_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    lhs_e6 <= clamp(lhs_wide);
    rhs_hi_e6 <= clamp(rhs_hi_wide);
    rhs_lo_e6 <= clamp(rhs_lo_wide);
    upper_open_e6 <= upper_open_e5;
    s1_zero_e6 <= s1_zero_e5;
    saturated_e6 <= saturated_e5;
  end

  // STAGE 7: SPLIT COMPARE
  logic hi_top_gt_e7;
  logic hi_top_eq_e7;
  logic hi_bottom_gt_e7;
  logic lo_top_lt_e7;
  logic lo_top_eq_e7;
  logic lo_bottom_lt_e7;
  logic upper_open_e7;
  logic s1_zero_e7;
  logic saturated_e7;

  always_ff @(posedge clk) begin
    hi_top_gt_e7 <= lhs_e6[CLAMP_W-1:SPLIT] > rhs_hi_e6[CLAMP_W-1:SPLIT];
    hi_top_eq_e7 <= lhs_e6[CLAMP_W-1:SPLIT] == rhs_hi_e6[CLAMP_W-1:SPLIT];
    hi_bottom_gt_e7 <= lhs_e6[SPLIT-1:0] > rhs_hi_e6[SPLIT-1:0];
    lo_top_lt_e7 <= lhs_e6[CLAMP_W-1:SPLIT] < rhs_lo_e6[CLAMP_W-1:SPLIT];
    lo_top_eq_e7 <= lhs_e6[CLAMP_W-1:SPLIT] == rhs_lo_e6[CLAMP_W-1:SPLIT];
    lo_bottom_lt_e7 <= lhs_e6[SPLIT-1:0] < rhs_lo_e6[SPLIT-1:0];
    upper_open_e7 <= upper_open_e6;
    s1_zero_e7 <= s1_zero_e6;
    saturated_e7 <= saturated_e6;
  end

  // STAGE 8: FLAG
  logic upper;
  logic lower;

  assign upper = ~upper_open_e7 & (hi_top_gt_e7 | (hi_top_eq_e7 & hi_bottom_gt_e7));
  assign lower = lo_top_lt_e7 | (lo_top_eq_e7 & lo_bottom_lt_e7);

  always_ff @(posedge clk) begin
    flag_e8 <= saturated_e7 | (~s1_zero_e7 & (upper | lower));
  end

endmodule
