// Assertions on the ingress ports, bound from the testbench.
module kfs_ingress_checker
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // The checker takes the unit's whole port list through the bind.
    input logic                                    clk,
    input logic                                    rst_n,
    input kfs_sample_lanes_t                       adc_x_data,
    input logic                                    adc_x_valid,
    input kfs_sample_lanes_t                       adc_y_data,
    input logic                                    adc_y_valid,
    input kfs_cfg_t                                cfg,
    input kfs_ingress_live_t                       live,
    input logic                                    ctrl_ingress_start,
    input logic                                    ctrl_ingress_stop,
    input logic                                    ctrl_ingress_commit_armed,
    input logic              [     SPECTRUM_W-1:0] ctrl_ingress_commit_spectrum,
    input logic              [    PPS_COUNT_W-1:0] ctrl_ingress_pps_count,
    input logic              [SAMPLE_OFFSET_W-1:0] ctrl_ingress_sample_offset,
    input logic                                    ingress_ctrl_running,
    input logic              [     SPECTRUM_W-1:0] ingress_ctrl_spectrum,
    input logic                                    ingress_ctrl_commit_taken,
    input logic              [ CONFIG_COUNT_W-1:0] ingress_ctrl_config_count,
    input logic                                    ingress_ctrl_spectrum_event,
    input logic                                    ingress_ctrl_zero_filled_event,
    input logic              [                4:0] ingress_ctrl_overrange_event,
    input logic                                    ingress_ctrl_pattern_error_event,
    input kfs_table_req_t                          table_req,
    input kfs_table_rsp_t                          table_rsp,
    input logic                                    noise_diode,
    input kfs_frame_t                              ingress_pfb_frame,
    input kfs_sample_lanes_t                       ingress_pfb_x,
    input kfs_sample_lanes_t                       ingress_pfb_y
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned FRAME_CYCLES = 1 << log2_frame_cycles(LOG2_POINTS);

  // FRAME STREAM
  a_marks_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ingress_pfb_frame.frame_start | ingress_pfb_frame.frame_end) |-> ingress_pfb_frame.valid);

  a_no_gap_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_pfb_frame.valid && !ingress_pfb_frame.frame_end |=> ingress_pfb_frame.valid);

  a_start_first :
  assert property (@(posedge clk) disable iff (!rst_n) ingress_pfb_frame.valid && (!$past(
      ingress_pfb_frame.valid
  ) || $past(
      ingress_pfb_frame.frame_end
  )) |-> ingress_pfb_frame.frame_start);

  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_pfb_frame.frame_start |-> ##(FRAME_CYCLES - 1) ingress_pfb_frame.frame_end);

  a_running_covers_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_pfb_frame.valid |-> ingress_ctrl_running);

  a_spectrum_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_ctrl_spectrum_event == ingress_pfb_frame.frame_end);

  a_zero_filled_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_ctrl_zero_filled_event |-> ingress_pfb_frame.valid && ingress_pfb_x == '0
                                         && ingress_pfb_y == '0);

  a_overrange_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ingress_ctrl_overrange_event <= 5'd16);

  // CONTROL
  a_commit_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_ctrl_commit_taken |-> ctrl_ingress_commit_armed);

  a_commit_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_ctrl_commit_taken |=> ingress_ctrl_config_count == $past(
      ingress_ctrl_config_count
  ) + 1'b1);

  a_stopped_spectrum :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ingress_ctrl_running |-> ingress_ctrl_spectrum == '0);

  a_diode_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) noise_diode |-> $past(ingress_ctrl_running));

  // TABLE PORT
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) table_rsp.done |=> !table_rsp.done);

  a_done_own_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_rsp.done |-> table_req.valid && table_req.table_id == TABLE_HISTOGRAM);

  // The answer carries the tag of the request still on the port, so it is
  // never one that control would ignore as late.
  a_done_tag_current :
  assert property (@(posedge clk) disable iff (!rst_n) table_rsp.done |-> table_rsp.tag == table_req.tag);

  a_error_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) table_rsp.error |-> table_rsp.done);

  a_write_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_rsp.done && table_req.write |-> table_rsp.error);

  // TABLE ANSWER BOUND
  // The formal table job proves the same module for every state of the unit.
  localparam int unsigned ANSWER_BOUND = 4;  // latest done, cycles after the first request cycle

  /* verilator lint_off UNUSEDSIGNAL */  // read by the testbench cover module
  logic answer_at_bound;
  /* verilator lint_on UNUSEDSIGNAL */

  kfs_table_answer_checker #(
      .TABLE_ID    (TABLE_HISTOGRAM),
      .ANSWER_BOUND(ANSWER_BOUND)
  ) u_answer_checker (
      .clk            (clk),
      .rst_n          (rst_n),
      .table_req      (table_req),
      .table_rsp      (table_rsp),
      .answer_at_bound(answer_at_bound)
  );

endmodule
