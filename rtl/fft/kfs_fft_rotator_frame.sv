// Twiddle request position and frame attributes of a rotator.
module kfs_fft_rotator_frame
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT,
    parameter int unsigned LATENCY = 64,  // input register to the rotator's input
    localparam int unsigned POSITION_W = LOG2_POINTS - LOG2_LANES
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic [    POSITION_W-1:0] frame_position_next,
    input  logic                      upstream_valid,
    input  logic [FFT_STAGES_MAX-1:0] upstream_shift,
    input  logic                      upstream_overflow,
    input  logic [         LANES-1:0] multiplier_saturated,  // per lane, with data_out
    output logic [    POSITION_W-1:0] request_position,      // point whose twiddle is asked for
    output logic                      frame_valid,
    output logic [FFT_STAGES_MAX-1:0] frame_shift,
    output logic                      frame_overflow,
    output logic                      saturated
);

  localparam int unsigned FRAME_CYCLES = 1 << POSITION_W;
  localparam int unsigned MULTIPLY_CYCLES = 3;
  localparam int unsigned TWIDDLE_LEAD = 8;  // index register, generator, multiplier copy

  // TWIDDLE REQUEST
  // The request runs eight cycles ahead of the data, so the twiddle meets
  // its point at the multiplier input.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_position <= '0;
    end else begin
      request_position <= frame_position_next - POSITION_W'((LATENCY - TWIDDLE_LEAD) % FRAME_CYCLES);
    end
  end

  // FRAME ATTRIBUTES
  logic [POSITION_W-1:0] position_out;
  logic                  frame_last;
  logic                  overflow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_out <= '0;
    end else begin
      position_out <= frame_position_next - POSITION_W'((LATENCY + MULTIPLY_CYCLES) % FRAME_CYCLES);
    end
  end
  assign frame_last = position_out == POSITION_W'(FRAME_CYCLES - 1);
  assign saturated  = frame_valid & (|multiplier_saturated);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid    <= 1'b0;
      frame_shift    <= '0;
      overflow_q     <= 1'b0;
      frame_overflow <= 1'b0;
    end else begin
      if (frame_last) begin
        frame_valid    <= upstream_valid;
        frame_shift    <= upstream_shift;
        frame_overflow <= overflow_q | saturated | upstream_overflow;
        overflow_q     <= 1'b0;
      end else begin
        overflow_q <= overflow_q | saturated;
      end
    end
  end

endmodule
