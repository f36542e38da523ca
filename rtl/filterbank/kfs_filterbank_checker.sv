// Assertions on the filterbank RAM port, table port and record stream.
module kfs_filterbank_checker
  import kfs_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             acc_read,
    input logic             acc_write,
    input logic             gain_read,
    input logic             table_ram_en,
    /* verilator lint_off UNUSEDSIGNAL */  // only the handshake fields are checked
    input kfs_frame_t       sk_filterbank_frame,
    input kfs_table_req_t   table_req,
    input kfs_table_rsp_t   table_rsp,
    input kfs_record_ctrl_t filterbank_dma_ctrl
    /* verilator lint_on UNUSEDSIGNAL */
);

  // The checker samples the asynchronous reset as a disable condition.
  /* verilator lint_off SYNCASYNCNET */

  // RAM PORTS
  a_accumulator_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(acc_read && acc_write));

  a_gain_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(gain_read && table_ram_en));

  // TABLE PORT
  a_done_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) table_rsp.done |=> !table_rsp.done);

  a_done_answers_own_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_rsp.done |-> (table_req.valid && table_req.table_id == TABLE_FB_GAIN));

  // The answer carries the tag of the request still on the port, so it is
  // never one that control would ignore as late.
  a_done_tag_current :
  assert property (@(posedge clk) disable iff (!rst_n) table_rsp.done |-> table_rsp.tag == table_req.tag);

  a_error_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) table_rsp.error |-> table_rsp.done);

  // TABLE ANSWER BOUND
  // The formal table job proves the same module for every state of the unit.
  localparam int unsigned ANSWER_BOUND = 8;  // latest done, cycles after the first request cycle

  // The gain table has no cover point at its bound.
  /* verilator lint_off PINCONNECTEMPTY */
  kfs_table_answer_checker #(
      .TABLE_ID    (TABLE_FB_GAIN),
      .ANSWER_BOUND(ANSWER_BOUND)
  ) u_answer_checker (
      .clk            (clk),
      .rst_n          (rst_n),
      .table_req      (table_req),
      .table_rsp      (table_rsp),
      .answer_at_bound()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // RECORD STREAM
  logic record_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_open_q <= 1'b0;
    end else if (filterbank_dma_ctrl.abort) begin
      record_open_q <= 1'b0;
    end else if (filterbank_dma_ctrl.valid) begin
      record_open_q <= (record_open_q | filterbank_dma_ctrl.record_start)
                     & ~filterbank_dma_ctrl.record_end;
    end
  end

  a_start_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (filterbank_dma_ctrl.valid && filterbank_dma_ctrl.record_start) |-> !record_open_q);

  a_beat_inside_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      filterbank_dma_ctrl.valid |-> (record_open_q || filterbank_dma_ctrl.record_start));

  a_abort_when_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      filterbank_dma_ctrl.abort |-> (record_open_q && !filterbank_dma_ctrl.valid));

  // INPUT RULE
  // After a broken frame the next frame starts no earlier than the abort, so
  // the abort never falls inside the next record.
  localparam int unsigned BREAK_GAP = 25;  // cycles from the first cycle without valid
  localparam int unsigned GAP_W = $clog2(BREAK_GAP + 1);

  logic             input_open_q;
  logic             input_break;
  logic [GAP_W-1:0] since_break_q;  // held at BREAK_GAP

  assign input_break = input_open_q && !sk_filterbank_frame.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_open_q  <= 1'b0;
      since_break_q <= GAP_W'(BREAK_GAP);
    end else begin
      if (!sk_filterbank_frame.valid || sk_filterbank_frame.frame_end) begin
        input_open_q <= 1'b0;
      end else if (sk_filterbank_frame.frame_start) begin
        input_open_q <= 1'b1;
      end
      if (input_break) begin
        since_break_q <= GAP_W'(1);
      end else if (since_break_q < GAP_W'(BREAK_GAP)) begin
        since_break_q <= since_break_q + 1'b1;
      end
    end
  end

  a_break_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sk_filterbank_frame.valid && sk_filterbank_frame.frame_start)
      |-> since_break_q == GAP_W'(BREAK_GAP));

  /* verilator lint_on SYNCASYNCNET */

endmodule
