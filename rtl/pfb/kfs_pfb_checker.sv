// Assertions on the PFB ports, bound from the testbench.
module kfs_pfb_checker
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // The checker takes the unit's whole port list through the bind.
    input logic               clk,
    input logic               rst_n,
    input kfs_frame_t         ingress_pfb_frame,
    input kfs_sample_lanes_t  ingress_pfb_x,
    input kfs_sample_lanes_t  ingress_pfb_y,
    input kfs_table_req_t     table_req,
    input kfs_table_rsp_t     table_rsp,
    input kfs_frame_t         pfb_fft_frame,
    input kfs_complex_lanes_t pfb_fft_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned FRAME_CYCLES = 1 << log2_frame_cycles(LOG2_POINTS);
  localparam logic signed [DATA_W-1:0] DATA_MIN = -((1 <<< (DATA_W - 1)) - 1);

  // FRAME STREAM
  a_start_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pfb_fft_frame.frame_start | pfb_fft_frame.frame_end) |-> pfb_fft_frame.valid);

  a_no_gap_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      pfb_fft_frame.valid && !pfb_fft_frame.frame_end |=> pfb_fft_frame.valid);

  a_start_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) pfb_fft_frame.valid && (!$past(
      pfb_fft_frame.valid
  ) || $past(
      pfb_fft_frame.frame_end
  )) |-> pfb_fft_frame.frame_start);

  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      pfb_fft_frame.frame_start |-> ##(FRAME_CYCLES - 1) pfb_fft_frame.frame_end);

  // SYMMETRIC SATURATION
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_symmetric :
    assert property (@(posedge clk) disable iff (!rst_n)
        pfb_fft_frame.valid |-> pfb_fft_data[lane].re >= DATA_MIN
                                && pfb_fft_data[lane].im >= DATA_MIN);
  end

  // TABLE PORT
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) table_rsp.done |=> !table_rsp.done);

  a_done_own_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_rsp.done |-> table_req.valid && table_req.table_id == TABLE_PFB_COEF);

  // The answer carries the tag of the request still on the port, so it is
  // never one that control would ignore as late.
  a_done_tag_current :
  assert property (@(posedge clk) disable iff (!rst_n) table_rsp.done |-> table_rsp.tag == table_req.tag);

  a_error_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) table_rsp.error |-> table_rsp.done);

  // A write is answered the cycle after it is accepted.
  a_write_refused_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_rsp.done && !table_rsp.error && table_req.write |-> !$past(
      ingress_pfb_frame.valid
  ));

  // TABLE ANSWER BOUND
  // The formal table job proves the same module for every state of the unit.
  localparam int unsigned ANSWER_BOUND = 4;  // latest done, cycles after the first request cycle

  /* verilator lint_off UNUSEDSIGNAL */  // read by the testbench cover module
  logic answer_at_bound;
  /* verilator lint_on UNUSEDSIGNAL */

  kfs_table_answer_checker #(
      .TABLE_ID    (TABLE_PFB_COEF),
      .ANSWER_BOUND(ANSWER_BOUND)
  ) u_answer_checker (
      .clk            (clk),
      .rst_n          (rst_n),
      .table_req      (table_req),
      .table_rsp      (table_rsp),
      .answer_at_bound(answer_at_bound)
  );

endmodule
