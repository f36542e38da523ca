// Sample ingress, lane capture, framing and sample statistics.
module kfs_ingress
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    input kfs_sample_lanes_t adc_x_data,
    input logic              adc_x_valid,
    input kfs_sample_lanes_t adc_y_data,
    input logic              adc_y_valid,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the source and diode fields are used here.
    input kfs_cfg_t          cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input kfs_ingress_live_t live,

    input logic                       ctrl_ingress_start,
    input logic                       ctrl_ingress_stop,
    input logic                       ctrl_ingress_commit_armed,
    input logic [     SPECTRUM_W-1:0] ctrl_ingress_commit_spectrum,
    input logic [    PPS_COUNT_W-1:0] ctrl_ingress_pps_count,
    input logic [SAMPLE_OFFSET_W-1:0] ctrl_ingress_sample_offset,

    output logic                      ingress_ctrl_running,
    output logic [    SPECTRUM_W-1:0] ingress_ctrl_spectrum,
    output logic                      ingress_ctrl_commit_taken,
    output logic [CONFIG_COUNT_W-1:0] ingress_ctrl_config_count,
    output logic                      ingress_ctrl_spectrum_event,
    output logic                      ingress_ctrl_zero_filled_event,
    output logic [               4:0] ingress_ctrl_overrange_event,
    output logic                      ingress_ctrl_pattern_error_event,

    input  kfs_table_req_t table_req,
    output kfs_table_rsp_t table_rsp,

    output logic noise_diode,

    output kfs_frame_t        ingress_pfb_frame,
    output kfs_sample_lanes_t ingress_pfb_x,
    output kfs_sample_lanes_t ingress_pfb_y
);

  // SIZES
  localparam int unsigned CYCLE_W = log2_frame_cycles(LOG2_POINTS);
  localparam int unsigned DELAY = 6;  // decision to the output register input

  // PIN REGISTERS
  // Pins and control pulses are registered once. Pin beat t is decided on in
  // cycle t+1.
  kfs_sample_lanes_t                       x_data_q;
  kfs_sample_lanes_t                       y_data_q;
  logic                                    x_valid_q;
  logic                                    y_valid_q;
  logic                                    start_q;
  logic                                    stop_q;
  logic              [    PPS_COUNT_W-1:0] pps_count_q;
  logic              [SAMPLE_OFFSET_W-1:0] sample_offset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_valid_q <= 1'b0;
      y_valid_q <= 1'b0;
      start_q   <= 1'b0;
      stop_q    <= 1'b0;
    end else begin
      x_valid_q <= adc_x_valid;
      y_valid_q <= adc_y_valid;
      start_q   <= ctrl_ingress_start;
      stop_q    <= ctrl_ingress_stop;
    end
  end

  always_ff @(posedge clk) begin
    x_data_q        <= adc_x_data;
    y_data_q        <= adc_y_data;
    pps_count_q     <= ctrl_ingress_pps_count;
    sample_offset_q <= ctrl_ingress_sample_offset;
  end

  // RUN STATE
  logic                      running_q;
  logic                      stop_pending_q;
  logic [       CYCLE_W-1:0] cycle_q;
  logic [    SPECTRUM_W-1:0] next_spectrum_q;
  logic [    SPECTRUM_W-1:0] next_plus_one_q;
  logic [CONFIG_COUNT_W-1:0] config_count_q;
  logic                      zero_filled_q;
  logic                      source_enable_q;
  logic [              31:0] tone_step_q;
  logic [               7:0] tone_amplitude_q;
  logic [               7:0] noise_amplitude_q;

  logic                      begin_run;
  logic                      beat_valid;
  logic [       CYCLE_W-1:0] beat_cycle;
  logic                      frame_start;
  logic                      frame_end;
  logic                      last_frame_end;
  logic                      commit_hit;
  logic                      load;
  logic [CONFIG_COUNT_W-1:0] config_count_now;
  logic                      source_enable_now;
  logic                      zero_fill;
  logic                      zero_filled_now;
  logic                      diode_on;
  logic                      diode_transition;

  assign begin_run = start_q && !running_q;
  assign beat_valid = begin_run || running_q;
  assign beat_cycle = begin_run ? '0 : cycle_q;
  assign frame_start = beat_valid && (beat_cycle == '0);
  assign frame_end = beat_valid && (beat_cycle == '1);
  assign last_frame_end = frame_end && (stop_pending_q || stop_q);

  // COMMIT DECISION
  assign commit_hit = frame_start && ctrl_ingress_commit_armed
                   && (ctrl_ingress_commit_spectrum == (begin_run ? '0 : next_spectrum_q));
  assign load = frame_start && (begin_run || commit_hit);
  assign config_count_now = load ? config_count_q + 1'b1 : config_count_q;
  assign source_enable_now = load ? cfg.source_enable : source_enable_q;

  // ZERO FILL
  assign zero_fill = beat_valid && !(x_valid_q && y_valid_q) && !source_enable_now;
  assign zero_filled_now = zero_fill || (!frame_start && zero_filled_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q         <= 1'b0;
      stop_pending_q    <= 1'b0;
      cycle_q           <= '0;
      next_spectrum_q   <= '0;
      next_plus_one_q   <= '0;
      config_count_q    <= '0;
      zero_filled_q     <= 1'b0;
      source_enable_q   <= 1'b0;
      tone_step_q       <= '0;
      tone_amplitude_q  <= '0;
      noise_amplitude_q <= '0;
    end else begin
      if (beat_valid) begin
        cycle_q       <= beat_cycle + 1'b1;
        zero_filled_q <= zero_filled_now;
      end
      if (begin_run) begin
        running_q      <= 1'b1;
        stop_pending_q <= 1'b0;
      end
      if (beat_valid && stop_q) begin
        stop_pending_q <= 1'b1;
      end
      if (last_frame_end) begin
        running_q      <= 1'b0;
        stop_pending_q <= 1'b0;
      end
      if (frame_start) begin
        next_spectrum_q <= begin_run ? SPECTRUM_W'(1) : next_plus_one_q;
        next_plus_one_q <= begin_run ? SPECTRUM_W'(2) : next_plus_one_q + 1'b1;
        config_count_q  <= config_count_now;
      end
      if (load) begin
        source_enable_q   <= cfg.source_enable;
        tone_step_q       <= cfg.source_tone_step;
        tone_amplitude_q  <= cfg.source_tone_amplitude;
        noise_amplitude_q <= cfg.source_noise_amplitude;
      end
    end
  end

  // CONTROL OUTPUTS
  always_comb begin
    if (frame_start) begin
      ingress_ctrl_spectrum = begin_run ? SPECTRUM_W'(1) : next_plus_one_q;
    end else if (running_q) begin
      ingress_ctrl_spectrum = next_spectrum_q;
    end else begin
      ingress_ctrl_spectrum = '0;
    end
  end

  assign ingress_ctrl_commit_taken = commit_hit;
  assign ingress_ctrl_config_count = config_count_q;

  // TAG AND STATUS
  // One hold register each carries the tag and the status to the output,
  // because frames are far longer than the delay line.
  kfs_tag_t    tag_hold_q;
  kfs_status_t status_hold_q;

  always_ff @(posedge clk) begin
    if (frame_start) begin
      tag_hold_q.spectrum      <= begin_run ? '0 : next_spectrum_q;
      tag_hold_q.pps_count     <= pps_count_q;
      tag_hold_q.sample_offset <= sample_offset_q;
      tag_hold_q.config_count  <= config_count_now;
      tag_hold_q.diode_on      <= diode_on;
    end
    if (frame_end) begin
      status_hold_q                  <= '0;
      status_hold_q.zero_filled      <= zero_filled_now;
      status_hold_q.diode_transition <= diode_transition;
    end
  end

  // NOISE DIODE
  kfs_ingress_diode u_diode (
      .clk                (clk),
      .rst_n              (rst_n),
      .beat_valid         (beat_valid),
      .frame_start        (frame_start),
      .first              (begin_run),
      .load               (load),
      .cfg_enable         (cfg.diode_enable),
      .cfg_period         (cfg.diode_period),
      .cfg_on             (cfg.diode_on),
      .cfg_settle         (cfg.diode_settle),
      .diode_on           (diode_on),
      .transition_spectrum(diode_transition),
      .noise_diode        (noise_diode)
  );

  // TEST SOURCE
  kfs_sample_lanes_t source_x;
  kfs_sample_lanes_t source_y;

  kfs_ingress_source u_source (
      .clk            (clk),
      .rst_n          (rst_n),
      .advance        (beat_valid),
      .first          (begin_run),
      .tone_step      (load ? cfg.source_tone_step : tone_step_q),
      .tone_amplitude (load ? cfg.source_tone_amplitude : tone_amplitude_q),
      .noise_amplitude(load ? cfg.source_noise_amplitude : noise_amplitude_q),
      .source_x       (source_x),
      .source_y       (source_y)
  );

  // DELAY LINE
  typedef struct packed {
    logic valid;
    logic frame_start;
    logic frame_end;
    logic zero_fill;
    logic source_enable;
  } beat_t;

  beat_t             beat_now;
  beat_t             delay_beat_q[DELAY];
  kfs_sample_lanes_t delay_x_q   [DELAY];
  kfs_sample_lanes_t delay_y_q   [DELAY];
  logic              delay_busy;

  assign beat_now = '{
          valid: beat_valid,
          frame_start: frame_start,
          frame_end: frame_end,
          zero_fill: zero_fill,
          source_enable: source_enable_now
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < DELAY; stage++) begin
        delay_beat_q[stage] <= '0;
      end
    end else begin
      delay_beat_q[0] <= beat_now;
      for (int stage = 1; stage < DELAY; stage++) begin
        delay_beat_q[stage] <= delay_beat_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    delay_x_q[0] <= x_data_q;
    delay_y_q[0] <= y_data_q;
    for (int stage = 1; stage < DELAY; stage++) begin
      delay_x_q[stage] <= delay_x_q[stage-1];
      delay_y_q[stage] <= delay_y_q[stage-1];
    end
  end

  always_comb begin
    delay_busy = 1'b0;
    for (int stage = 0; stage < DELAY; stage++) begin
      delay_busy |= delay_beat_q[stage].valid;
    end
  end

  // OUTPUT REGISTER
  /* verilator lint_off UNUSEDSIGNAL */
  // The source selection is spent at the output register input.
  beat_t             out_beat_q;
  /* verilator lint_on UNUSEDSIGNAL */
  kfs_sample_lanes_t out_x_q;
  kfs_sample_lanes_t out_y_q;
  beat_t             last_beat;

  assign last_beat = delay_beat_q[DELAY-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beat_q <= '0;
    end else begin
      out_beat_q <= last_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (last_beat.zero_fill) begin
      out_x_q <= '0;
      out_y_q <= '0;
    end else if (last_beat.source_enable) begin
      out_x_q <= source_x;
      out_y_q <= source_y;
    end else begin
      out_x_q <= delay_x_q[DELAY-1];
      out_y_q <= delay_y_q[DELAY-1];
    end
  end

  always_comb begin
    ingress_pfb_frame             = '0;
    ingress_pfb_frame.valid       = out_beat_q.valid;
    ingress_pfb_frame.frame_start = out_beat_q.valid && out_beat_q.frame_start;
    ingress_pfb_frame.frame_end   = out_beat_q.valid && out_beat_q.frame_end;
    ingress_pfb_frame.tag         = tag_hold_q;
    ingress_pfb_frame.status      = status_hold_q;
  end

  assign ingress_pfb_x = out_x_q;
  assign ingress_pfb_y = out_y_q;

  assign ingress_ctrl_running = beat_valid || delay_busy || out_beat_q.valid;
  assign ingress_ctrl_spectrum_event = out_beat_q.valid && out_beat_q.frame_end;
  assign ingress_ctrl_zero_filled_event = out_beat_q.valid && out_beat_q.zero_fill;

  // OVERRANGE
  logic [4:0] overrange_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overrange_q <= '0;
    end else begin
      logic [4:0] count;
      count = '0;
      if (out_beat_q.valid && !out_beat_q.zero_fill) begin
        for (int lane = 0; lane < LANES; lane++) begin
          count += 5'(magnitude(out_x_q[lane]) >= {1'b0, live.overrange_level});
          count += 5'(magnitude(out_y_q[lane]) >= {1'b0, live.overrange_level});
        end
      end
      overrange_q <= count;
    end
  end

  function automatic logic [8:0] magnitude(kfs_sample_t sample);
    return sample[7] ? 9'(-$signed({sample[7], sample})) : 9'({1'b0, sample});
  endfunction

  assign ingress_ctrl_overrange_event = overrange_q;

  // ALIGNMENT PATTERN
  kfs_ingress_pattern u_pattern (
      .clk                (clk),
      .rst_n              (rst_n),
      .enable             (live.align_check_enable),
      .x_data             (x_data_q),
      .x_valid            (x_valid_q),
      .y_data             (y_data_q),
      .y_valid            (y_valid_q),
      .pattern_error_event(ingress_ctrl_pattern_error_event)
  );

  // HISTOGRAM
  kfs_ingress_histogram u_histogram (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (live.histogram_start),
      .cycles          (live.histogram_cycles),
      .beat_valid      (out_beat_q.valid),
      .beat_zero_filled(out_beat_q.zero_fill),
      .beat_x          (out_x_q),
      .beat_y          (out_y_q),
      .table_req       (table_req),
      .table_rsp       (table_rsp)
  );

endmodule
