// Lane rotator twiddle indices for lanes 1 to 7, with lane 0 delayed to match.
module kfs_fft_lane_index
  import kfs_pkg::*;
#(
    parameter  int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT,
    localparam int unsigned POSITION_W  = LOG2_POINTS - LOG2_LANES
) (
    input logic clk,
    input logic [POSITION_W-1:0] request_position,
    input kfs_complex_t lane0_in,
    output kfs_complex_t lane0_out,  // with the multiplier outputs
    output logic [LANES-1:1][LOG2_POINTS-1:0] twiddle_index
);

  localparam int unsigned MULTIPLY_CYCLES = 3;

  // OUTPUT BIN
  logic [POSITION_W-1:0] bin;

  always_comb begin
    for (int i = 0; i < POSITION_W; i++) begin
      bin[i] = request_position[POSITION_W-1-i];
    end
  end

  // INDEX REGISTERS
  always_ff @(posedge clk) begin
    for (int lane = 1; lane < LANES; lane++) begin
      twiddle_index[lane] <= LOG2_POINTS'(LOG2_POINTS'(bin) * LOG2_POINTS'(lane));
    end
  end

  // LANE 0
  kfs_complex_t lane0_q[MULTIPLY_CYCLES];

  always_ff @(posedge clk) begin
    lane0_q[0] <= lane0_in;
    for (int i = 1; i < MULTIPLY_CYCLES; i++) begin
      lane0_q[i] <= lane0_q[i-1];
    end
  end

  assign lane0_out = lane0_q[MULTIPLY_CYCLES-1];

endmodule
