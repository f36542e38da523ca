// Sub-sum update of one SK channel with its squares and old word pipeline.
module kfs_sk_channel
  import kfs_pkg::*;
(
    input  logic                          clk,
    input  kfs_stokes_t                   stokes_s0,      // channel at the unit input
    input  logic         [           4:0] s2_shift_s2,
    input  logic                          word_odd_s3,    // RAM word half of this beat
    input  kfs_sk_word_t [           1:0] read_word_s3,
    input  logic                          sk_first_s4,
    output kfs_sk_word_t                  old_s4,         // to the evaluators
    output kfs_sk_word_t                  new_s6,         // odd half of the RAM write
    output kfs_sk_word_t                  new_s7,         // even half of the RAM write
    output kfs_sk_sums_t                  old_sums_s13,
    output logic                          saturated_s13,
    output logic         [STOKES_I_W-1:0] stokes_i_s13
);

  localparam int unsigned LAST_STAGE = 14;
  localparam logic [SK_S2_W-1:0] S2_MAX = '1;

  // SQUARES AND STOKES I
  kfs_stokes_t data_s1;
  logic [4:0] s2_shift_s3;  // own copy of the schedule's shift, one per channel
  logic [23:0] xx_low_s2;
  logic [23:0] xx_high_s2;
  logic [23:0] yy_low_s2;
  logic [23:0] yy_high_s2;
  logic [31:0] xx_square_s3;
  logic [31:0] yy_square_s3;
  logic [SK_S2_W-1:0] xx_term_s4;
  logic [SK_S2_W-1:0] yy_term_s4;
  kfs_stokes_t data_q[2:4];
  logic [STOKES_I_W-1:0] stokes_i_q[2:LAST_STAGE-1];

  function automatic logic [SK_S2_W-1:0] s2_term(input logic [31:0] square,
                                                 input logic [4:0] shift);
    logic [32:0] rounded;
    logic [32:0] half;
    half = (shift == 5'd0) ? 33'd0 : (33'd1 << (shift - 1'b1));
    rounded = (33'(square) + half) >> shift;
    return (rounded > 33'(S2_MAX)) ? S2_MAX : rounded[SK_S2_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    data_s1 <= stokes_s0;
    s2_shift_s3 <= s2_shift_s2;
    xx_low_s2 <= 24'(data_s1.xx) * 24'(data_s1.xx[7:0]);
    xx_high_s2 <= 24'(data_s1.xx) * 24'(data_s1.xx[15:8]);
    yy_low_s2 <= 24'(data_s1.yy) * 24'(data_s1.yy[7:0]);
    yy_high_s2 <= 24'(data_s1.yy) * 24'(data_s1.yy[15:8]);
    stokes_i_q[2] <= STOKES_I_W'(data_s1.xx) + STOKES_I_W'(data_s1.yy);
    xx_square_s3 <= 32'(xx_low_s2) + (32'(xx_high_s2) << 8);
    yy_square_s3 <= 32'(yy_low_s2) + (32'(yy_high_s2) << 8);
    xx_term_s4 <= s2_term(xx_square_s3, s2_shift_s3);
    yy_term_s4 <= s2_term(yy_square_s3, s2_shift_s3);
    data_q[2] <= data_s1;
    data_q[3] <= data_q[2];
    data_q[4] <= data_q[3];
    for (int s = 3; s < LAST_STAGE; s++) begin
      stokes_i_q[s] <= stokes_i_q[s-1];
    end
  end

  // OLD WORD
  // Packed, so synthesis keeps these stages as flops rather than a memory
  kfs_sk_word_t [LAST_STAGE-1:4] old_q;
  logic [LAST_STAGE-1:5] saturated_q;

  always_ff @(posedge clk) begin
    old_q[4] <= read_word_s3[word_odd_s3];
    for (int s = 5; s < LAST_STAGE; s++) begin
      old_q[s] <= old_q[s-1];
    end
    saturated_q[5] <= (old_q[4].s2_x == S2_MAX) | (old_q[4].s2_y == S2_MAX);
    for (int s = 6; s < LAST_STAGE; s++) begin
      saturated_q[s] <= saturated_q[s-1];
    end
  end

  // SUB-SUM UPDATE
  kfs_sk_word_t new_s5;

  function automatic logic [SK_S2_W-1:0] s2_add(input logic [SK_S2_W-1:0] sum,
                                                input logic [SK_S2_W-1:0] term);
    logic [SK_S2_W:0] total;
    total = (SK_S2_W + 1)'(sum) + (SK_S2_W + 1)'(term);
    return total[SK_S2_W] ? S2_MAX : total[SK_S2_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (sk_first_s4) begin
      new_s5.sums.xx    <= SK_SUM_W'(data_q[4].xx);
      new_s5.sums.yy    <= SK_SUM_W'(data_q[4].yy);
      new_s5.sums.xy_re <= SK_SUM_W'(data_q[4].xy_re);
      new_s5.sums.xy_im <= SK_SUM_W'(data_q[4].xy_im);
      new_s5.s2_x       <= xx_term_s4;
      new_s5.s2_y       <= yy_term_s4;
    end else begin
      new_s5.sums.xx    <= old_q[4].sums.xx + SK_SUM_W'(data_q[4].xx);
      new_s5.sums.yy    <= old_q[4].sums.yy + SK_SUM_W'(data_q[4].yy);
      new_s5.sums.xy_re <= old_q[4].sums.xy_re + SK_SUM_W'(data_q[4].xy_re);
      new_s5.sums.xy_im <= old_q[4].sums.xy_im + SK_SUM_W'(data_q[4].xy_im);
      new_s5.s2_x       <= s2_add(old_q[4].s2_x, xx_term_s4);
      new_s5.s2_y       <= s2_add(old_q[4].s2_y, yy_term_s4);
    end
    new_s6 <= new_s5;
    new_s7 <= new_s6;
  end

  assign old_s4        = old_q[4];
  assign old_sums_s13  = old_q[LAST_STAGE-1].sums;
  assign saturated_s13 = saturated_q[LAST_STAGE-1];
  assign stokes_i_s13  = stokes_i_q[LAST_STAGE-1];

endmodule
