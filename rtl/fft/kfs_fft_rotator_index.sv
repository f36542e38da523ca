// Twiddle index of a lane-pair rotator, registered ahead of its generator.
module kfs_fft_rotator_index
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT,
    parameter int unsigned PAIR = 0,
    localparam int unsigned POSITION_W = LOG2_POINTS - LOG2_LANES
) (
    input  logic                   clk,
    input  logic [ POSITION_W-1:0] request_position,
    output logic [LOG2_POINTS-1:0] twiddle_index
);

  localparam int unsigned REMAINDER_W = POSITION_W - 2 - 2 * PAIR;
  localparam int unsigned LOW_BIT = POSITION_W - 2 - 2 * PAIR;

  // EXPONENT
  logic [            1:0] multiple;
  logic [REMAINDER_W-1:0] remainder;
  logic [ POSITION_W-1:0] exponent;

  assign multiple  = {request_position[LOW_BIT], request_position[LOW_BIT+1]};
  assign remainder = request_position[REMAINDER_W-1:0];
  assign exponent  = POSITION_W'((POSITION_W'(remainder) * POSITION_W'(multiple)) << (2 * PAIR));

  // INDEX REGISTER
  always_ff @(posedge clk) begin
    twiddle_index <= {exponent, 3'b000};
  end

endmodule
