// Run, walk, port order, push and candidate queue assertions for kfs_dedisp.
module kfs_dedisp_checker
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Ports of the unit
    /* verilator lint_off UNUSEDSIGNAL */  // marks and handshake fields only
    input kfs_fb_value_t            filterbank_dedisp_value,
    input kfs_overlay_req_t         dedisp_filterbank_overlay,
    input kfs_overlay_rsp_t         filterbank_dedisp_overlay,
    input kfs_table_req_t           table_req,
    input kfs_table_rsp_t           dedisp_ctrl_table_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     ctrl_dedisp_pop,
    input kfs_search_entry_t        dedisp_ctrl_head,
    input logic               [6:0] dedisp_ctrl_level,
    input logic                     dedisp_ctrl_candidate_event,
    input logic                     dedisp_ctrl_dropped_event,
    input logic                     dedisp_ctrl_refused_event,
    input logic                     dedisp_ctrl_searching,
    input kfs_search_reason_e       dedisp_ctrl_reason,

    // Internal view
    input logic admit_start,  // the cycle after a restart mark with the search on
    input logic verdict,  // the admission reaches its verdict
    input logic verdict_taken,
    input kfs_search_reason_e verdict_reason,
    input logic state_ready,
    input logic decreasing,
    input logic [4:0] groups,  // G
    input logic walk_pending,  // a record waits for its walk
    input logic sample_active,
    input logic [15:0] sample_time,  // t_in
    input logic sample_slot,  // value store slot of the walk
    input logic [SPECTRUM_W-1:0] record_spectrum,  // F of the time sample
    input logic walks_complete,  // every group of the time sample has walked
    input logic channel_step,
    input logic filterbank_access,  // the datapath reads or writes the accumulator
    input logic search_read,  // the search reads the curve RAM
    input logic select_queue_push,
    input kfs_search_entry_t select_queue_entry,
    input logic held_valid,  // the selection holds H
    input logic merge_replace,
    input logic merge_worse,
    input logic [7:0] hold,

    // Writes of the search not yet performed
    input logic [               1:0] store_count,          // value-store queue
    input logic [OVERLAY_ADDR_W-1:0] store_head_address,
    input logic [OVERLAY_ADDR_W-1:0] store_next_address,
    input logic                      store_flush,          // last word of a record, not yet queued
    input logic [OVERLAY_ADDR_W-1:0] store_flush_address,
    input logic                      state_write,          // admission write of word A
    input logic [OVERLAY_ADDR_W-1:0] state_address,
    input logic                      boxcar_write,         // held boxcar write request
    input logic [OVERLAY_ADDR_W-1:0] boxcar_address,
    input logic                      rmw_read_grant,
    input logic                      rmw_write_grant
);

  // The checker samples the asynchronous reset as a disable condition.
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned POINTS = 1 << LOG2_POINTS;
  localparam int unsigned REGION_FIRST = POINTS / 256;
  localparam int unsigned REGION_END = POINTS / 16;
  localparam int unsigned QUEUE_DEPTH = 64;
  localparam int unsigned LEVEL_W = 7;
  localparam int unsigned DEADLINE_NEAR = 64;
  localparam int unsigned TIME_MAX = 65_535;  // t_in saturates here
  localparam int unsigned GROUP_FIXED = 32;  // fixed walk cycles per group
  localparam int unsigned SAMPLE_FIXED = 64;  // and per time sample

  /* verilator lint_off UNUSEDSIGNAL */
  kfs_fb_value_t value;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          restart_mark;
  logic          run_end_mark;
  logic          close_mark;
  logic          request;
  logic          granted_read;

  assign value = filterbank_dedisp_value;
  assign restart_mark = value.restart;
  assign run_end_mark = value.run_end;
  assign close_mark = value.close;
  assign request = dedisp_filterbank_overlay.valid;
  assign granted_read = request & ~dedisp_filterbank_overlay.write
                      & filterbank_dedisp_overlay.grant;

  // RUN
  // The run is open from the cycle after its restart mark to its run_end
  // mark, and requests stay inside it. The old run writes the accumulator up
  // to E_r + 8, so no request comes before E_r + 9, which is the eighth cycle
  // after the restart mark.
  localparam int unsigned RESTART_QUIET = 8;

  logic       run_open_q;
  logic [3:0] since_restart_q;  // cycles since the last restart mark, held at 15

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_open_q      <= 1'b0;
      since_restart_q <= '1;
    end else begin
      if (restart_mark) begin
        run_open_q <= 1'b1;
      end else if (run_end_mark) begin
        run_open_q <= 1'b0;
      end
      if (restart_mark) begin
        since_restart_q <= 4'd1;
      end else if (since_restart_q != '1) begin
        since_restart_q <= since_restart_q + 1'b1;
      end
    end
  end

  a_request_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) request |-> run_open_q && !run_end_mark);

  a_no_request_after_mark :
  assert property (@(posedge clk) disable iff (!rst_n) restart_mark || run_end_mark |=> !request);

  a_no_request_before_old_writes_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      request |-> !restart_mark && since_restart_q >= 4'(RESTART_QUIET));

  a_request_in_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      request |-> 32'(dedisp_filterbank_overlay.address) >= REGION_FIRST
               && 32'(dedisp_filterbank_overlay.address) < REGION_END);

  // Before an admitting verdict the only requests are value-store writes,
  // words R_0 to R_0 + 2Q - 1 of the loaded c.
  localparam int unsigned STORE_END_16 = REGION_FIRST + 2 * ((POINTS / 32 + 24) / 25);
  localparam int unsigned STORE_END_32 = REGION_FIRST + 2 * ((POINTS / 64 + 24) / 25);
  localparam int unsigned STORE_END_64 = REGION_FIRST + 2 * ((POINTS / 128 + 24) / 25);

  logic [OVERLAY_ADDR_W-1:0] store_end;

  always_comb begin
    case (value.channel_log2)
      3'd4: store_end = OVERLAY_ADDR_W'(STORE_END_16);
      3'd5: store_end = OVERLAY_ADDR_W'(STORE_END_32);
      default: store_end = OVERLAY_ADDR_W'(STORE_END_64);
    endcase
  end

  a_store_writes_before_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      request && !dedisp_ctrl_searching |->
      dedisp_filterbank_overlay.write && dedisp_filterbank_overlay.address < store_end);

  // A run with the search off or a failed check 1 makes no request, and a
  // refused run none after its verdict cycle, from which REASON holds the
  // refusal.
  logic run_enabled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_enabled_q <= 1'b0;
    end else if (restart_mark) begin
      run_enabled_q <= 1'b0;
    end else if (admit_start) begin
      run_enabled_q <= 1'b1;
    end
  end

  a_no_request_unsearched :
  assert property (@(posedge clk) disable iff (!rst_n)
      request |-> run_enabled_q && value.enable && value.channel_log2 >= 3'd4
                  && dedisp_ctrl_reason == SEARCH_ADMITTED);

  // STATUS
  a_searching_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) dedisp_ctrl_searching |-> run_open_q);

  a_searching_admitted :
  assert property (@(posedge clk) disable iff (!rst_n)
      dedisp_ctrl_searching |-> dedisp_ctrl_reason == SEARCH_ADMITTED);

  a_refused_event_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      dedisp_ctrl_refused_event |-> dedisp_ctrl_reason != SEARCH_ADMITTED
                                    && $changed(
      dedisp_ctrl_reason
  ));

  a_reason_cleared_at_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      restart_mark |=> dedisp_ctrl_reason == SEARCH_ADMITTED && !dedisp_ctrl_searching);

  a_status_changes_at_marks :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      {dedisp_ctrl_searching, dedisp_ctrl_reason}
  ) |-> $past(
      restart_mark || run_end_mark || verdict_taken
  ));

  a_reason_kept_at_run_end :
  assert property (@(posedge clk) disable iff (!rst_n) run_end_mark && !restart_mark |=> $stable(
      dedisp_ctrl_reason
  ));

  a_verdict_in_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict |-> run_open_q && !run_end_mark && !restart_mark);

  a_refused_event_after_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      dedisp_ctrl_refused_event |-> run_open_q && $past(
      verdict_taken && verdict_reason != SEARCH_ADMITTED
  ));

  // WALK DEADLINE
  // Record t's walk begins after its record_end beat and ends before the
  // close mark of record t + 1, where its time sample is merged.
  a_state_ready_for_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      value.valid && value.record_end && dedisp_ctrl_searching |-> state_ready);

  a_walk_before_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_mark && dedisp_ctrl_searching |-> !walk_pending && !(sample_active && !walks_complete));

  a_sample_before_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_mark && dedisp_ctrl_searching |-> !walk_pending && !sample_active);

  // RECORDS OF THE RUN
  // Counted from the beats alone. Beats up to 11 cycles after the restart
  // mark are the old run's, the run's records begin with its first
  // record_start beat after them, F_0 is on the first record_end beat after
  // that and F_t = F_0 + t.S. The walk of record t starts the cycle after
  // its record_end beat, with t_in = t up to the saturation and slot t mod 2.
  localparam int unsigned OLD_BEATS = 11;

  logic                  run_record_start;
  logic                  values_wait_q;  // restart mark seen, no record_start yet
  logic                  values_open_q;
  logic                  run_record_end;
  logic [          31:0] run_records_q;
  logic [SPECTRUM_W-1:0] first_spectrum_q;
  logic [          31:0] walk_record;
  logic [          15:0] walk_time;
  logic [SPECTRUM_W-1:0] walk_spectrum;
  logic                  walk_begin;
  logic                  sample_active_q;

  assign run_record_start = value.valid && value.record_start && run_open_q
                          && since_restart_q > 4'(OLD_BEATS);
  assign run_record_end = value.valid && value.record_end && (values_open_q || run_record_start);
  assign walk_begin = sample_active && !sample_active_q;
  assign walk_record = run_records_q - 1;
  assign walk_time = (walk_record > TIME_MAX) ? 16'(TIME_MAX) : walk_record[15:0];
  assign walk_spectrum = first_spectrum_q
                       + SPECTRUM_W'(walk_record) * SPECTRUM_W'(value.time_sum_m1 + 9'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_active_q <= 1'b0;
    end else begin
      sample_active_q <= sample_active;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      values_wait_q <= 1'b0;
      values_open_q <= 1'b0;
      run_records_q <= '0;
    end else if (restart_mark) begin
      values_wait_q <= 1'b1;
      values_open_q <= 1'b0;
      run_records_q <= '0;
    end else if (run_end_mark) begin
      values_wait_q <= 1'b0;
      values_open_q <= 1'b0;
      run_records_q <= '0;
    end else begin
      if (run_record_start) begin
        values_wait_q <= 1'b0;
        values_open_q <= 1'b1;
      end
      if (run_record_end) begin
        run_records_q <= run_records_q + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (run_record_end && run_records_q == '0) begin
      first_spectrum_q <= value.first_spectrum;
    end
  end

  a_no_store_before_record_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      request && dedisp_filterbank_overlay.write && dedisp_filterbank_overlay.address < store_end
      |-> !values_wait_q);

  a_walk_after_record_end :
  assert property (@(posedge clk) disable iff (!rst_n) walk_begin |-> $past(
      run_record_end
  ) && run_records_q != '0);

  a_walk_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_begin |-> sample_time == walk_time && sample_slot == walk_record[0]
                     && record_spectrum == walk_spectrum);

  // t_in rises by one per time sample of the run, then holds at 65,535
  logic        time_seen_q;
  logic [15:0] time_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_seen_q <= 1'b0;
    end else if (restart_mark || run_end_mark) begin
      time_seen_q <= 1'b0;
    end else if (walk_begin) begin
      time_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_begin) begin
      time_last_q <= sample_time;
    end
  end

  a_time_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_begin |-> sample_time == (!time_seen_q ? 16'd0
                                     : (time_last_q == 16'(TIME_MAX)) ? time_last_q
                                     : time_last_q + 16'd1));

  // WALK RULE
  // Every cycle of a time sample's walk is a channel step, a grant to the
  // search, a datapath access or one of the fixed cycles.
  logic [15:0] walk_idle_q;
  logic        walk_busy;
  logic [15:0] walk_fixed;

  assign walk_busy  = channel_step || (request && filterbank_dedisp_overlay.grant)
                    || filterbank_access;
  assign walk_fixed = 16'(GROUP_FIXED) * 16'(groups) + 16'(SAMPLE_FIXED);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_idle_q <= '0;
    end else if (!sample_active) begin
      walk_idle_q <= '0;
    end else if (!walk_busy && walk_idle_q != '1) begin
      walk_idle_q <= walk_idle_q + 1'b1;
    end
  end

  a_walk_idle_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) walk_idle_q <= walk_fixed);

  // QUEUED WRITES
  // A granted read never addresses a word that a search write still waits
  // for. The rings of the trials are disjoint, so one map of the words
  // read-modify-written in a time sample serves every lane.
  localparam int unsigned WORDS = POINTS / 16;
  localparam int unsigned WORD_W = LOG2_POINTS - 4;

  logic [ WORDS-1:0] rmw_open_q;  // read granted, write not yet
  logic [ WORDS-1:0] rmw_seen_q;  // read-modify-written in this time sample
  logic              read_meets_write;
  logic              rmw_again;

  // Requests stay below N/16, so the word index drops no set bit.
  logic [WORD_W-1:0] word;

  assign word = dedisp_filterbank_overlay.address[WORD_W-1:0];

  always_comb begin
    logic [OVERLAY_ADDR_W-1:0] address;
    address = dedisp_filterbank_overlay.address;
    read_meets_write = rmw_open_q[word] || (state_write && state_address == address)
                     || (boxcar_write && boxcar_address == address)
                     || (store_flush && store_flush_address == address)
                     || (store_count >= 2'd1 && store_head_address == address)
                     || (store_count >= 2'd2 && store_next_address == address);
    rmw_again = rmw_seen_q[word];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_open_q <= '0;
      rmw_seen_q <= '0;
    end else if (run_end_mark) begin
      rmw_open_q <= '0;
      rmw_seen_q <= '0;
    end else begin
      if (rmw_read_grant) begin
        rmw_open_q[word] <= 1'b1;
      end
      if (rmw_write_grant) begin
        rmw_open_q[word] <= 1'b0;
      end
      if (!sample_active) begin
        rmw_seen_q <= '0;
      end else if (rmw_read_grant) begin
        rmw_seen_q[word] <= 1'b1;
      end
    end
  end

  a_read_after_queued_write :
  assert property (@(posedge clk) disable iff (!rst_n) granted_read |-> !read_meets_write);

  a_rmw_once_per_sample :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_read_grant |-> !rmw_again);

  // CURVE PORT
  a_curve_alternate :
  assert property (@(posedge clk) disable iff (!rst_n) search_read |=> !search_read);

  a_curve_done_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      dedisp_ctrl_table_rsp.done |=> !dedisp_ctrl_table_rsp.done);

  a_curve_done_answers_own_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      dedisp_ctrl_table_rsp.done |-> table_req.valid && table_req.table_id == TABLE_SEARCH_CURVE
                                     && dedisp_ctrl_table_rsp.tag == table_req.tag);

  a_curve_error_with_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      dedisp_ctrl_table_rsp.error |-> dedisp_ctrl_table_rsp.done);

  localparam int unsigned ANSWER_BOUND = 8;  // latest done, cycles after the first request cycle

  logic curve_answer_at_bound;

  kfs_table_answer_checker #(
      .TABLE_ID    (TABLE_SEARCH_CURVE),
      .ANSWER_BOUND(ANSWER_BOUND)
  ) u_answer_checker (
      .clk            (clk),
      .rst_n          (rst_n),
      .table_req      (table_req),
      .table_rsp      (dedisp_ctrl_table_rsp),
      .answer_at_bound(curve_answer_at_bound)
  );

  // PUSHES
  // The selection pushes in the cycle after a merge or in the second cycle
  // after a run end.
  a_push_after_merge_or_run_end :
  assert property (@(posedge clk) disable iff (!rst_n) select_queue_push |-> $past(
      close_mark
  ) || $past(
      run_end_mark
  ));

  // At a run end only the step-4 push of a merge in E comes in E + 1, and
  // H goes out in E + 2 unless that push took it.
  a_push_once_at_run_end :
  assert property (@(posedge clk) disable iff (!rst_n) select_queue_push && $past(
      run_end_mark
  ) |-> !$past(
      select_queue_push
  ));

  a_held_pushed_at_run_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_end_mark && held_valid && !select_queue_push |=> select_queue_push);

  a_nothing_held_after_run_end :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      run_end_mark, 2
  ) && !run_end_mark |-> !held_valid);

  // CANDIDATE QUEUE
  // A level count and a shadow of the entries, kept from the queue's ports
  // alone. A pop and a push in one cycle act as the pop and then the push.
  logic              [LEVEL_W-1:0] level_q;
  logic              [        5:0] head_q;
  logic              [        5:0] tail_q;
  kfs_search_entry_t               shadow_q[QUEUE_DEPTH];
  logic                            pop;
  logic                            accept;
  logic                            pop_q;

  assign pop    = ctrl_dedisp_pop && level_q != '0;
  assign accept = select_queue_push && (level_q != LEVEL_W'(QUEUE_DEPTH) || pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      pop_q   <= 1'b0;
    end else begin
      level_q <= level_q + LEVEL_W'(accept) - LEVEL_W'(pop);
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      if (accept) begin
        tail_q <= tail_q + 1'b1;
      end
      pop_q <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      shadow_q[tail_q] <= select_queue_entry;
    end
  end

  a_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      dedisp_ctrl_level == level_q && dedisp_ctrl_level <= LEVEL_W'(QUEUE_DEPTH));

  a_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      dedisp_ctrl_head == ((level_q != '0) ? shadow_q[head_q] : '0));

  a_candidate_event :
  assert property (@(posedge clk) disable iff (!rst_n) dedisp_ctrl_candidate_event == accept);

  a_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      dedisp_ctrl_dropped_event == (select_queue_push && !accept));

  a_drop_with_full_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      dedisp_ctrl_dropped_event |-> level_q == LEVEL_W'(QUEUE_DEPTH) && !ctrl_dedisp_pop);

  // The queue proof assumes this, and APB gives it: a pop is the access cycle
  // of a read, and the next access has a setup cycle before it.
  a_pops_apart :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_dedisp_pop |=> !ctrl_dedisp_pop);

  a_empty_pop_keeps_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_dedisp_pop && level_q == '0 && !select_queue_push |=> dedisp_ctrl_level == '0);

  // COVER POINTS
  for (genvar reason = 0; reason < 8; reason++) begin : g_reason
    c_verdict :
    cover property (@(posedge clk) disable iff (!rst_n)
        verdict_taken && verdict_reason == kfs_search_reason_e'(reason));
  end

  c_admitted_decreasing :
  cover property (@(posedge clk) disable iff (!rst_n)
      dedisp_ctrl_searching && decreasing && close_mark);

  // A walk that ends within 64 cycles of its deadline
  logic [15:0] since_walk_q;
  logic        walk_ended_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_ended_q <= 1'b0;
      since_walk_q <= '0;
    end else if (sample_active && !walks_complete) begin
      walk_ended_q <= 1'b1;
      since_walk_q <= '0;
    end else if (close_mark || run_end_mark) begin
      walk_ended_q <= 1'b0;
    end else if (since_walk_q != '1) begin
      since_walk_q <= since_walk_q + 1'b1;
    end
  end

  c_walk_near_deadline :
  cover property (@(posedge clk) disable iff (!rst_n)
      close_mark && dedisp_ctrl_searching && walk_ended_q && since_walk_q < 16'(DEADLINE_NEAR));

  c_walk_request_withheld :
  cover property (@(posedge clk) disable iff (!rst_n)
      sample_active && !walks_complete && request && !filterbank_dedisp_overlay.grant);

  c_merge_replaces_held :
  cover property (@(posedge clk) disable iff (!rst_n) merge_replace);

  c_merge_adds_worse :
  cover property (@(posedge clk) disable iff (!rst_n) merge_worse);

  c_push_at_run_end :
  cover property (@(posedge clk) disable iff (!rst_n) select_queue_push && $past(run_end_mark));

  c_push_hold_zero :
  cover property (@(posedge clk) disable iff (!rst_n) select_queue_push && hold == '0);

  c_push_full_with_pop :
  cover property (@(posedge clk) disable iff (!rst_n)
      select_queue_push && ctrl_dedisp_pop && level_q == LEVEL_W'(QUEUE_DEPTH));

  c_push_full_without_pop :
  cover property (@(posedge clk) disable iff (!rst_n) dedisp_ctrl_dropped_event);

  c_pop_empty :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_dedisp_pop && level_q == '0);

  c_pops_consecutive :
  cover property (@(posedge clk) disable iff (!rst_n) pop && $past(pop_q));

  c_curve_read_during_walk :
  cover property (@(posedge clk) disable iff (!rst_n)
      dedisp_ctrl_table_rsp.done && !dedisp_ctrl_table_rsp.error && !table_req.write
      && sample_active);

  c_curve_write_refused_running :
  cover property (@(posedge clk) disable iff (!rst_n)
      dedisp_ctrl_table_rsp.done && dedisp_ctrl_table_rsp.error && table_req.write && run_open_q);

  c_curve_answer_at_bound :
  cover property (@(posedge clk) disable iff (!rst_n) curve_answer_at_bound);

  // Run ends in the middle of the work
  logic [RAM_READ_LATENCY-1:0] read_flight_q;
  logic                        admitting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_flight_q <= '0;
      admitting_q   <= 1'b0;
    end else begin
      read_flight_q <= {read_flight_q[RAM_READ_LATENCY-2:0], granted_read};
      if (admit_start) begin
        admitting_q <= 1'b1;
      end else if (verdict_taken || run_end_mark || restart_mark) begin
        admitting_q <= 1'b0;
      end
    end
  end

  c_run_end_during_walk :
  cover property (@(posedge clk) disable iff (!rst_n)
      run_end_mark && sample_active && !walks_complete);

  c_run_end_during_admission :
  cover property (@(posedge clk) disable iff (!rst_n) run_end_mark && admitting_q);

  c_run_end_read_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) run_end_mark && read_flight_q != '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule
