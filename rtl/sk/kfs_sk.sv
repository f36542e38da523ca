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

  // FRAME CONTROL AND RAM
  kfs_frame_t frame_s1;
  logic [BEAT_W-1:0] beat_s1;
  kfs_sk_ctrl_t ctrl_s2;
  kfs_sk_params_t params_s2;
  logic pass_push_s2;
  kfs_sk_pass_t pass_s2;
  logic word_odd_s3;
  kfs_sk_word_t [CHANNELS_PER_CYCLE-1:0][1:0] read_word_s3;
  logic sk_first_s4;
  /* verilator lint_off UNUSEDSIGNAL */  // the evaluators read S1 and S2 only
  kfs_sk_word_t [CHANNELS_PER_CYCLE-1:0] old_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  kfs_sk_word_t [CHANNELS_PER_CYCLE-1:0] new_s6;
  kfs_sk_word_t [CHANNELS_PER_CYCLE-1:0] new_s7;
  kfs_sk_sums_t [CHANNELS_PER_CYCLE-1:0] old_sums_s13;
  logic [CHANNELS_PER_CYCLE-1:0] saturated_s13;
  logic [CHANNELS_PER_CYCLE-1:0][STOKES_I_W-1:0] stokes_i_s13;
  logic [SK_M_W-1:0] sk_m_s4;
  logic [4:0] s2_shift_s5;
  logic [15:0] t_lo_s7;
  logic [15:0] t_hi_s7;
  logic [CHANNELS_PER_CYCLE-1:0] flag_x_s12;
  logic [CHANNELS_PER_CYCLE-1:0] flag_y_s12;

  kfs_sk_control #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_control (
      .clk                  (clk),
      .rst_n                (rst_n),
      .stokes_sk_frame      (stokes_sk_frame),
      .frame_s1             (frame_s1),
      .beat_s1              (beat_s1),
      .ctrl_s2              (ctrl_s2),
      .params_s2            (params_s2),
      .pass_push_s2         (pass_push_s2),
      .pass_s2              (pass_s2),
      .word_odd_s3          (word_odd_s3),
      .read_word_s3         (read_word_s3),
      .sk_first_s4          (sk_first_s4),
      .new_s6               (new_s6),
      .new_s7               (new_s7),
      .old_sums_s13         (old_sums_s13),
      .saturated_s13        (saturated_s13),
      .stokes_i_s13         (stokes_i_s13),
      .sk_m_s4              (sk_m_s4),
      .s2_shift_s5          (s2_shift_s5),
      .t_lo_s7              (t_lo_s7),
      .t_hi_s7              (t_hi_s7),
      .flag_x_s12           (flag_x_s12),
      .flag_y_s12           (flag_y_s12),
      .sk_integrator_release(sk_integrator_release),
      .sk_filterbank_frame  (sk_filterbank_frame),
      .sk_filterbank_power  (sk_filterbank_power),
      .sk_ctrl_flagged_event(sk_ctrl_flagged_event)
  );

  // BLOCK SCHEDULE
  kfs_sk_schedule #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_schedule (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .frame_s1    (frame_s1),
      .beat_s1     (beat_s1),
      .ctrl_s2     (ctrl_s2),
      .params_s2   (params_s2),
      .pass_push_s2(pass_push_s2),
      .pass_s2     (pass_s2)
  );

  // CHANNELS AND KURTOSIS TEST
  for (genvar i = 0; i < CHANNELS_PER_CYCLE; i++) begin : g_channel
    kfs_sk_channel u_channel (
        .clk          (clk),
        .stokes_s0    (stokes_sk_data[i]),
        .s2_shift_s2  (params_s2.s2_shift),
        .word_odd_s3  (word_odd_s3),
        .read_word_s3 (read_word_s3[i]),
        .sk_first_s4  (sk_first_s4),
        .old_s4       (old_s4[i]),
        .new_s6       (new_s6[i]),
        .new_s7       (new_s7[i]),
        .old_sums_s13 (old_sums_s13[i]),
        .saturated_s13(saturated_s13[i]),
        .stokes_i_s13 (stokes_i_s13[i])
    );
  end

  for (genvar i = 0; i < CHANNELS_PER_CYCLE; i++) begin : g_eval
    kfs_sk_eval u_eval_x (
        .clk        (clk),
        .s1_e0      (old_s4[i].sums.xx),
        .s2_e0      (old_s4[i].s2_x),
        .sk_m_e0    (sk_m_s4),
        .s2_shift_e1(s2_shift_s5),
        .t_lo_e3    (t_lo_s7),
        .t_hi_e3    (t_hi_s7),
        .flag_e8    (flag_x_s12[i])
    );

    kfs_sk_eval u_eval_y (
        .clk        (clk),
        .s1_e0      (old_s4[i].sums.yy),
        .s2_e0      (old_s4[i].s2_y),
        .sk_m_e0    (sk_m_s4),
        .s2_shift_e1(s2_shift_s5),
        .t_lo_e3    (t_lo_s7),
        .t_hi_e3    (t_hi_s7),
        .flag_e8    (flag_y_s12[i])
    );
  end

endmodule
