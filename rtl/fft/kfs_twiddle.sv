// Twiddle generator, octant-folded coarse-fine factorization in Q1.15.
module kfs_twiddle
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT
) (
    input  logic                          clk,
    input  logic        [LOG2_POINTS-1:0] index,
    output logic signed [  TWIDDLE_W-1:0] twiddle_re,  // cos
    output logic signed [  TWIDDLE_W-1:0] twiddle_im   // -sin
);

  localparam int unsigned OFFSET_W = LOG2_POINTS - 3;
  localparam int unsigned FINE_W = (LOG2_POINTS - 2) / 2;
  localparam int unsigned COARSE_W = OFFSET_W + 1 - FINE_W;
  localparam int unsigned TABLE_W = 18;
  localparam int unsigned PRODUCT_W = 2 * TABLE_W;
  localparam int unsigned ROUND_SHIFT = 19;
  localparam int unsigned LOW_W = ROUND_SHIFT + 3;
  localparam logic signed [TWIDDLE_W-1:0] ONE_CLAMP = 16'sd32767;

  // FOLD
  logic [         2:0] octant_s1;
  logic [  OFFSET_W:0] folded;
  logic [COARSE_W-1:0] coarse_s1;
  logic [  FINE_W-1:0] fine_s1;

  always_comb begin
    folded = {1'b0, index[OFFSET_W-1:0]};
    if (index[OFFSET_W]) begin
      folded = (OFFSET_W + 1)'(1 << OFFSET_W) - folded;
    end
  end

  always_ff @(posedge clk) begin
    octant_s1 <= index[LOG2_POINTS-1-:3];
    coarse_s1 <= folded[OFFSET_W:FINE_W];
    fine_s1   <= folded[FINE_W-1:0];
  end

  // TABLE READ
  logic [        2:0] octant_s2;
  logic [TABLE_W-1:0] coarse_cos_s2;
  logic [TABLE_W-1:0] coarse_sin_s2;
  logic [TABLE_W-1:0] fine_cos_s2;
  logic [TABLE_W-1:0] fine_sin_s2;

  kfs_twiddle_table #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_table (
      .clk         (clk),
      .coarse_index(8'(coarse_s1)),
      .fine_index  (7'(fine_s1)),
      .coarse_cos  (coarse_cos_s2),
      .coarse_sin  (coarse_sin_s2),
      .fine_cos    (fine_cos_s2),
      .fine_sin    (fine_sin_s2)
  );

  always_ff @(posedge clk) begin
    octant_s2 <= octant_s1;
  end

  // PRODUCTS
  logic [          2:0] octant_s3;
  logic [PRODUCT_W-1:0] cc_fc_s3;
  logic [PRODUCT_W-1:0] cs_fs_s3;
  logic [PRODUCT_W-1:0] cs_fc_s3;
  logic [PRODUCT_W-1:0] cc_fs_s3;

  always_ff @(posedge clk) begin
    octant_s3 <= octant_s2;
    cc_fc_s3  <= PRODUCT_W'(coarse_cos_s2) * PRODUCT_W'(fine_cos_s2);
    cs_fs_s3  <= PRODUCT_W'(coarse_sin_s2) * PRODUCT_W'(fine_sin_s2);
    cs_fc_s3  <= PRODUCT_W'(coarse_sin_s2) * PRODUCT_W'(fine_cos_s2);
    cc_fs_s3  <= PRODUCT_W'(coarse_cos_s2) * PRODUCT_W'(fine_sin_s2);
  end

  // SPLIT SUMS
  // The 36-bit sums are cut at the rounding position, and the low part only
  // contributes its carry, so every adder stays under 23 bits.
  localparam int unsigned HIGH_W = PRODUCT_W - ROUND_SHIFT;
  localparam logic signed [LOW_W-1:0] ROUND_HALF = LOW_W'(1 << (ROUND_SHIFT - 1));

  logic [2:0] octant_s4;
  logic signed [LOW_W-1:0] cos_low_s4;
  logic signed [LOW_W-1:0] sin_low_s4;
  logic signed [HIGH_W+1:0] cos_high_s4;
  logic signed [HIGH_W+1:0] sin_high_s4;

  logic signed [LOW_W-1:0] cc_fc_low;
  logic signed [LOW_W-1:0] cs_fs_low;
  logic signed [LOW_W-1:0] cs_fc_low;
  logic signed [LOW_W-1:0] cc_fs_low;
  logic signed [HIGH_W+1:0] cc_fc_high;
  logic signed [HIGH_W+1:0] cs_fs_high;
  logic signed [HIGH_W+1:0] cs_fc_high;
  logic signed [HIGH_W+1:0] cc_fs_high;

  assign cc_fc_low  = LOW_W'(cc_fc_s3[ROUND_SHIFT-1:0]);
  assign cs_fs_low  = LOW_W'(cs_fs_s3[ROUND_SHIFT-1:0]);
  assign cs_fc_low  = LOW_W'(cs_fc_s3[ROUND_SHIFT-1:0]);
  assign cc_fs_low  = LOW_W'(cc_fs_s3[ROUND_SHIFT-1:0]);
  assign cc_fc_high = (HIGH_W + 2)'(cc_fc_s3[PRODUCT_W-1:ROUND_SHIFT]);
  assign cs_fs_high = (HIGH_W + 2)'(cs_fs_s3[PRODUCT_W-1:ROUND_SHIFT]);
  assign cs_fc_high = (HIGH_W + 2)'(cs_fc_s3[PRODUCT_W-1:ROUND_SHIFT]);
  assign cc_fs_high = (HIGH_W + 2)'(cc_fs_s3[PRODUCT_W-1:ROUND_SHIFT]);

  always_ff @(posedge clk) begin
    octant_s4   <= octant_s3;
    cos_low_s4  <= cc_fc_low - cs_fs_low + ROUND_HALF;
    sin_low_s4  <= cs_fc_low + cc_fs_low + ROUND_HALF;
    cos_high_s4 <= cc_fc_high - cs_fs_high;
    sin_high_s4 <= cs_fc_high + cc_fs_high;
  end

  // ROUND AND CLAMP
  logic [2:0] octant_s5;
  logic signed [HIGH_W+1:0] cos_sum;
  logic signed [HIGH_W+1:0] sin_sum;
  logic signed [TWIDDLE_W-1:0] cos_s5;
  logic signed [TWIDDLE_W-1:0] sin_s5;

  assign cos_sum = cos_high_s4 + (HIGH_W + 2)'(cos_low_s4 >>> ROUND_SHIFT);
  assign sin_sum = sin_high_s4 + (HIGH_W + 2)'(sin_low_s4 >>> ROUND_SHIFT);

  always_ff @(posedge clk) begin
    octant_s5 <= octant_s4;
    cos_s5 <= (|cos_sum[HIGH_W+1:TWIDDLE_W-1]) ? ONE_CLAMP : TWIDDLE_W'(cos_sum);
    sin_s5 <= (|sin_sum[HIGH_W+1:TWIDDLE_W-1]) ? ONE_CLAMP : TWIDDLE_W'(sin_sum);
  end

  // UNFOLD
  // Both sums are non-negative, so a set bit at or above bit 15 means the
  // clamp. The octant then picks cos and -sin with one negation at most.
  logic signed [TWIDDLE_W-1:0] cos_value;
  logic signed [TWIDDLE_W-1:0] minus_sin_value;

  always_comb begin
    unique case (octant_s5)
      3'd0: begin
        cos_value = cos_s5;
        minus_sin_value = -sin_s5;
      end
      3'd1: begin
        cos_value = sin_s5;
        minus_sin_value = -cos_s5;
      end
      3'd2: begin
        cos_value = -sin_s5;
        minus_sin_value = -cos_s5;
      end
      3'd3: begin
        cos_value = -cos_s5;
        minus_sin_value = -sin_s5;
      end
      3'd4: begin
        cos_value = -cos_s5;
        minus_sin_value = sin_s5;
      end
      3'd5: begin
        cos_value = -sin_s5;
        minus_sin_value = cos_s5;
      end
      3'd6: begin
        cos_value = sin_s5;
        minus_sin_value = cos_s5;
      end
      default: begin
        cos_value = cos_s5;
        minus_sin_value = sin_s5;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    twiddle_re <= cos_value;
    twiddle_im <= minus_sin_value;
  end

endmodule
