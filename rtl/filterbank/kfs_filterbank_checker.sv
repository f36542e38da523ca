// Assertions on the filterbank RAM ports, table port, record stream and search overlay.
module kfs_filterbank_checker
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT
) (
    input logic             clk,
    input logic             rst_n,
    input logic             acc_read,
    input logic             acc_write,
    input logic             gain_read,
    input logic             table_ram_en,
    /* verilator lint_off UNUSEDSIGNAL */  // only the handshake fields are checked
    input kfs_cfg_t         cfg,
    input kfs_frame_t       sk_filterbank_frame,
    input kfs_table_req_t   table_req,
    input kfs_table_rsp_t   table_rsp,
    input kfs_record_ctrl_t filterbank_dma_ctrl,
    input kfs_fb_value_t    filterbank_dedisp_value,
    input kfs_overlay_req_t dedisp_filterbank_overlay,
    input kfs_overlay_rsp_t filterbank_dedisp_overlay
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

  // LOADED SETTINGS
  // Rebuilt from the input by the restart rule of the Filterbank note.
  typedef struct packed {
    logic       enable;
    logic [2:0] channel_log2;
    logic [7:0] time_sum_m1;
    logic [1:0] bits;
  } settings_t;

  logic                           twin_valid_q;
  logic                           twin_loaded_q;
  logic      [CONFIG_COUNT_W-1:0] twin_count_q;
  settings_t                      twin_settings_q;
  settings_t                      cfg_settings;
  logic                           twin_open;  // enabled with C of 16 or more
  logic                           twin_restart;
  logic                           twin_run_end;
  settings_t                      tap_settings;

  assign twin_restart = sk_filterbank_frame.valid && sk_filterbank_frame.frame_start
                     && (!twin_loaded_q || !twin_valid_q
                         || sk_filterbank_frame.tag.config_count != twin_count_q);
  assign twin_run_end = twin_valid_q && (!sk_filterbank_frame.valid || twin_restart);
  assign twin_open = twin_settings_q.enable && twin_settings_q.channel_log2 >= 3'd4;
  assign tap_settings = {
    filterbank_dedisp_value.enable,
    filterbank_dedisp_value.channel_log2,
    filterbank_dedisp_value.time_sum_m1,
    filterbank_dedisp_value.bits
  };

  always_comb begin
    cfg_settings.enable = cfg.fb_enable;
    cfg_settings.channel_log2 = (cfg.fb_channel_log2 > 3'd6) ? 3'd6 : cfg.fb_channel_log2;
    if (cfg.fb_time_sum == '0) begin
      cfg_settings.time_sum_m1 = 8'd0;
    end else if (cfg.fb_time_sum > 9'd256) begin
      cfg_settings.time_sum_m1 = 8'd255;
    end else begin
      cfg_settings.time_sum_m1 = 8'(cfg.fb_time_sum - 9'd1);
    end
    cfg_settings.bits = (cfg.fb_bits == 2'd3) ? 2'd2 : cfg.fb_bits;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_valid_q    <= 1'b0;
      twin_loaded_q   <= 1'b0;
      twin_count_q    <= '0;
      twin_settings_q <= '0;
    end else begin
      twin_valid_q <= sk_filterbank_frame.valid;
      if (twin_restart) begin
        twin_loaded_q   <= 1'b1;
        twin_count_q    <= sk_filterbank_frame.tag.config_count;
        twin_settings_q <= cfg_settings;
      end
    end
  end

  // SEARCH TAP MARKS
  // The record_end beat trails the close mark by 12 cycles, and the DMA abort
  // trails the tap abort by one.
  localparam int unsigned CLOSE_TO_END = 12;

  logic                    restart_mark_q;
  logic                    run_end_mark_q;
  logic                    tap_abort_q;
  logic [CLOSE_TO_END-1:0] close_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_mark_q <= 1'b0;
      run_end_mark_q <= 1'b0;
      tap_abort_q    <= 1'b0;
      close_pipe_q   <= '0;
    end else begin
      restart_mark_q <= twin_restart;
      run_end_mark_q <= twin_run_end;
      tap_abort_q    <= filterbank_dedisp_value.record_abort;
      close_pipe_q   <= {close_pipe_q[CLOSE_TO_END-2:0], filterbank_dedisp_value.close};
    end
  end

  a_tap_settings :
  assert property (@(posedge clk) disable iff (!rst_n) tap_settings == twin_settings_q);

  a_tap_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      filterbank_dedisp_value.restart == restart_mark_q);

  a_tap_run_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      filterbank_dedisp_value.run_end == run_end_mark_q);

  a_tap_abort :
  assert property (@(posedge clk) disable iff (!rst_n) filterbank_dma_ctrl.abort == tap_abort_q);

  a_tap_end_after_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      (filterbank_dedisp_value.valid && filterbank_dedisp_value.record_end)
      == close_pipe_q[CLOSE_TO_END-1]);

  // SEARCH OVERLAY
  localparam int unsigned REGION_FIRST = 1 << (LOG2_POINTS - 8);  // N/256
  localparam int unsigned REGION_END = 1 << (LOG2_POINTS - 4);  // N/16
  logic                        overlay_read;
  logic                        datapath_access;
  logic [RAM_READ_LATENCY-1:0] overlay_read_pipe_q;

  assign overlay_read = filterbank_dedisp_overlay.grant && !dedisp_filterbank_overlay.write;
  assign datapath_access = acc_read || acc_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overlay_read_pipe_q <= '0;
    end else begin
      overlay_read_pipe_q <= {overlay_read_pipe_q[RAM_READ_LATENCY-2:0], overlay_read};
    end
  end

  a_overlay_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      filterbank_dedisp_overlay.grant |-> dedisp_filterbank_overlay.valid);

  a_overlay_no_datapath_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      filterbank_dedisp_overlay.grant |-> !datapath_access);

  a_overlay_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      filterbank_dedisp_overlay.grant
      |-> (32'(dedisp_filterbank_overlay.address) >= REGION_FIRST
           && 32'(dedisp_filterbank_overlay.address) < REGION_END));

  a_overlay_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      filterbank_dedisp_overlay.grant |-> (twin_open && !twin_run_end));

  // Every free cycle is offered, which the search's rate check counts on.
  a_overlay_free_cycle_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dedisp_filterbank_overlay.valid && !datapath_access && twin_open && !twin_run_end)
      |-> filterbank_dedisp_overlay.grant);

  a_overlay_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      filterbank_dedisp_overlay.rdata_valid == overlay_read_pipe_q[RAM_READ_LATENCY-1]);

  // DATAPATH SPACING
  // With C of 16 or more the datapath reads and writes at most one word each
  // in any 32 cycles. The check waits out the restart tail, because the last
  // words of the run before can still be in the pipeline at their own C.
  localparam int unsigned WORD_SPACING = 32;
  localparam int unsigned RESTART_TAIL = 16;
  localparam int unsigned SINCE_W = $clog2(WORD_SPACING + 2);

  logic [SINCE_W-1:0] since_read_q;  // held at WORD_SPACING + 1
  logic [SINCE_W-1:0] since_write_q;
  logic [SINCE_W-1:0] since_restart_q;
  logic               spacing_settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_read_q    <= SINCE_W'(WORD_SPACING + 1);
      since_write_q   <= SINCE_W'(WORD_SPACING + 1);
      since_restart_q <= '0;
    end else begin
      if (acc_read) begin
        since_read_q <= SINCE_W'(1);
      end else if (since_read_q <= SINCE_W'(WORD_SPACING)) begin
        since_read_q <= since_read_q + 1'b1;
      end
      if (acc_write) begin
        since_write_q <= SINCE_W'(1);
      end else if (since_write_q <= SINCE_W'(WORD_SPACING)) begin
        since_write_q <= since_write_q + 1'b1;
      end
      if (twin_restart) begin
        since_restart_q <= '0;
      end else if (since_restart_q < SINCE_W'(RESTART_TAIL)) begin
        since_restart_q <= since_restart_q + 1'b1;
      end
    end
  end

  assign spacing_settled = twin_open && since_restart_q == SINCE_W'(RESTART_TAIL);

  a_wide_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      (acc_read && spacing_settled) |-> since_read_q >= SINCE_W'(WORD_SPACING));

  a_wide_write_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      (acc_write && spacing_settled) |-> since_write_q >= SINCE_W'(WORD_SPACING));

  c_wide_read_at_spacing :
  cover property (@(posedge clk) disable iff (!rst_n)
      acc_read && spacing_settled && since_read_q == SINCE_W'(WORD_SPACING));

  c_overlay_read_after_datapath_read :
  cover property (@(posedge clk) disable iff (!rst_n) acc_read ##1 overlay_read);

  /* verilator lint_on SYNCASYNCNET */

endmodule
