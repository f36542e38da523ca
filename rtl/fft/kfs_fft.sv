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
    output logic [FFT_STAGES_MAX-1:0] fft_ctrl_overflow
);

  localparam int unsigned POSITION_W = LOG2_POINTS - LOG2_LANES;  // m
  localparam int unsigned LANE_STAGES = POSITION_W;
  localparam int unsigned ROTATOR_CYCLES = 3;
  localparam int unsigned TAG_DEPTH = 4;
  localparam int unsigned TAG_POINTER_W = 2;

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

  // INPUT REGISTER
  // Every pipeline point derives its positions from this counter. It runs
  // freely between frames and is forced to zero by every frame_start.
  logic               [    POSITION_W-1:0] frame_position_q;
  kfs_complex_lanes_t                      input_data_q;
  logic                                    input_valid_q;
  logic               [FFT_STAGES_MAX-1:0] shift_loaded_q;
  logic               [CONFIG_COUNT_W-1:0] config_count_q;
  logic                                    config_loaded_q;
  logic                                    input_start;
  logic                                    new_config;

  logic               [    POSITION_W-1:0] frame_position_next;

  assign input_start = pfb_fft_frame.valid & pfb_fft_frame.frame_start;
  assign frame_position_next = input_start ? '0 : frame_position_q + 1'b1;
  assign new_config = !config_loaded_q || (pfb_fft_frame.tag.config_count != config_count_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_position_q <= '0;
      input_valid_q    <= 1'b0;
      shift_loaded_q   <= '0;
      config_count_q   <= '0;
      config_loaded_q  <= 1'b0;
    end else begin
      frame_position_q <= frame_position_next;
      input_valid_q    <= pfb_fft_frame.valid;
      if (input_start && new_config) begin
        shift_loaded_q  <= cfg.fft_shift;
        config_count_q  <= pfb_fft_frame.tag.config_count;
        config_loaded_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    input_data_q <= pfb_fft_data;
  end

  // TAG QUEUE
  // A frame's tag is written on its first beat and its status on its last.
  kfs_tag_t                        tag_queue       [TAG_DEPTH];
  kfs_status_t                     status_queue    [TAG_DEPTH];
  logic        [TAG_POINTER_W-1:0] write_pointer_q;
  logic        [TAG_POINTER_W-1:0] read_pointer_q;

  always_ff @(posedge clk) begin
    if (input_start) begin
      tag_queue[write_pointer_q] <= pfb_fft_frame.tag;
    end
    if (pfb_fft_frame.valid && pfb_fft_frame.frame_end) begin
      status_queue[write_pointer_q] <= pfb_fft_frame.status;
    end
  end

  // LANE STAGES
  kfs_complex_lanes_t                      stage_data        [LANE_STAGES+1];
  logic                                    stage_valid       [LANE_STAGES+1];
  logic               [FFT_STAGES_MAX-1:0] stage_shift       [LANE_STAGES+1];
  logic                                    stage_overflow    [LANE_STAGES+1];
  logic               [   LANE_STAGES-1:0] stage_saturated;
  logic               [   LANE_STAGES-1:0] rotator_saturated;

  assign stage_data[0]     = input_data_q;
  assign stage_valid[0]    = input_valid_q;
  assign stage_shift[0]    = shift_loaded_q;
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
  kfs_complex_lanes_t       cross_data;
  logic                     cross_valid;
  logic                     cross_last;
  logic                     cross_overflow;
  logic               [2:0] cross_saturated;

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

  // OUTPUT REGISTER
  logic        cross_first_q;
  logic        output_start;
  logic        output_end;
  logic        output_valid_q;
  logic        output_start_q;
  logic        output_end_q;
  kfs_tag_t    output_tag_q;
  kfs_status_t output_status_q;

  assign output_start = cross_valid & cross_first_q;
  assign output_end   = cross_valid & cross_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cross_first_q   <= 1'b0;
      output_valid_q  <= 1'b0;
      output_start_q  <= 1'b0;
      output_end_q    <= 1'b0;
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
    end else begin
      cross_first_q  <= cross_last;
      output_valid_q <= cross_valid;
      output_start_q <= output_start;
      output_end_q   <= output_end;
      if (pfb_fft_frame.valid && pfb_fft_frame.frame_end) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (output_end) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    fft_separate_data <= cross_data;
    if (output_start) begin
      output_tag_q <= tag_queue[read_pointer_q];
    end
    if (output_end) begin
      output_status_q <= status_queue[read_pointer_q];
      output_status_q.fft_overflow <= status_queue[read_pointer_q].fft_overflow | cross_overflow;
    end
  end

  assign fft_separate_frame.valid       = output_valid_q;
  assign fft_separate_frame.frame_start = output_start_q;
  assign fft_separate_frame.frame_end   = output_end_q;
  assign fft_separate_frame.tag         = output_tag_q;
  assign fft_separate_frame.status      = output_status_q;

  // OVERFLOW PULSES
  logic [FFT_STAGES_MAX-1:0] overflow_next;

  always_comb begin
    overflow_next = '0;
    overflow_next[LANE_STAGES-1:0] = stage_saturated | rotator_saturated;
    overflow_next[LANE_STAGES+:3] = cross_saturated;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_ctrl_overflow <= '0;
    end else begin
      fft_ctrl_overflow <= overflow_next;
    end
  end

endmodule
