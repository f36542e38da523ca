// Formal harness for the table answers of the filterbank.
module kfs_table_formal_filterbank
  import kfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kfs_cfg_t            cfg,
    input kfs_frame_t          sk_filterbank_frame,
    input kfs_power_channels_t sk_filterbank_power,
    input kfs_table_req_t      table_req,
    input kfs_overlay_req_t    dedisp_filterbank_overlay  // free search requester
);

  localparam int unsigned ANSWER_BOUND = 8;

  // DESIGN
  kfs_table_rsp_t                        table_rsp;
  kfs_record_ctrl_t                      filterbank_dma_ctrl;
  logic             [    AXI_DATA_W-1:0] filterbank_dma_data;
  kfs_header_t                           filterbank_dma_header;
  logic             [CONFIG_COUNT_W-1:0] filterbank_ctrl_config_count;
  logic                                  filterbank_busy;
  kfs_fb_value_t                         filterbank_dedisp_value;
  kfs_overlay_rsp_t                      filterbank_dedisp_overlay;

  kfs_filterbank #(
      .LOG2_POINTS(LOG2_POINTS_MIN)
  ) u_filterbank (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .cfg                         (cfg),
      .sk_filterbank_frame         (sk_filterbank_frame),
      .sk_filterbank_power         (sk_filterbank_power),
      .table_req                   (table_req),
      .table_rsp                   (table_rsp),
      .filterbank_dma_ctrl         (filterbank_dma_ctrl),
      .filterbank_dma_data         (filterbank_dma_data),
      .filterbank_dma_header       (filterbank_dma_header),
      .filterbank_ctrl_config_count(filterbank_ctrl_config_count),
      .filterbank_busy             (filterbank_busy),
      .filterbank_dedisp_value     (filterbank_dedisp_value),
      .dedisp_filterbank_overlay   (dedisp_filterbank_overlay),
      .filterbank_dedisp_overlay   (filterbank_dedisp_overlay)
  );

  // PORT
  kfs_table_formal_port #(
      .TABLE_ID(TABLE_FB_GAIN),
      .BOUND   (ANSWER_BOUND)
  ) u_port (
      .clk      (clk),
      .rst_n    (rst_n),
      .table_req(table_req),
      .table_rsp(table_rsp)
  );

endmodule
