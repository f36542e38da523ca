// Twiddle rotator after the second stage of a radix-2^2 lane pair.
module kfs_fft_rotator
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT,
    parameter int unsigned PAIR = 0,
    parameter int unsigned LATENCY = 64,  // input register to this rotator's input
    localparam int unsigned POSITION_W = LOG2_POINTS - LOG2_LANES
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic               [    POSITION_W-1:0] frame_position_next,
    input  kfs_complex_lanes_t                      data_in,
    input  logic                                    upstream_valid,
    input  logic               [FFT_STAGES_MAX-1:0] upstream_shift,
    input  logic                                    upstream_overflow,
    output kfs_complex_lanes_t                      data_out,
    output logic                                    frame_valid,
    output logic               [FFT_STAGES_MAX-1:0] frame_shift,
    output logic                                    frame_overflow,
    output logic                                    saturated
);

  // FRAME AND TWIDDLE POSITION
  logic [POSITION_W-1:0] request_position;
  logic [     LANES-1:0] lane_saturated;

  kfs_fft_rotator_frame #(
      .LOG2_POINTS(LOG2_POINTS),
      .LATENCY    (LATENCY)
  ) u_frame (
      .clk                 (clk),
      .rst_n               (rst_n),
      .frame_position_next (frame_position_next),
      .upstream_valid      (upstream_valid),
      .upstream_shift      (upstream_shift),
      .upstream_overflow   (upstream_overflow),
      .multiplier_saturated(lane_saturated),
      .request_position    (request_position),
      .frame_valid         (frame_valid),
      .frame_shift         (frame_shift),
      .frame_overflow      (frame_overflow),
      .saturated           (saturated)
  );

  // TWIDDLE
  logic        [LOG2_POINTS-1:0] twiddle_index;
  logic signed [  TWIDDLE_W-1:0] twiddle_re;
  logic signed [  TWIDDLE_W-1:0] twiddle_im;

  kfs_fft_rotator_index #(
      .LOG2_POINTS(LOG2_POINTS),
      .PAIR       (PAIR)
  ) u_index (
      .clk             (clk),
      .request_position(request_position),
      .twiddle_index   (twiddle_index)
  );

  kfs_twiddle #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_twiddle (
      .clk       (clk),
      .index     (twiddle_index),
      .twiddle_re(twiddle_re),
      .twiddle_im(twiddle_im)
  );

  // MULTIPLY
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    kfs_fft_cmul u_cmul (
        .clk       (clk),
        .data_in   (data_in[lane]),
        .twiddle_re(twiddle_re),
        .twiddle_im(twiddle_im),
        .data_out  (data_out[lane]),
        .saturated (lane_saturated[lane])
    );
  end

endmodule
