// SK frame control, RAM ports, mask and release outputs around the channel datapaths.
module kfs_sk_control
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT,
    localparam int unsigned BEAT_W = LOG2_POINTS - LOG2_LANES
) (
    input logic       clk,
    input logic       rst_n,
    input kfs_frame_t stokes_sk_frame,

    // SCHEDULE
    output kfs_frame_t                  frame_s1,
    output logic           [BEAT_W-1:0] beat_s1,
    input  kfs_sk_ctrl_t                ctrl_s2,
    input  kfs_sk_params_t              params_s2,
    input  logic                        pass_push_s2,
    input  kfs_sk_pass_t                pass_s2,

    // CHANNELS
    output logic                                                  word_odd_s3,
    output kfs_sk_word_t [CHANNELS_PER_CYCLE-1:0][           1:0] read_word_s3,
    output logic                                                  sk_first_s4,
    input  kfs_sk_word_t [CHANNELS_PER_CYCLE-1:0]                 new_s6,
    input  kfs_sk_word_t [CHANNELS_PER_CYCLE-1:0]                 new_s7,
    input  kfs_sk_sums_t [CHANNELS_PER_CYCLE-1:0]                 old_sums_s13,
    input  logic         [CHANNELS_PER_CYCLE-1:0]                 saturated_s13,
    input  logic         [CHANNELS_PER_CYCLE-1:0][STOKES_I_W-1:0] stokes_i_s13,

    // EVALUATORS
    output logic [            SK_M_W-1:0] sk_m_s4,
    output logic [                   4:0] s2_shift_s5,
    output logic [                  15:0] t_lo_s7,
    output logic [                  15:0] t_hi_s7,
    input  logic [CHANNELS_PER_CYCLE-1:0] flag_x_s12,
    input  logic [CHANNELS_PER_CYCLE-1:0] flag_y_s12,

    // UNIT OUTPUTS
    output kfs_release_t              sk_integrator_release,
    output kfs_frame_t                sk_filterbank_frame,
    output kfs_power_channels_t       sk_filterbank_power,
    output logic                [4:0] sk_ctrl_flagged_event
);

  localparam int unsigned WORD_W = LOG2_POINTS - 4;  // eight channels per RAM word
  localparam int unsigned WORDS = 1 << WORD_W;
  localparam int unsigned LAST_STAGE = 14;
  localparam int unsigned QUEUE_DEPTH = 4;

  typedef kfs_sk_word_t [CHANNELS_PER_CYCLE-1:0] sk_beat_t;
  typedef logic [CHANNELS_PER_CYCLE-1:0] channel_bits_t;

  // INPUT REGISTERS
  // The stage 1 beat leaves for the schedule, so it is registered and its next
  // value is formed from the stage 0 frame. It resets to 1, the value that a
  // cleared stage 1 and beat_q give.
  kfs_frame_t frame_q[1:LAST_STAGE];
  logic [BEAT_W-1:0] beat_q;  // beat of the last valid stage 1 cycle
  logic [BEAT_W-1:0] beat_s1_q;
  logic [BEAT_W-1:0] beat_held;
  logic [BEAT_W-1:0] beat_s0;  // beat at the input port, for the RAM read

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 1; s <= LAST_STAGE; s++) begin
        frame_q[s] <= '0;
      end
    end else begin
      frame_q[1] <= stokes_sk_frame;
      for (int s = 2; s <= LAST_STAGE; s++) begin
        frame_q[s] <= frame_q[s-1];
      end
    end
  end

  assign beat_held = frame_q[1].valid ? beat_s1_q : beat_q;
  assign beat_s0   = stokes_sk_frame.frame_start ? '0 : beat_s1_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      beat_s1_q <= BEAT_W'(1);
    end else begin
      beat_q <= beat_held;
      beat_s1_q <= stokes_sk_frame.frame_start ? '0 : beat_held + 1'b1;
    end
  end

  assign frame_s1 = frame_q[1];
  assign beat_s1  = beat_s1_q;

  // SCHEDULE PIPELINE
  kfs_sk_ctrl_t ctrl_q[2:LAST_STAGE];
  kfs_sk_params_t params_q[2:7];
  logic [WORD_W-1:0] word_q[2:LAST_STAGE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 3; s <= LAST_STAGE; s++) begin
        ctrl_q[s] <= '0;
      end
    end else begin
      for (int s = 3; s <= LAST_STAGE; s++) begin
        ctrl_q[s] <= ctrl_q[s-1];
      end
    end
  end

  assign ctrl_q[2]   = ctrl_s2;
  assign params_q[2] = params_s2;

  always_ff @(posedge clk) begin
    word_q[2] <= beat_s1_q[BEAT_W-1:1];
    for (int s = 3; s <= LAST_STAGE; s++) begin
      word_q[s] <= word_q[s-1];
    end
    for (int s = 3; s <= 7; s++) begin
      params_q[s] <= params_q[s-1];
    end
  end

  assign word_odd_s3 = ctrl_q[3].beat_odd;
  assign sk_first_s4 = ctrl_q[4].sk_first;
  assign sk_m_s4     = params_q[4].sk_m;
  assign s2_shift_s5 = params_q[5].s2_shift;
  assign t_lo_s7     = params_q[7].t_lo;
  assign t_hi_s7     = params_q[7].t_hi;

  // SK RAM
  // Reads on even beats at the input port (stage 0), so that the word arrives
  // at stage 3 after the RAM read latency. Writes of both halves go on odd
  // beats at stage 6 (sums) and stage 14 (mask), an even distance from the
  // read, so within a run the two never meet. A write of the previous run
  // that meets a read of a quickly restarted run is dropped, because the
  // restart discards every open block.
  logic sum_read;
  logic sum_write;
  logic mask_write;
  logic [WORD_W-1:0] sum_addr;
  logic [WORD_W-1:0] mask_addr;
  sk_beat_t [1:0] sum_wdata;
  sk_beat_t [1:0] sum_rdata;
  channel_bits_t [1:0] mask_wdata;
  channel_bits_t [1:0] mask_rdata;
  channel_bits_t mask_new_s13;
  channel_bits_t mask_new_s14;
  channel_bits_t mask_new_s15;

  if (RAM_READ_LATENCY != 3) begin : g_latency_check
    $error("kfs_sk_control: the RAM read stage is placed for a read latency of 3");
  end

  assign sum_read   = stokes_sk_frame.valid & ~beat_s0[0];
  assign sum_write  = ctrl_q[6].valid & ctrl_q[6].beat_odd & ctrl_q[6].active & ~sum_read;
  assign mask_write = ctrl_q[14].valid & ctrl_q[14].beat_odd & ctrl_q[14].release_pass & ~sum_read;
  assign sum_addr   = sum_read ? beat_s0[BEAT_W-1:1] : word_q[6];
  assign mask_addr  = sum_read ? beat_s0[BEAT_W-1:1] : word_q[14];
  assign sum_wdata  = {new_s6, new_s7};
  assign mask_wdata = {mask_new_s14, mask_new_s15};

  kfs_ram_sp #(
      .WIDTH($bits(sk_beat_t) * 2),
      .DEPTH(WORDS)
  ) u_sum_ram (
      .clk  (clk),
      .en   (sum_read | sum_write),
      .we   (sum_write),
      .addr (sum_addr),
      .wdata(sum_wdata),
      .rdata(sum_rdata)
  );

  kfs_ram_sp #(
      .WIDTH(CHANNELS_PER_CYCLE * 2),
      .DEPTH(WORDS)
  ) u_mask_ram (
      .clk  (clk),
      .en   (sum_read | mask_write),
      .we   (mask_write),
      .addr (mask_addr),
      .wdata(mask_wdata),
      .rdata(mask_rdata)
  );

  for (genvar i = 0; i < CHANNELS_PER_CYCLE; i++) begin : g_read_word
    assign read_word_s3[i][0] = sum_rdata[0][i];
    assign read_word_s3[i][1] = sum_rdata[1][i];
  end

  // OLD MASK
  channel_bits_t [LAST_STAGE-1:4] mask_old_q;

  always_ff @(posedge clk) begin
    mask_old_q[4] <= mask_rdata[ctrl_q[3].beat_odd];
    for (int s = 5; s < LAST_STAGE; s++) begin
      mask_old_q[s] <= mask_old_q[s-1];
    end
  end

  // KURTOSIS FLAG
  channel_bits_t flag_s13;

  always_ff @(posedge clk) begin
    flag_s13 <= flag_x_s12 | flag_y_s12;
    mask_new_s14 <= mask_new_s13;
    mask_new_s15 <= mask_new_s14;
  end

  assign mask_new_s13 = ctrl_q[13].release_pass ? flag_s13 : mask_old_q[13];

  // RELEASE PASS QUEUE
  kfs_sk_pass_t pass_queue_q[QUEUE_DEPTH];
  logic [1:0] queue_write_q;
  logic [1:0] queue_read_q;
  logic queue_pop;
  kfs_sk_pass_t pass_s13;

  assign queue_pop = ctrl_q[13].valid & ctrl_q[13].release_pass & ctrl_q[13].pass_end;
  assign pass_s13  = pass_queue_q[queue_read_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
    end else begin
      if (pass_push_s2) begin
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (queue_pop) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pass_push_s2) begin
      pass_queue_q[queue_write_q] <= pass_s2;
    end
  end

  // OUTPUTS
  kfs_release_t release_d;
  kfs_release_t release_q;
  logic release_valid_q;
  logic release_restart_q;
  logic release_stop_q;
  kfs_power_channels_t power_q;
  logic [4:0] flagged_event_q;
  channel_bits_t flagged_s13;
  channel_bits_t keep_s13;
  logic release_beat_s13;

  assign release_beat_s13 = ctrl_q[13].valid & ctrl_q[13].release_pass;
  assign flagged_s13 = flag_s13 & {CHANNELS_PER_CYCLE{release_beat_s13 & ~ctrl_q[13].blanked}};
  assign keep_s13 = ~flag_s13 & {CHANNELS_PER_CYCLE{~ctrl_q[13].blanked}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
      release_restart_q <= 1'b0;
      release_stop_q <= 1'b0;
      flagged_event_q <= '0;
    end else begin
      release_valid_q <= release_beat_s13;
      release_restart_q <= ctrl_q[13].restart;
      release_stop_q <= ctrl_q[13].stop;
      flagged_event_q <= 5'($countones(flagged_s13));
    end
  end

  always_comb begin
    release_d = '0;
    release_d.valid = release_beat_s13;
    release_d.restart = ctrl_q[13].restart;
    release_d.stop = ctrl_q[13].stop;
    release_d.pass_start = ctrl_q[13].pass_start;
    release_d.pass_end = ctrl_q[13].pass_end;
    release_d.block = ctrl_q[13].block;
    release_d.integ_first = pass_s13.integ_first;
    release_d.fresh = pass_s13.fresh;
    release_d.blanked = pass_s13.blanked;
    release_d.sk_m = pass_s13.sk_m;
    release_d.integ_length = pass_s13.integ_length;
    release_d.first_tag = pass_s13.first_tag;
    release_d.stats = pass_s13.stats;
    for (int i = 0; i < CHANNELS_PER_CYCLE; i++) begin
      release_d.channel[i].flagged = flagged_s13[i];
      release_d.channel[i].s2_saturated = saturated_s13[i] & ~ctrl_q[13].blanked;
      release_d.channel[i].xx = keep_s13[i] ? old_sums_s13[i].xx : '0;
      release_d.channel[i].yy = keep_s13[i] ? old_sums_s13[i].yy : '0;
      release_d.channel[i].xy_re = keep_s13[i] ? old_sums_s13[i].xy_re : '0;
      release_d.channel[i].xy_im = keep_s13[i] ? old_sums_s13[i].xy_im : '0;
    end
  end

  always_ff @(posedge clk) begin
    release_q <= release_d;
    power_q.stokes_i <= stokes_i_s13;
    power_q.masked <= mask_new_s13 & {CHANNELS_PER_CYCLE{ctrl_q[13].valid & ctrl_q[13].mask_valid}};
  end

  always_comb begin
    sk_integrator_release = release_q;
    sk_integrator_release.valid = release_valid_q;
    sk_integrator_release.restart = release_restart_q;
    sk_integrator_release.stop = release_stop_q;
  end
  assign sk_filterbank_frame   = frame_q[LAST_STAGE];
  assign sk_filterbank_power   = power_q;
  assign sk_ctrl_flagged_event = flagged_event_q;

endmodule
