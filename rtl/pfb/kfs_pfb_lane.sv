// Four-tap FIR sum of one lane for both polarizations.
module kfs_pfb_lane
  import kfs_pkg::*;
#(
    localparam int unsigned TAPS = 4
) (
    input logic clk,

    input kfs_sample_t [TAPS-1:0]             memory_lane_x,    // tap 0 is frame S-3
    input kfs_sample_t [TAPS-1:0]             memory_lane_y,
    input logic        [TAPS-1:0][COEF_W-1:0] memory_lane_coef,

    output kfs_complex_t lane_fft_data
);

  // SIZES
  localparam int unsigned POLS = 2;
  localparam int unsigned PRODUCT_W = SAMPLE_W + COEF_W;
  localparam int unsigned PAIR_SUM_W = PRODUCT_W + 1;
  localparam int unsigned SUM_W = PRODUCT_W + 2;
  localparam int unsigned ROUND_SHIFT = 8;
  localparam int unsigned ROUNDED_W = SUM_W - ROUND_SHIFT;

  localparam logic signed [DATA_W-1:0] DATA_MAX = (DATA_W)'((1 << (DATA_W - 1)) - 1);
  localparam logic signed [ROUNDED_W-1:0] ROUNDED_MAX = ROUNDED_W'(DATA_MAX);
  localparam logic signed [ROUNDED_W-1:0] ROUNDED_MIN = -ROUNDED_MAX;

  // TYPES
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  kfs_sample_t [POLS-1:0][TAPS-1:0] samples;  // pol 0 is X

  assign samples[0] = memory_lane_x;
  assign samples[1] = memory_lane_y;

  // PARTIAL PRODUCTS
  // Each 8 x 18 product is split on the sample nibbles so that the multiply
  // spans two register stages.
  logic signed [COEF_W+4-1:0] high_q[POLS][TAPS];
  logic signed [COEF_W+5-1:0] low_q [POLS][TAPS];

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        logic signed [SAMPLE_W-1:0] sample;
        coef_t                      coef;
        sample = samples[pol][tap];
        coef   = coef_t'(memory_lane_coef[tap]);
        high_q[pol][tap] <= $signed(sample[SAMPLE_W-1:4]) * coef;
        low_q[pol][tap]  <= $signed({1'b0, sample[3:0]}) * coef;
      end
    end
  end

  // PRODUCTS
  product_t product_q[POLS][TAPS];

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        product_q[pol][tap] <= (PRODUCT_W'(high_q[pol][tap]) <<< 4) + PRODUCT_W'(low_q[pol][tap]);
      end
    end
  end

  // PAIR SUMS
  // The rounding constant rides in the first pair sum.
  logic signed [PAIR_SUM_W-1:0] pair_q[POLS][2];

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < POLS; pol++) begin
      pair_q[pol][0] <= PAIR_SUM_W'(product_q[pol][0]) + PAIR_SUM_W'(product_q[pol][1])
          + PAIR_SUM_W'(1 << (ROUND_SHIFT - 1));
      pair_q[pol][1] <= PAIR_SUM_W'(product_q[pol][2]) + PAIR_SUM_W'(product_q[pol][3]);
    end
  end

  // ROUND AND SATURATE
  logic signed [DATA_W-1:0] result_q[POLS];

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < POLS; pol++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      // The low bits are dropped by the rounding shift.
      logic signed [SUM_W-1:0] total;
      /* verilator lint_on UNUSEDSIGNAL */
      logic signed [ROUNDED_W-1:0] rounded;
      total   = SUM_W'(pair_q[pol][0]) + SUM_W'(pair_q[pol][1]);
      rounded = total[SUM_W-1:ROUND_SHIFT];
      if (rounded > ROUNDED_MAX) begin
        result_q[pol] <= DATA_MAX;
      end else if (rounded < ROUNDED_MIN) begin
        result_q[pol] <= -DATA_MAX;
      end else begin
        result_q[pol] <= DATA_W'(rounded);
      end
    end
  end

  // OUTPUT
  assign lane_fft_data.re = result_q[0];
  assign lane_fft_data.im = result_q[1];

endmodule
