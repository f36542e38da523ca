// Complex multiply by a Q1.15 twiddle with convergent rounding and symmetric saturation.
module kfs_fft_cmul
  import kfs_pkg::*;
#(
    parameter bit FIXED_TWIDDLE = 1'b0  // twiddle is a constant, no copy needed
) (
    input  logic                         clk,
    input  kfs_complex_t                 data_in,
    input  logic signed  [TWIDDLE_W-1:0] twiddle_re,  // one cycle ahead of data_in
    input  logic signed  [TWIDDLE_W-1:0] twiddle_im,
    output kfs_complex_t                 data_out,
    output logic                         saturated    // with data_out
);

  localparam int unsigned PRODUCT_W = DATA_W + TWIDDLE_W;
  localparam int unsigned ROUND_SHIFT = TWIDDLE_W - 1;
  localparam int unsigned LOW_W = ROUND_SHIFT + 4;  // two low parts of up to 2^16 each and the half
  localparam int unsigned HIGH_W = PRODUCT_W - ROUND_SHIFT + 1;
  localparam int unsigned TWIDDLE_LOW_W = 8;  // twiddle bits of the low partial product
  localparam int unsigned PARTIAL_W = PRODUCT_W - TWIDDLE_LOW_W;
  localparam int unsigned PARTIAL_SHIFT = ROUND_SHIFT - TWIDDLE_LOW_W;
  localparam logic signed [HIGH_W-1:0] DATA_MAX = HIGH_W'((1 << (DATA_W - 1)) - 1);

  typedef struct packed {
    logic signed [PARTIAL_W-1:0] high;
    logic signed [PARTIAL_W-1:0] low;
  } partial_t;

  // TWIDDLE COPY
  // Every multiplier takes its own copy of the twiddle a cycle ahead of the
  // data. A rotator's one generator drives eight lanes, and that fanout in
  // front of the multiply was over the cycle. The keep stops synthesis from
  // merging the eight equal copies back into one.
  logic signed [TWIDDLE_W-1:0] twiddle_re_q;
  logic signed [TWIDDLE_W-1:0] twiddle_im_q;

  if (FIXED_TWIDDLE) begin : g_fixed
    assign twiddle_re_q = twiddle_re;
    assign twiddle_im_q = twiddle_im;
  end else begin : g_copy
    (* keep *)
    always_ff @(posedge clk) begin
      twiddle_re_q <= twiddle_re;
      twiddle_im_q <= twiddle_im;
    end
  end

  // TWIDDLE HALVES
  logic signed [TWIDDLE_W-TWIDDLE_LOW_W-1:0] twiddle_re_high;
  logic signed [TWIDDLE_W-TWIDDLE_LOW_W-1:0] twiddle_im_high;
  logic signed [            TWIDDLE_LOW_W:0] twiddle_re_low;
  logic signed [            TWIDDLE_LOW_W:0] twiddle_im_low;

  assign twiddle_re_high = twiddle_re_q[TWIDDLE_W-1:TWIDDLE_LOW_W];
  assign twiddle_im_high = twiddle_im_q[TWIDDLE_W-1:TWIDDLE_LOW_W];
  assign twiddle_re_low  = {1'b0, twiddle_re_q[TWIDDLE_LOW_W-1:0]};
  assign twiddle_im_low  = {1'b0, twiddle_im_q[TWIDDLE_LOW_W-1:0]};

  // PARTIAL PRODUCTS
  // Each 18 x 16 product is registered as data times the signed high and the
  // unsigned low byte of the twiddle, so that no full product is formed in
  // one cycle. The low partial product is below 2^25 in magnitude and fits
  // the same width as the high one.
  partial_t re_re_s1;
  partial_t im_im_s1;
  partial_t re_im_s1;
  partial_t im_re_s1;

  always_ff @(posedge clk) begin
    re_re_s1.high <= data_in.re * twiddle_re_high;
    re_re_s1.low  <= data_in.re * twiddle_re_low;
    im_im_s1.high <= data_in.im * twiddle_im_high;
    im_im_s1.low  <= data_in.im * twiddle_im_low;
    re_im_s1.high <= data_in.re * twiddle_im_high;
    re_im_s1.low  <= data_in.re * twiddle_im_low;
    im_re_s1.high <= data_in.im * twiddle_re_high;
    im_re_s1.low  <= data_in.im * twiddle_re_low;
  end

  // SPLIT SUMS
  // Cut at the rounding position so that only the carry of the low part
  // reaches the high sum in the next cycle. A product is high * 2^8 + low,
  // and each partial product adds its bits below bit 15 of the product to
  // the low sum and the rest to the high sum.
  logic signed [ LOW_W-1:0] re_low_s2;
  logic signed [ LOW_W-1:0] im_low_s2;
  logic signed [HIGH_W-1:0] re_high_s2;
  logic signed [HIGH_W-1:0] im_high_s2;

  localparam logic signed [LOW_W-1:0] ROUND_HALF = LOW_W'(1 << (ROUND_SHIFT - 1));

  function automatic logic signed [LOW_W-1:0] low_part(input partial_t product);
    return LOW_W'({product.high[PARTIAL_SHIFT-1:0], TWIDDLE_LOW_W'(0)}) +
        LOW_W'(product.low[ROUND_SHIFT-1:0]);
  endfunction

  function automatic logic signed [HIGH_W-1:0] high_part(input partial_t product);
    return HIGH_W'(product.high >>> PARTIAL_SHIFT) + HIGH_W'(product.low >>> ROUND_SHIFT);
  endfunction

  always_ff @(posedge clk) begin
    re_low_s2  <= low_part(re_re_s1) - low_part(im_im_s1) + ROUND_HALF;
    im_low_s2  <= low_part(re_im_s1) + low_part(im_re_s1) + ROUND_HALF;
    re_high_s2 <= high_part(re_re_s1) - high_part(im_im_s1);
    im_high_s2 <= high_part(re_im_s1) + high_part(im_re_s1);
  end

  // ROUND AND SATURATE
  // Adding the half rounds a tie up. A tie leaves the low part at zero after
  // the half is added, and clearing the result's LSB then gives the even
  // neighbour. The tie test runs beside the carry add, off the s2 flops.
  logic signed [HIGH_W-1:0] re_up;
  logic signed [HIGH_W-1:0] im_up;
  logic                     re_tie;
  logic                     im_tie;
  logic signed [HIGH_W-1:0] re_sum;
  logic signed [HIGH_W-1:0] im_sum;
  logic                     re_over;
  logic                     im_over;

  assign re_up  = re_high_s2 + HIGH_W'(re_low_s2 >>> ROUND_SHIFT);
  assign im_up  = im_high_s2 + HIGH_W'(im_low_s2 >>> ROUND_SHIFT);
  assign re_tie = ~|re_low_s2[ROUND_SHIFT-1:0];
  assign im_tie = ~|im_low_s2[ROUND_SHIFT-1:0];
  assign re_sum = {re_up[HIGH_W-1:1], re_up[0] & ~re_tie};
  assign im_sum = {im_up[HIGH_W-1:1], im_up[0] & ~im_tie};
  // Out of range when the bits above the data sign differ, or at -2^17
  function automatic logic out_of_range(input logic signed [HIGH_W-1:0] value);
    logic all_ones;
    logic all_zeros;
    all_ones  = &value[HIGH_W-1:DATA_W-1];
    all_zeros = ~|value[HIGH_W-1:DATA_W-1];
    return !(all_ones || all_zeros) || (all_ones && !(|value[DATA_W-2:0]));
  endfunction

  assign re_over = out_of_range(re_sum);
  assign im_over = out_of_range(im_sum);

  always_ff @(posedge clk) begin
    data_out.re <= re_over ? (re_sum[HIGH_W-1] ? -DATA_W'(DATA_MAX) : DATA_W'(DATA_MAX)) : DATA_W'(re_sum);
    data_out.im <= im_over ? (im_sum[HIGH_W-1] ? -DATA_W'(DATA_MAX) : DATA_W'(DATA_MAX)) : DATA_W'(im_sum);
    saturated <= re_over | im_over;
  end

endmodule
