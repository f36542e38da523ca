// Transient search: run control, time samples and group sequencing around the search submodules.
module kfs_dedisp
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT
) (
    input  logic                      clk,
    input  logic                      rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the search_* and diode_* fields are used here
    input  kfs_cfg_t                  cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kfs_fb_value_t             filterbank_dedisp_value,
    output kfs_overlay_req_t          dedisp_filterbank_overlay,
    input  kfs_overlay_rsp_t          filterbank_dedisp_overlay,
    input  kfs_table_req_t            table_req,
    output kfs_table_rsp_t            dedisp_ctrl_table_rsp,
    input  logic                      ctrl_dedisp_stopped,
    input  logic               [12:0] ctrl_dedisp_curve_count,
    input  logic                      ctrl_dedisp_pop,
    output kfs_search_entry_t         dedisp_ctrl_head,
    output logic               [ 6:0] dedisp_ctrl_level,
    output logic                      dedisp_ctrl_candidate_event,
    output logic                      dedisp_ctrl_dropped_event,
    output logic                      dedisp_ctrl_refused_event,
    output logic                      dedisp_ctrl_searching,
    output kfs_search_reason_e        dedisp_ctrl_reason
);

  // SIZES
  localparam int unsigned CURVE_ADDR_W = LOG2_POINTS - 6;
  localparam int unsigned WORD_ADDR_W = LOG2_POINTS - 4;
  localparam int unsigned TIME_W = 16;  // t_in, saturating
  localparam int unsigned WALK_TIME_W = 12;
  localparam int unsigned GROUP_COUNT_W = 5;  // 0 to 16 groups

  // RUN MARKS
  /* verilator lint_off UNUSEDSIGNAL */  // the port takes the value beats
  kfs_fb_value_t value;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          restart_mark;
  logic          run_end_mark;
  logic          close_mark;
  logic          record_end;

  assign value        = filterbank_dedisp_value;
  assign restart_mark = value.restart;
  assign run_end_mark = value.run_end;
  assign close_mark   = value.close;
  assign record_end   = value.valid & value.record_end;

  // OLD RUN BEATS
  // The record that closed before a commit sends beats for 11 cycles after
  // the restart mark. With V = 8 its record_start beat is among them, so no
  // beat of that window is taken for the new run.
  localparam int unsigned OLD_BEATS = 11;

  logic [3:0] old_beats_q;
  logic       beats_open;  // the beats of this cycle may belong to the run

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_beats_q <= '0;
    end else if (restart_mark) begin
      old_beats_q <= 4'(OLD_BEATS);
    end else if (old_beats_q != '0) begin
      old_beats_q <= old_beats_q - 1'b1;
    end
  end

  assign beats_open = ~restart_mark & (old_beats_q == '0);

  // SETTINGS
  // Loaded in the cycle of the restart mark, which follows the filterbank's
  // own load by one cycle, so the filterbank fields of value already hold
  // the new run's settings.
  logic                     enable_q;
  logic [GROUP_COUNT_W-1:0] groups_q;  // G, 1 to 16
  logic [              3:0] widths_q;  // W, 1 to 8
  logic [              3:0] shift_q;
  logic [              7:0] hold_q;
  logic [             23:0] k0_q;
  logic [             15:0] dk_q;
  logic [             15:0] threshold_q;
  logic                     diode_enable_q;
  logic [             15:0] diode_period_q;
  logic [             15:0] diode_on_q;
  logic [             12:0] curve_count_q;
  logic                     fb_enable_q;
  logic [              2:0] channel_log2_q;
  logic [              7:0] time_sum_m1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else if (restart_mark) begin
      enable_q <= cfg.search_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (restart_mark) begin
      if (cfg.search_groups == '0) begin
        groups_q <= GROUP_COUNT_W'(1);
      end else if (cfg.search_groups > 5'd16) begin
        groups_q <= GROUP_COUNT_W'(16);
      end else begin
        groups_q <= cfg.search_groups;
      end
      if (cfg.search_widths == '0) begin
        widths_q <= 4'd1;
      end else if (cfg.search_widths > 4'd8) begin
        widths_q <= 4'd8;
      end else begin
        widths_q <= cfg.search_widths;
      end
      shift_q        <= cfg.search_shift;
      hold_q         <= cfg.search_hold;
      k0_q           <= cfg.search_k0;
      dk_q           <= cfg.search_dk;
      threshold_q    <= cfg.search_threshold;
      diode_enable_q <= cfg.diode_enable;
      diode_period_q <= cfg.diode_period;
      diode_on_q     <= cfg.diode_on;
      curve_count_q  <= ctrl_dedisp_curve_count;
      fb_enable_q    <= value.enable;
      channel_log2_q <= value.channel_log2;
      time_sum_m1_q  <= value.time_sum_m1;
    end
  end

  // RUN STATE AND STATUS
  // SEARCHING holds from the cycle after an admitting verdict up to the
  // run_end mark. REASON clears at a restart mark and otherwise holds after
  // the run ends.
  logic               run_q;
  logic               admit_start_q;  // cycle after the restart mark
  logic               searching_q;
  kfs_search_reason_e reason_q;
  logic               refused_event_q;
  logic               verdict;
  kfs_search_reason_e verdict_reason;
  logic               verdict_taken;
  logic               state_ready;
  logic               store_enable;

  assign verdict_taken = verdict & run_q & ~run_end_mark & ~restart_mark;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q           <= 1'b0;
      admit_start_q   <= 1'b0;
      searching_q     <= 1'b0;
      reason_q        <= SEARCH_ADMITTED;
      refused_event_q <= 1'b0;
    end else begin
      admit_start_q   <= restart_mark & cfg.search_enable;
      refused_event_q <= verdict_taken & (verdict_reason != SEARCH_ADMITTED);
      if (restart_mark) begin
        run_q       <= 1'b1;
        searching_q <= 1'b0;
        reason_q    <= SEARCH_ADMITTED;
      end else if (run_end_mark) begin
        run_q       <= 1'b0;
        searching_q <= 1'b0;
      end else if (verdict_taken) begin
        searching_q <= verdict_reason == SEARCH_ADMITTED;
        reason_q    <= verdict_reason;
      end
    end
  end

  // Value-store writes run from the end of the old run's beats until a
  // refusal. The port itself checks the filterbank fields and the run marks.
  assign store_enable = run_q & enable_q & (reason_q == SEARCH_ADMITTED) & beats_open;

  assign dedisp_ctrl_searching = searching_q;
  assign dedisp_ctrl_reason = reason_q;
  assign dedisp_ctrl_refused_event = refused_event_q;

  // CURVE AND ADMISSION
  logic                                  walk_curve_read;
  logic             [  CURVE_ADDR_W-1:0] walk_curve_word;
  logic                                  curve_walk_valid;
  logic             [              31:0] curve_walk_data;
  /* verilator lint_off UNUSEDSIGNAL */  // the walk and the port derive V and Q from c
  logic             [              12:0] channels;
  logic             [   WORD_ADDR_W-1:0] store_words;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [   WORD_ADDR_W-1:0] state_first;
  logic                                  decreasing;
  logic                                  state_write;
  logic             [   WORD_ADDR_W-1:0] state_address;
  logic             [OVERLAY_DATA_W-1:0] state_wdata;
  logic                                  port_admission_grant;
  kfs_overlay_req_t                      admission_port_request;

  kfs_dedisp_curve #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_curve (
      .clk             (clk),
      .rst_n           (rst_n),
      .table_req       (table_req),
      .table_rsp       (dedisp_ctrl_table_rsp),
      .stopped         (ctrl_dedisp_stopped),
      .walk_curve_read (walk_curve_read),
      .walk_curve_word (walk_curve_word),
      .curve_walk_valid(curve_walk_valid),
      .curve_walk_data (curve_walk_data),
      .admit_start     (admit_start_q & ~run_end_mark),
      .admit_abandon   (run_end_mark),
      .fb_enable       (fb_enable_q),
      .channel_log2    (channel_log2_q),
      .time_sum_m1     (time_sum_m1_q),
      .curve_count     (curve_count_q),
      .diode_enable    (diode_enable_q),
      .diode_period    (diode_period_q),
      .diode_on        (diode_on_q),
      .groups          (groups_q),
      .widths          (widths_q),
      .k0              (k0_q),
      .dk              (dk_q),
      .channels        (channels),
      .store_words     (store_words),
      .state_first     (state_first),
      .decreasing      (decreasing),
      .verdict         (verdict),
      .verdict_reason  (verdict_reason),
      .state_write     (state_write),
      .state_address   (state_address),
      .state_wdata     (state_wdata),
      .state_grant     (port_admission_grant),
      .state_ready     (state_ready)
  );

  always_comb begin
    admission_port_request         = '0;
    admission_port_request.valid   = state_write;
    admission_port_request.write   = 1'b1;
    admission_port_request.address = OVERLAY_ADDR_W'(state_address);
    admission_port_request.wdata   = state_wdata;
  end

  // TIME SAMPLES
  // Record t of the run is time sample t. Its walk takes the first group in
  // the cycle after the record_end beat and must end before the close mark of
  // record t + 1, where the selection merges its result. The run's records
  // begin with its first record_start beat after the old run's beats.
  logic              values_open_q;  // the run's first record_start beat has come
  logic              record_first;
  logic              run_record_end;  // record_end beat of a record of the run
  logic [TIME_W-1:0] records_q;  // records ended in the run, saturating
  logic              parity_q;  // records ended in the run, mod 2
  logic              record_walk;  // a record_end beat of a searched run
  logic              walk_pending_q;  // a record waits for the previous time sample
  logic [TIME_W-1:0] pending_time_q;
  logic              pending_slot_q;
  logic              sample_active_q;
  logic [TIME_W-1:0] sample_time_q;  // t_in
  logic              sample_slot_q;  // value store slot, t mod 2
  logic              sample_start;
  logic              sample_done;

  assign record_first = value.valid & value.record_start & beats_open;
  assign run_record_end = record_end & (values_open_q | record_first);
  assign record_walk = run_record_end & searching_q & state_ready;
  assign sample_start = (record_walk | walk_pending_q) & ~sample_active_q & ~run_end_mark
                      & ~restart_mark;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      values_open_q  <= 1'b0;
      records_q      <= '0;
      parity_q       <= 1'b0;
      walk_pending_q <= 1'b0;
    end else if (restart_mark || run_end_mark) begin
      values_open_q  <= 1'b0;
      records_q      <= '0;
      parity_q       <= 1'b0;
      walk_pending_q <= 1'b0;
    end else begin
      if (run_q && record_first) begin
        values_open_q <= 1'b1;
      end
      if (run_record_end) begin
        parity_q <= ~parity_q;
        if (records_q != '1) begin
          records_q <= records_q + 1'b1;
        end
      end
      if (sample_start) begin
        walk_pending_q <= 1'b0;
      end else if (record_walk) begin
        walk_pending_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (run_record_end) begin
      pending_time_q <= records_q;
      pending_slot_q <= parity_q;
    end
    if (sample_start) begin
      sample_time_q <= walk_pending_q ? pending_time_q : records_q;
      sample_slot_q <= walk_pending_q ? pending_slot_q : parity_q;
    end
  end

  // GROUP SEQUENCING
  // The walk takes the groups in order. The boxcar step of a group starts
  // once the group's walk writes are granted and may overlap the walk of the
  // next group. Counts run 0 to G.
  logic [GROUP_COUNT_W-1:0] walk_started_q;
  logic [GROUP_COUNT_W-1:0] walk_done_q;
  logic [GROUP_COUNT_W-1:0] boxcar_started_q;
  logic                     walk_start;
  logic                     walk_take;
  logic                     walk_busy;
  logic                     walk_done;
  logic                     boxcar_start;
  logic                     boxcar_take;
  logic                     boxcar_ready;
  logic                     boxcar_busy;
  logic                     select_busy;
  logic                     walks_complete;

  assign walk_start = sample_active_q & (walk_started_q != groups_q);
  assign walk_take = walk_start & ~walk_busy & ~run_end_mark;
  assign boxcar_start = sample_active_q & (boxcar_started_q != walk_done_q);
  assign boxcar_take = boxcar_start & boxcar_ready & ~run_end_mark;
  assign walks_complete = walk_done_q == groups_q;
  assign sample_done = sample_active_q & walks_complete & (boxcar_started_q == groups_q)
                     & ~boxcar_busy & ~select_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_active_q  <= 1'b0;
      walk_started_q   <= '0;
      walk_done_q      <= '0;
      boxcar_started_q <= '0;
    end else if (restart_mark || run_end_mark) begin
      sample_active_q  <= 1'b0;
      walk_started_q   <= '0;
      walk_done_q      <= '0;
      boxcar_started_q <= '0;
    end else if (sample_start) begin
      sample_active_q  <= 1'b1;
      walk_started_q   <= '0;
      walk_done_q      <= '0;
      boxcar_started_q <= '0;
    end else begin
      if (sample_done) begin
        sample_active_q <= 1'b0;
      end
      if (walk_take) begin
        walk_started_q <= walk_started_q + 1'b1;
      end
      if (walk_done) begin
        walk_done_q <= walk_done_q + 1'b1;
      end
      if (boxcar_take) begin
        boxcar_started_q <= boxcar_started_q + 1'b1;
      end
    end
  end

  // WALK
  logic             [   WALK_TIME_W-1:0] walk_time;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  logic                                  walk_channel_step;
  /* verilator lint_on UNUSEDSIGNAL */
  kfs_overlay_req_t                      walk_port_request;
  logic                                  port_walk_grant;
  logic                                  port_walk_rdata_valid;
  logic                                  port_walk_store_pending;
  logic             [OVERLAY_DATA_W-1:0] port_rdata;

  assign walk_time = (sample_time_q > TIME_W'({WALK_TIME_W{1'b1}}))
                   ? '1 : WALK_TIME_W'(sample_time_q);

  kfs_dedisp_walk #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_walk (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .channel_log2           (channel_log2_q),
      .decreasing             (decreasing),
      .search_k0              (k0_q),
      .search_dk              (dk_q),
      .run_end                (run_end_mark),
      .start                  (walk_start),
      .start_group            (walk_started_q[3:0]),
      .start_time             (walk_time),
      .start_slot             (sample_slot_q),
      .busy                   (walk_busy),
      .done                   (walk_done),
      .walk_curve_read        (walk_curve_read),
      .walk_curve_word        (walk_curve_word),
      .curve_walk_valid       (curve_walk_valid),
      .curve_walk_data        (curve_walk_data),
      .walk_port_request      (walk_port_request),
      .port_walk_grant        (port_walk_grant),
      .port_walk_rdata_valid  (port_walk_rdata_valid),
      .port_rdata             (port_rdata),
      .port_walk_store_pending(port_walk_store_pending),
      .channel_step           (walk_channel_step)
  );

  // BOXCAR AND SELECTION
  kfs_overlay_req_t                       boxcar_port_request;
  kfs_overlay_rsp_t                       port_boxcar_response;
  logic                                   port_boxcar_grant;
  logic                                   port_boxcar_rdata_valid;
  logic                                   boxcar_select_valid;
  logic                                   boxcar_select_pass;
  logic              [SEARCH_TRIAL_W-1:0] boxcar_select_trial;
  logic              [SEARCH_WIDTH_W-1:0] boxcar_select_width;
  logic              [SEARCH_SCORE_W-1:0] boxcar_select_score;
  logic              [SEARCH_SIGMA_W-1:0] boxcar_select_sigma;
  logic              [              11:0] boxcar_select_delay;
  logic                                   select_boxcar_ready;
  logic                                   select_queue_push;
  kfs_search_entry_t                      select_queue_entry;

  always_comb begin
    port_boxcar_response.grant       = port_boxcar_grant;
    port_boxcar_response.rdata_valid = port_boxcar_rdata_valid;
    port_boxcar_response.rdata       = port_rdata;
  end

  kfs_dedisp_boxcar u_boxcar (
      .clk                (clk),
      .rst_n              (rst_n),
      .widths             (widths_q),
      .shift              (shift_q),
      .threshold          (threshold_q),
      .state_base         (OVERLAY_ADDR_W'(state_first)),
      .run_end            (run_end_mark),
      .walk_boxcar_start  (boxcar_start),
      .walk_boxcar_group  (boxcar_started_q[3:0]),
      .walk_boxcar_time   (sample_time_q),
      .boxcar_walk_ready  (boxcar_ready),
      .boxcar_port_req    (boxcar_port_request),
      .port_boxcar_rsp    (port_boxcar_response),
      .boxcar_select_valid(boxcar_select_valid),
      .boxcar_select_pass (boxcar_select_pass),
      .boxcar_select_trial(boxcar_select_trial),
      .boxcar_select_width(boxcar_select_width),
      .boxcar_select_score(boxcar_select_score),
      .boxcar_select_sigma(boxcar_select_sigma),
      .boxcar_select_delay(boxcar_select_delay),
      .select_boxcar_ready(select_boxcar_ready),
      .boxcar_busy        (boxcar_busy)
  );

  kfs_dedisp_select u_select (
      .clk                (clk),
      .rst_n              (rst_n),
      .hold               (hold_q),
      .time_sum_m1        (time_sum_m1_q),
      .record_end         (run_record_end),
      .first_spectrum     (value.first_spectrum),
      .merge              (close_mark & searching_q),
      .run_end            (run_end_mark),
      .boxcar_select_valid(boxcar_select_valid),
      .boxcar_select_pass (boxcar_select_pass),
      .boxcar_select_trial(boxcar_select_trial),
      .boxcar_select_width(boxcar_select_width),
      .boxcar_select_score(boxcar_select_score),
      .boxcar_select_sigma(boxcar_select_sigma),
      .boxcar_select_delay(boxcar_select_delay),
      .select_boxcar_ready(select_boxcar_ready),
      .select_queue_push  (select_queue_push),
      .select_queue_entry (select_queue_entry),
      .select_busy        (select_busy)
  );

  // OVERLAY PORT
  kfs_dedisp_port #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_port (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .filterbank_dedisp_value  (filterbank_dedisp_value),
      .store_enable             (store_enable),
      .port_walk_store_pending  (port_walk_store_pending),
      .admission_port_request   (admission_port_request),
      .port_admission_grant     (port_admission_grant),
      .walk_port_request        (walk_port_request),
      .port_walk_grant          (port_walk_grant),
      .port_walk_rdata_valid    (port_walk_rdata_valid),
      .boxcar_port_request      (boxcar_port_request),
      .port_boxcar_grant        (port_boxcar_grant),
      .port_boxcar_rdata_valid  (port_boxcar_rdata_valid),
      .port_rdata               (port_rdata),
      .dedisp_filterbank_overlay(dedisp_filterbank_overlay),
      .filterbank_dedisp_overlay(filterbank_dedisp_overlay)
  );

  // CANDIDATE QUEUE
  kfs_dedisp_queue u_queue (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .select_queue_push          (select_queue_push),
      .select_queue_entry         (select_queue_entry),
      .ctrl_dedisp_pop            (ctrl_dedisp_pop),
      .dedisp_ctrl_head           (dedisp_ctrl_head),
      .dedisp_ctrl_level          (dedisp_ctrl_level),
      .dedisp_ctrl_candidate_event(dedisp_ctrl_candidate_event),
      .dedisp_ctrl_dropped_event  (dedisp_ctrl_dropped_event)
  );

endmodule
