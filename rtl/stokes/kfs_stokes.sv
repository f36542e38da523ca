// Stokes products of X and Y, scaled, rounded and saturated to 16 bits.
module kfs_stokes
  import kfs_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  kfs_cfg_t             cfg,
    input  kfs_frame_t           separate_stokes_frame,
    input  kfs_channels_t        separate_stokes_x,
    input  kfs_channels_t        separate_stokes_y,
    output kfs_frame_t           stokes_sk_frame,
    output kfs_stokes_channels_t stokes_sk_data,
    output logic                 stokes_ctrl_saturation_event
);

  logic [                   4:0] frame_channel_shift_s1;
  logic [CHANNELS_PER_CYCLE-1:0] channel_frame_saturated_s5;

  // FRAME, SHIFT AND SATURATION COUNT
  kfs_stokes_frame u_frame (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .cfg                         (cfg),
      .separate_stokes_frame       (separate_stokes_frame),
      .saturated_s5                (channel_frame_saturated_s5),
      .shift_s1                    (frame_channel_shift_s1),
      .stokes_sk_frame             (stokes_sk_frame),
      .stokes_ctrl_saturation_event(stokes_ctrl_saturation_event)
  );

  // CHANNEL PRODUCTS
  for (genvar c = 0; c < CHANNELS_PER_CYCLE; c++) begin : g_channel
    kfs_stokes_channel u_channel (
        .clk         (clk),
        .x_s0        (separate_stokes_x[c]),
        .y_s0        (separate_stokes_y[c]),
        .shift_s1    (frame_channel_shift_s1),
        .data_s7     (stokes_sk_data[c]),
        .saturated_s5(channel_frame_saturated_s5[c])
    );
  end

endmodule
