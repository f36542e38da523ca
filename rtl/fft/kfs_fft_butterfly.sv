// Radix-2 butterfly with convergent rounding and symmetric saturation.
module kfs_fft_butterfly
  import kfs_pkg::*;
(
    input  kfs_complex_t a,
    input  kfs_complex_t b,
    input  logic         shift,       // halve both results
    input  logic         rotate,      // take b as -j b
    output kfs_complex_t sum,
    output kfs_complex_t difference,
    output logic         saturated
);

  localparam logic signed [DATA_W:0] DATA_MAX = (DATA_W + 1)'((1 << (DATA_W - 1)) - 1);

  // A halved result is rounded half to even. The exact result's two low bits
  // decide the carry, and those come from the operands' two low bits, so the
  // carry enters the same adder instead of waiting for the sum. A halved
  // result cannot clip.
  function automatic logic [DATA_W:0] combine(input logic signed [DATA_W-1:0] a_part,
                                              input logic signed [DATA_W-1:0] b_part,
                                              input logic subtract, input logic halve);
    logic        [       1:0] low;
    logic                     round_up;
    logic signed [  DATA_W:0] total;
    logic signed [DATA_W-1:0] value;
    logic                     over;
    low = subtract ? a_part[1:0] - b_part[1:0] : a_part[1:0] + b_part[1:0];
    round_up = halve & low[0] & low[1];
    if (subtract) begin
      total = (DATA_W + 1)'(a_part) - (DATA_W + 1)'(b_part) + (DATA_W + 1)'(round_up);
    end else begin
      total = (DATA_W + 1)'(a_part) + (DATA_W + 1)'(b_part) + (DATA_W + 1)'(round_up);
    end
    value = halve ? DATA_W'(total >>> 1) : DATA_W'(total);
    over = !halve && ((total[DATA_W] ^ total[DATA_W-1])
        || (total[DATA_W] && total[DATA_W-1] && !(|total[DATA_W-2:0])));
    if (over) begin
      value = total[DATA_W] ? -DATA_W'(DATA_MAX) : DATA_W'(DATA_MAX);
    end
    return {over, value};
  endfunction

  // The -j only swaps b's parts and flips one operation
  logic signed [DATA_W-1:0] operand_re;
  logic signed [DATA_W-1:0] operand_im;
  logic        [  DATA_W:0] sum_re;
  logic        [  DATA_W:0] sum_im;
  logic        [  DATA_W:0] difference_re;
  logic        [  DATA_W:0] difference_im;

  assign operand_re = rotate ? b.im : b.re;
  assign operand_im = rotate ? b.re : b.im;

  assign sum_re = combine(a.re, operand_re, 1'b0, shift);
  assign sum_im = combine(a.im, operand_im, rotate, shift);
  assign difference_re = combine(a.re, operand_re, 1'b1, shift);
  assign difference_im = combine(a.im, operand_im, !rotate, shift);

  assign sum.re = sum_re[DATA_W-1:0];
  assign sum.im = sum_im[DATA_W-1:0];
  assign difference.re = difference_re[DATA_W-1:0];
  assign difference.im = difference_im[DATA_W-1:0];
  assign saturated = sum_re[DATA_W] | sum_im[DATA_W] | difference_re[DATA_W] | difference_im[DATA_W];

endmodule
