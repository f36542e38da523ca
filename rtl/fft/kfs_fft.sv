// Packed complex FFT on eight lanes: delay-feedback lanes, lane rotator, cross-lane DFT.
module kfs_fft
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input kfs_cfg_t cfg,  // only fft_shift is used here
    /* verilator lint_on UNUSEDSIGNAL */
    input kfs_frame_t pfb_fft_frame,
    input kfs_complex_lanes_t pfb_fft_data,
    output kfs_frame_t fft_separate_frame,
    output kfs_complex_lanes_t fft_separate_data,
    output logic [FFT_STAGES_MAX-1:0] fft_ctrl_overflow,
    output logic fft_busy
);

  localparam int unsigned POSITION_W = LOG2_POINTS - LOG2_LANES;  // m
  localparam int unsigned LANE_STAGES = POSITION_W;
  localparam int unsigned ROTATOR_CYCLES = 3;

  // A rotator follows every odd lane stage that has stages after it.
  function automatic bit has_rotator(int unsigned stage);
    return (stage % 2 == 1) && (stage + 2 <= LANE_STAGES);
  endfunction

  // Cycles from the input register to the input of lane stage j
  function automatic int unsigned stage_latency(int unsigned stage);
    int unsigned latency = 0;
    for (int unsigned i = 0; i < stage; i++) begin
      latency += (1 << (LANE_STAGES - 1 - i)) + 1;
      if (has_rotator(i)) begin
        latency += ROTATOR_CYCLES;
      end
    end
    return latency;
  endfunction

  localparam int unsigned LANE_ROTATOR_LATENCY = stage_latency(LANE_STAGES);
  localparam int unsigned CROSS_LATENCY = LANE_ROTATOR_LATENCY + ROTATOR_CYCLES;

  // FRAME, TAGS AND REGISTERS
  logic               [    POSITION_W-1:0] frame_position_next;
  kfs_complex_lanes_t                      stage_data          [LANE_STAGES+1];
  logic                                    stage_valid         [LANE_STAGES+1];
  logic               [FFT_STAGES_MAX-1:0] stage_shift         [LANE_STAGES+1];
  logic                                    stage_overflow      [LANE_STAGES+1];
  logic               [   LANE_STAGES-1:0] stage_saturated;
  logic               [   LANE_STAGES-1:0] rotator_saturated;
  kfs_complex_lanes_t                      cross_data;
  logic                                    cross_valid;
  logic                                    cross_last;
  logic                                    cross_overflow;
  logic               [               2:0] cross_saturated;

  kfs_fft_frame #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_frame (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_fft_shift      (cfg.fft_shift),
      .pfb_fft_frame      (pfb_fft_frame),
      .pfb_fft_data       (pfb_fft_data),
      .frame_position_next(frame_position_next),
      .lane_data          (stage_data[0]),
      .lane_valid         (stage_valid[0]),
      .lane_shift         (stage_shift[0]),
      .cross_data         (cross_data),
      .cross_valid        (cross_valid),
      .cross_last         (cross_last),
      .cross_overflow     (cross_overflow),
      .stage_saturated    (stage_saturated),
      .rotator_saturated  (rotator_saturated),
      .cross_saturated    (cross_saturated),
      .fft_separate_frame (fft_separate_frame),
      .fft_separate_data  (fft_separate_data),
      .fft_ctrl_overflow  (fft_ctrl_overflow),
      .fft_busy           (fft_busy)
  );

  // LANE STAGES
  assign stage_overflow[0] = 1'b0;

  for (genvar stage = 0; stage < LANE_STAGES; stage++) begin : g_stage
    kfs_complex_lanes_t                      butterfly_data;
    logic                                    butterfly_valid;
    logic               [FFT_STAGES_MAX-1:0] butterfly_shift;
    logic                                    butterfly_overflow;

    kfs_fft_sdf_stage #(
        .LOG2_POINTS(LOG2_POINTS),
        .STAGE      (stage),
        .LATENCY    (stage_latency(stage))
    ) u_stage (
        .clk                (clk),
        .rst_n              (rst_n),
        .frame_position_next(frame_position_next),
        .data_in            (stage_data[stage]),
        .upstream_valid     (stage_valid[stage]),
        .upstream_shift     (stage_shift[stage]),
        .upstream_overflow  (stage_overflow[stage]),
        .data_out           (butterfly_data),
        .frame_valid        (butterfly_valid),
        .frame_shift        (butterfly_shift),
        .frame_overflow     (butterfly_overflow),
        .saturated          (stage_saturated[stage])
    );

    if (has_rotator(stage)) begin : g_rotator
      kfs_fft_rotator #(
          .LOG2_POINTS(LOG2_POINTS),
          .PAIR       (stage / 2),
          .LATENCY    (stage_latency(stage + 1) - ROTATOR_CYCLES)
      ) u_rotator (
          .clk                (clk),
          .rst_n              (rst_n),
          .frame_position_next(frame_position_next),
          .data_in            (butterfly_data),
          .upstream_valid     (butterfly_valid),
          .upstream_shift     (butterfly_shift),
          .upstream_overflow  (butterfly_overflow),
          .data_out           (stage_data[stage+1]),
          .frame_valid        (stage_valid[stage+1]),
          .frame_shift        (stage_shift[stage+1]),
          .frame_overflow     (stage_overflow[stage+1]),
          .saturated          (rotator_saturated[stage])
      );
    end else begin : g_direct
      assign stage_data[stage+1]     = butterfly_data;
      assign stage_valid[stage+1]    = butterfly_valid;
      assign stage_shift[stage+1]    = butterfly_shift;
      assign stage_overflow[stage+1] = butterfly_overflow;
      if (stage < LANE_STAGES - 1) begin : g_no_rotation
        assign rotator_saturated[stage] = 1'b0;
      end
    end
  end

  // LANE ROTATOR
  kfs_complex_lanes_t                      rotated_data;
  logic                                    rotated_valid;
  logic               [FFT_STAGES_MAX-1:0] rotated_shift;
  logic                                    rotated_overflow;

  kfs_fft_lane_rotator #(
      .LOG2_POINTS(LOG2_POINTS),
      .LATENCY    (LANE_ROTATOR_LATENCY)
  ) u_lane_rotator (
      .clk                (clk),
      .rst_n              (rst_n),
      .frame_position_next(frame_position_next),
      .data_in            (stage_data[LANE_STAGES]),
      .upstream_valid     (stage_valid[LANE_STAGES]),
      .upstream_shift     (stage_shift[LANE_STAGES]),
      .upstream_overflow  (stage_overflow[LANE_STAGES]),
      .data_out           (rotated_data),
      .frame_valid        (rotated_valid),
      .frame_shift        (rotated_shift),
      .frame_overflow     (rotated_overflow),
      .saturated          (rotator_saturated[LANE_STAGES-1])
  );

  // CROSS-LANE STAGES
  kfs_fft_cross #(
      .LOG2_POINTS(LOG2_POINTS),
      .LATENCY    (CROSS_LATENCY)
  ) u_cross (
      .clk                (clk),
      .rst_n              (rst_n),
      .frame_position_next(frame_position_next),
      .data_in            (rotated_data),
      .upstream_valid     (rotated_valid),
      .upstream_shift     (rotated_shift),
      .upstream_overflow  (rotated_overflow),
      .data_out           (cross_data),
      .frame_valid        (cross_valid),
      .frame_last         (cross_last),
      .frame_overflow     (cross_overflow),
      .saturated          (cross_saturated)
  );

endmodule
