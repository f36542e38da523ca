// Pairing of channel k with bin N-k and the separation of X and Y.
module kfs_separate_pair
  import kfs_pkg::*;
#(
    localparam int unsigned HALF_LANES = LANES / 2
) (
    input  logic                           clk,
    input  logic                           lane_read,
    input  logic                           lane_start,
    input  kfs_complex_t  [HALF_LANES-1:0] low_data,
    input  kfs_complex_t  [HALF_LANES-1:0] high_data,
    output kfs_channels_t                  separate_stokes_x,
    output kfs_channels_t                  separate_stokes_y
);

  localparam int unsigned SUM_W = DATA_W + 2;
  localparam logic signed [DATA_W-1:0] DATA_MAX = (1 <<< (DATA_W - 1)) - 1;

  function automatic logic signed [DATA_W-1:0] halve(logic signed [SUM_W-1:0] sum);
    logic signed [SUM_W-1:0] floor_half;
    logic signed [SUM_W-1:0] rounded;
    floor_half = sum >>> 1;
    rounded = floor_half + SUM_W'(sum[0] & floor_half[0]);
    if (rounded > SUM_W'(DATA_MAX)) begin
      return DATA_MAX;
    end else if (rounded < -SUM_W'(DATA_MAX)) begin
      return -DATA_MAX;
    end
    return rounded[DATA_W-1:0];
  endfunction

  // PAIRING AND SEPARATION
  // Channel 4c pairs with the last high-half word of the previous cycle, and
  // channel 0 with itself.
  kfs_complex_t                   high_hold_q;
  kfs_complex_t  [HALF_LANES-1:0] partner;
  kfs_channels_t                  separate_x;
  kfs_channels_t                  separate_y;

  always_ff @(posedge clk) begin
    if (lane_read) begin
      high_hold_q <= high_data[HALF_LANES-1];
    end
  end

  always_comb begin
    partner[0] = lane_start ? low_data[0] : high_hold_q;
    for (int j = 1; j < HALF_LANES; j++) begin
      partner[j] = high_data[j-1];
    end

    for (int j = 0; j < HALF_LANES; j++) begin
      separate_x[j].re = halve(SUM_W'(low_data[j].re) + SUM_W'(partner[j].re));
      separate_x[j].im = halve(SUM_W'(low_data[j].im) - SUM_W'(partner[j].im));
      separate_y[j].re = halve(SUM_W'(low_data[j].im) + SUM_W'(partner[j].im));
      separate_y[j].im = halve(SUM_W'(partner[j].re) - SUM_W'(low_data[j].re));
    end
  end

  // OUTPUT
  always_ff @(posedge clk) begin
    separate_stokes_x <= separate_x;
    separate_stokes_y <= separate_y;
  end

endmodule
