// Lane rotator, lane l times W_N^(l k1) with k1 the lane's output bin.
module kfs_fft_lane_rotator
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT,
    parameter int unsigned LATENCY = 64,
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

  localparam int unsigned MULTIPLY_CYCLES = 3;

  // FRAME AND OUTPUT BIN
  logic [POSITION_W-1:0] request_position;
  logic [POSITION_W-1:0] bin;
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
      .multiplier_saturated(|lane_saturated),
      .request_position    (request_position),
      .frame_valid         (frame_valid),
      .frame_shift         (frame_shift),
      .frame_overflow      (frame_overflow),
      .saturated           (saturated)
  );

  always_comb begin
    for (int i = 0; i < POSITION_W; i++) begin
      bin[i] = request_position[POSITION_W-1-i];
    end
  end

  // LANE 0
  kfs_complex_t lane0_q[MULTIPLY_CYCLES];

  always_ff @(posedge clk) begin
    lane0_q[0] <= data_in[0];
    for (int i = 1; i < MULTIPLY_CYCLES; i++) begin
      lane0_q[i] <= lane0_q[i-1];
    end
  end

  assign data_out[0]       = lane0_q[MULTIPLY_CYCLES-1];
  assign lane_saturated[0] = 1'b0;

  // LANES 1 TO 7
  for (genvar lane = 1; lane < LANES; lane++) begin : g_lane
    logic        [LOG2_POINTS-1:0] index_q;
    logic signed [  TWIDDLE_W-1:0] twiddle_re;
    logic signed [  TWIDDLE_W-1:0] twiddle_im;

    always_ff @(posedge clk) begin
      index_q <= LOG2_POINTS'(LOG2_POINTS'(bin) * LOG2_POINTS'(lane));
    end

    kfs_twiddle #(
        .LOG2_POINTS(LOG2_POINTS)
    ) u_twiddle (
        .clk       (clk),
        .index     (index_q),
        .twiddle_re(twiddle_re),
        .twiddle_im(twiddle_im)
    );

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
