// Spectral kurtosis unit with block sub-sums, release passes and the mask.
module kfs_sk
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  kfs_cfg_t                   cfg,
    input  kfs_frame_t                 stokes_sk_frame,
    input  kfs_stokes_channels_t       stokes_sk_data,
    output kfs_release_t               sk_integrator_release,
    output kfs_frame_t                 sk_filterbank_frame,
    output kfs_power_channels_t        sk_filterbank_power,
    output logic                 [4:0] sk_ctrl_flagged_event
);

  localparam int unsigned BEAT_W = LOG2_POINTS - LOG2_LANES;
  localparam int unsigned WORD_W = LOG2_POINTS - 4;  // eight channels per RAM word
  localparam int unsigned WORDS = 1 << WORD_W;
  localparam int unsigned LAST_STAGE = 14;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam logic [SK_S2_W-1:0] S2Max = '1;

  typedef struct packed {
    logic [SK_SUM_W-1:0]        xx;
    logic [SK_SUM_W-1:0]        yy;
    logic signed [SK_SUM_W-1:0] xy_re;
    logic signed [SK_SUM_W-1:0] xy_im;
    logic [SK_S2_W-1:0]         s2_x;
    logic [SK_S2_W-1:0]         s2_y;
  } sk_word_t;  // 152 bits, the mask bit sits in its own RAM

  typedef sk_word_t [CHANNELS_PER_CYCLE-1:0] sk_beat_t;
  typedef logic [CHANNELS_PER_CYCLE-1:0] channel_bits_t;

  // INPUT REGISTERS
  kfs_frame_t frame_q[1:LAST_STAGE];
  kfs_stokes_channels_t data_s1;
  logic [BEAT_W-1:0] beat_q;
  logic [BEAT_W-1:0] beat_s1;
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

  always_ff @(posedge clk) begin
    data_s1 <= stokes_sk_data;
  end

  assign beat_s1 = frame_q[1].frame_start ? '0 : beat_q + 1'b1;
  assign beat_s0 = stokes_sk_frame.frame_start ? '0 : beat_s1 + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (frame_q[1].valid) begin
      beat_q <= beat_s1;
    end
  end

  // BLOCK SCHEDULE
  kfs_sk_ctrl_t ctrl_s2;
  kfs_sk_params_t params_s2;
  logic pass_push_s2;
  kfs_sk_pass_t pass_s2;

  kfs_sk_schedule #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_schedule (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .frame_s1    (frame_q[1]),
      .beat_s1     (beat_s1),
      .ctrl_s2     (ctrl_s2),
      .params_s2   (params_s2),
      .pass_push_s2(pass_push_s2),
      .pass_s2     (pass_s2)
  );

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
    word_q[2] <= beat_s1[BEAT_W-1:1];
    for (int s = 3; s <= LAST_STAGE; s++) begin
      word_q[s] <= word_q[s-1];
    end
    for (int s = 3; s <= 7; s++) begin
      params_q[s] <= params_q[s-1];
    end
  end

  // SQUARES AND STOKES I
  logic [CHANNELS_PER_CYCLE-1:0][23:0] xx_low_s2;
  logic [CHANNELS_PER_CYCLE-1:0][23:0] xx_high_s2;
  logic [CHANNELS_PER_CYCLE-1:0][23:0] yy_low_s2;
  logic [CHANNELS_PER_CYCLE-1:0][23:0] yy_high_s2;
  logic [CHANNELS_PER_CYCLE-1:0][31:0] xx_square_s3;
  logic [CHANNELS_PER_CYCLE-1:0][31:0] yy_square_s3;
  logic [CHANNELS_PER_CYCLE-1:0][SK_S2_W-1:0] xx_term_s4;
  logic [CHANNELS_PER_CYCLE-1:0][SK_S2_W-1:0] yy_term_s4;
  kfs_stokes_channels_t data_q[2:4];
  logic [CHANNELS_PER_CYCLE-1:0][STOKES_I_W-1:0] stokes_i_q[2:LAST_STAGE];

  function automatic logic [SK_S2_W-1:0] s2_term(input logic [31:0] square,
                                                 input logic [4:0] shift);
    logic [32:0] rounded;
    logic [32:0] half;
    half = (shift == 5'd0) ? 33'd0 : (33'd1 << (shift - 1'b1));
    rounded = (33'(square) + half) >> shift;
    return (rounded > 33'(S2Max)) ? S2Max : rounded[SK_S2_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    for (int i = 0; i < CHANNELS_PER_CYCLE; i++) begin
      xx_low_s2[i] <= 24'(data_s1[i].xx) * 24'(data_s1[i].xx[7:0]);
      xx_high_s2[i] <= 24'(data_s1[i].xx) * 24'(data_s1[i].xx[15:8]);
      yy_low_s2[i] <= 24'(data_s1[i].yy) * 24'(data_s1[i].yy[7:0]);
      yy_high_s2[i] <= 24'(data_s1[i].yy) * 24'(data_s1[i].yy[15:8]);
      stokes_i_q[2][i] <= STOKES_I_W'(data_s1[i].xx) + STOKES_I_W'(data_s1[i].yy);
      xx_square_s3[i] <= 32'(xx_low_s2[i]) + (32'(xx_high_s2[i]) << 8);
      yy_square_s3[i] <= 32'(yy_low_s2[i]) + (32'(yy_high_s2[i]) << 8);
      xx_term_s4[i] <= s2_term(xx_square_s3[i], params_q[3].s2_shift);
      yy_term_s4[i] <= s2_term(yy_square_s3[i], params_q[3].s2_shift);
    end
    data_q[2] <= data_s1;
    data_q[3] <= data_q[2];
    data_q[4] <= data_q[3];
    for (int s = 3; s <= LAST_STAGE; s++) begin
      stokes_i_q[s] <= stokes_i_q[s-1];
    end
  end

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
  sk_beat_t new_s5;
  sk_beat_t new_s6;
  sk_beat_t new_s7;
  channel_bits_t mask_new_s13;
  channel_bits_t mask_new_s14;
  channel_bits_t mask_new_s15;

  if (RAM_READ_LATENCY != 3) begin : g_latency_check
    $error("kfs_sk: the RAM read stage is placed for a read latency of 3");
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

  // OLD WORD
  // Packed, so synthesis keeps these stages as flops rather than a memory
  sk_beat_t [LAST_STAGE-1:4] old_q;
  channel_bits_t [LAST_STAGE-1:4] mask_old_q;
  channel_bits_t [LAST_STAGE-1:5] saturated_q;

  always_ff @(posedge clk) begin
    old_q[4] <= sum_rdata[ctrl_q[3].beat_odd];
    mask_old_q[4] <= mask_rdata[ctrl_q[3].beat_odd];
    for (int s = 5; s < LAST_STAGE; s++) begin
      old_q[s] <= old_q[s-1];
      mask_old_q[s] <= mask_old_q[s-1];
    end
    for (int i = 0; i < CHANNELS_PER_CYCLE; i++) begin
      saturated_q[5][i] <= (old_q[4][i].s2_x == S2Max) | (old_q[4][i].s2_y == S2Max);
    end
    for (int s = 6; s < LAST_STAGE; s++) begin
      saturated_q[s] <= saturated_q[s-1];
    end
  end

  // SUB-SUM UPDATE
  function automatic logic [SK_S2_W-1:0] s2_add(input logic [SK_S2_W-1:0] sum,
                                                input logic [SK_S2_W-1:0] term);
    logic [SK_S2_W:0] total;
    total = (SK_S2_W + 1)'(sum) + (SK_S2_W + 1)'(term);
    return total[SK_S2_W] ? S2Max : total[SK_S2_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    for (int i = 0; i < CHANNELS_PER_CYCLE; i++) begin
      if (ctrl_q[4].sk_first) begin
        new_s5[i].xx    <= SK_SUM_W'(data_q[4][i].xx);
        new_s5[i].yy    <= SK_SUM_W'(data_q[4][i].yy);
        new_s5[i].xy_re <= SK_SUM_W'(data_q[4][i].xy_re);
        new_s5[i].xy_im <= SK_SUM_W'(data_q[4][i].xy_im);
        new_s5[i].s2_x  <= xx_term_s4[i];
        new_s5[i].s2_y  <= yy_term_s4[i];
      end else begin
        new_s5[i].xx    <= old_q[4][i].xx + SK_SUM_W'(data_q[4][i].xx);
        new_s5[i].yy    <= old_q[4][i].yy + SK_SUM_W'(data_q[4][i].yy);
        new_s5[i].xy_re <= old_q[4][i].xy_re + SK_SUM_W'(data_q[4][i].xy_re);
        new_s5[i].xy_im <= old_q[4][i].xy_im + SK_SUM_W'(data_q[4][i].xy_im);
        new_s5[i].s2_x  <= s2_add(old_q[4][i].s2_x, xx_term_s4[i]);
        new_s5[i].s2_y  <= s2_add(old_q[4][i].s2_y, yy_term_s4[i]);
      end
    end
    new_s6 <= new_s5;
    new_s7 <= new_s6;
  end

  // KURTOSIS TEST
  channel_bits_t flag_x_s12;
  channel_bits_t flag_y_s12;
  channel_bits_t flag_s13;

  for (genvar i = 0; i < CHANNELS_PER_CYCLE; i++) begin : g_eval
    kfs_sk_eval u_eval_x (
        .clk        (clk),
        .s1_e0      (old_q[4][i].xx),
        .s2_e0      (old_q[4][i].s2_x),
        .sk_m_e0    (params_q[4].sk_m),
        .s2_shift_e1(params_q[5].s2_shift),
        .t_lo_e3    (params_q[7].t_lo),
        .t_hi_e3    (params_q[7].t_hi),
        .flag_e8    (flag_x_s12[i])
    );

    kfs_sk_eval u_eval_y (
        .clk        (clk),
        .s1_e0      (old_q[4][i].yy),
        .s2_e0      (old_q[4][i].s2_y),
        .sk_m_e0    (params_q[4].sk_m),
        .s2_shift_e1(params_q[5].s2_shift),
        .t_lo_e3    (params_q[7].t_lo),
        .t_hi_e3    (params_q[7].t_hi),
        .flag_e8    (flag_y_s12[i])
    );
  end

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
      release_d.channel[i].s2_saturated = saturated_q[13][i] & ~ctrl_q[13].blanked;
      release_d.channel[i].xx = keep_s13[i] ? old_q[13][i].xx : '0;
      release_d.channel[i].yy = keep_s13[i] ? old_q[13][i].yy : '0;
      release_d.channel[i].xy_re = keep_s13[i] ? old_q[13][i].xy_re : '0;
      release_d.channel[i].xy_im = keep_s13[i] ? old_q[13][i].xy_im : '0;
    end
  end

  always_ff @(posedge clk) begin
    release_q <= release_d;
    power_q.stokes_i <= stokes_i_q[13];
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
