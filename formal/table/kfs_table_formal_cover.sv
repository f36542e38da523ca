// Reachability harness with the three table units on one broadcast request.
module kfs_table_formal_cover
  import kfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Control
    input kfs_table_req_t                          table_req,
    input kfs_cfg_t                                cfg,
    input kfs_ingress_live_t                       live,
    input logic                                    ctrl_ingress_start,
    input logic                                    ctrl_ingress_stop,
    input logic                                    ctrl_ingress_commit_armed,
    input logic              [     SPECTRUM_W-1:0] ctrl_ingress_commit_spectrum,
    input logic              [    PPS_COUNT_W-1:0] ctrl_ingress_pps_count,
    input logic              [SAMPLE_OFFSET_W-1:0] ctrl_ingress_sample_offset,

    // Data streams
    input kfs_sample_lanes_t   adc_x_data,
    input logic                adc_x_valid,
    input kfs_sample_lanes_t   adc_y_data,
    input logic                adc_y_valid,
    input kfs_frame_t          ingress_pfb_frame,
    input kfs_sample_lanes_t   ingress_pfb_x,
    input kfs_sample_lanes_t   ingress_pfb_y,
    input kfs_frame_t          sk_filterbank_frame,
    input kfs_power_channels_t sk_filterbank_power,
    input kfs_overlay_req_t    dedisp_filterbank_overlay
);

  kfs_table_formal_ingress u_ingress (.*);

  kfs_table_formal_pfb u_pfb (.*);

  kfs_table_formal_filterbank u_filterbank (.*);

endmodule
