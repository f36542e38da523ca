// Formal miter of two filterbanks, one with a free search requester and one without.
module kfs_dedisp_formal_miter
  import kfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kfs_cfg_t            cfg,
    input kfs_frame_t          sk_filterbank_frame,
    input kfs_power_channels_t sk_filterbank_power,
    input kfs_table_req_t      table_req,
    input kfs_overlay_req_t    request               // free search requester
);

  localparam int unsigned LOG2_POINTS = LOG2_POINTS_MIN;
  localparam int unsigned WORD_ADDR_W = LOG2_POINTS - 4;

  // DESIGNS
  kfs_table_rsp_t                        with_table_rsp;
  kfs_record_ctrl_t                      with_dma_ctrl;
  logic             [    AXI_DATA_W-1:0] with_dma_data;
  kfs_header_t                           with_header;
  logic             [CONFIG_COUNT_W-1:0] with_config_count;
  logic                                  with_busy;
  kfs_fb_value_t                         with_value;
  kfs_overlay_rsp_t                      with_response;

  kfs_table_rsp_t                        without_table_rsp;
  kfs_record_ctrl_t                      without_dma_ctrl;
  logic             [    AXI_DATA_W-1:0] without_dma_data;
  kfs_header_t                           without_header;
  logic             [CONFIG_COUNT_W-1:0] without_config_count;
  logic                                  without_busy;
  kfs_fb_value_t                         without_value;
  kfs_overlay_rsp_t                      without_response;

  kfs_filterbank #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_with (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .cfg                         (cfg),
      .sk_filterbank_frame         (sk_filterbank_frame),
      .sk_filterbank_power         (sk_filterbank_power),
      .table_req                   (table_req),
      .table_rsp                   (with_table_rsp),
      .filterbank_dma_ctrl         (with_dma_ctrl),
      .filterbank_dma_data         (with_dma_data),
      .filterbank_dma_header       (with_header),
      .filterbank_ctrl_config_count(with_config_count),
      .filterbank_busy             (with_busy),
      .filterbank_dedisp_value     (with_value),
      .dedisp_filterbank_overlay   (request),
      .filterbank_dedisp_overlay   (with_response)
  );

  kfs_filterbank #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_without (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .cfg                         (cfg),
      .sk_filterbank_frame         (sk_filterbank_frame),
      .sk_filterbank_power         (sk_filterbank_power),
      .table_req                   (table_req),
      .table_rsp                   (without_table_rsp),
      .filterbank_dma_ctrl         (without_dma_ctrl),
      .filterbank_dma_data         (without_dma_data),
      .filterbank_dma_header       (without_header),
      .filterbank_ctrl_config_count(without_config_count),
      .filterbank_busy             (without_busy),
      .filterbank_dedisp_value     (without_value),
      .dedisp_filterbank_overlay   ('0),
      .filterbank_dedisp_overlay   (without_response)
  );

  // RESET
  // The harness starts in reset and may reset again on any cycle.
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // SAME CYCLES
  // Every accumulator and gain-table access of the datapath, every answer on
  // the table port and the control of every output come in the same cycle
  // with the same address, whatever the requester does. Data are left out,
  // because they depend on RAM contents, which the data task covers.
  logic settled;

  assign settled = !first_cycle && rst_n;

  always_comb begin
    if (settled) begin
      same_accumulator_reads : assert (u_with.acc_read == u_without.acc_read);
      same_accumulator_writes : assert (u_with.acc_write == u_without.acc_write);
      same_read_words :
      assert (!u_with.acc_read || (u_with.launch_next_addr == u_without.launch_next_addr));
      same_write_words :
      assert (!u_with.acc_write || (u_with.acc_write_addr == u_without.acc_write_addr));
      same_gain_reads : assert (u_with.gain_read == u_without.gain_read);
      same_gain_port :
      assert ((u_with.u_gain.en == u_without.u_gain.en)
              && (!u_with.u_gain.en || ((u_with.u_gain.we == u_without.u_gain.we)
                                        && (u_with.u_gain.addr == u_without.u_gain.addr))));
      same_table_answers :
      assert ((with_table_rsp.done == without_table_rsp.done)
              && (!with_table_rsp.done || ((with_table_rsp.error == without_table_rsp.error)
                                           && (with_table_rsp.tag == without_table_rsp.tag))));
      same_record_control :
      assert ((with_dma_ctrl.valid == without_dma_ctrl.valid)
              && (with_dma_ctrl.abort == without_dma_ctrl.abort)
              && (!with_dma_ctrl.valid || (with_dma_ctrl == without_dma_ctrl)));
      same_tap_control :
      assert ((with_value.valid == without_value.valid)
              && (with_value.close == without_value.close)
              && (with_value.restart == without_value.restart)
              && (with_value.run_end == without_value.run_end)
              && (with_value.record_abort == without_value.record_abort)
              && (!with_value.valid || ((with_value.group == without_value.group)
                                        && (with_value.record_start == without_value.record_start)
                                        && (with_value.record_end == without_value.record_end))));
      same_busy_and_count :
      assert ((with_busy == without_busy) && (with_config_count == without_config_count));
      without_never_granted : assert (!without_response.grant && !without_response.rdata_valid);
    end
  end

endmodule
