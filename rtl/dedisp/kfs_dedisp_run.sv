// Run control of the transient search: settings, run state, time samples and group sequencing.
module kfs_dedisp_run
  import kfs_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the search_* and diode_* fields are used here
    input kfs_cfg_t             cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input kfs_fb_value_t        filterbank_dedisp_value,
    input logic          [12:0] ctrl_dedisp_curve_count,

    // Settings of the run
    output logic        fb_enable,
    output logic [ 2:0] channel_log2,
    output logic [ 7:0] time_sum_m1,
    output logic [12:0] curve_count,
    output logic        diode_enable,
    output logic [15:0] diode_period,
    output logic [15:0] diode_on,
    output logic [ 4:0] groups,        // G, 1 to 16
    output logic [ 3:0] widths,        // W, 1 to 8
    output logic [ 3:0] shift,
    output logic [ 7:0] hold,
    output logic [23:0] k0,
    output logic [15:0] dk,
    output logic [15:0] threshold,

    // Admission and status
    output logic               admit_start,
    input  logic               verdict,
    input  kfs_search_reason_e verdict_reason,
    input  logic               state_ready,
    output logic               store_enable,
    output logic               dedisp_ctrl_searching,
    output kfs_search_reason_e dedisp_ctrl_reason,
    output logic               dedisp_ctrl_refused_event,

    // Records and merges
    output logic run_record_end,
    output logic merge,

    // Group sequencing
    output logic        walk_start,
    output logic [ 3:0] walk_group,
    output logic [11:0] walk_time,
    output logic        sample_slot,
    input  logic        walk_busy,
    input  logic        walk_done,
    output logic        boxcar_start,
    output logic [ 3:0] boxcar_group,
    output logic [15:0] sample_time,
    input  logic        boxcar_ready,
    input  logic        boxcar_busy,
    input  logic        select_busy
);

  // SIZES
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
  // beat of that window is taken for the new run. The new run's first beat
  // comes 2C + 11 cycles after its restart frame_start at the earliest.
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
  logic [GROUP_COUNT_W-1:0] groups_q;
  logic [              3:0] widths_q;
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

  assign fb_enable    = fb_enable_q;
  assign channel_log2 = channel_log2_q;
  assign time_sum_m1  = time_sum_m1_q;
  assign curve_count  = curve_count_q;
  assign diode_enable = diode_enable_q;
  assign diode_period = diode_period_q;
  assign diode_on     = diode_on_q;
  assign groups       = groups_q;
  assign widths       = widths_q;
  assign shift        = shift_q;
  assign hold         = hold_q;
  assign k0           = k0_q;
  assign dk           = dk_q;
  assign threshold    = threshold_q;

  // RUN STATE AND STATUS
  // SEARCHING holds from the cycle after an admitting verdict up to the
  // run_end mark. REASON clears at a restart mark and otherwise holds after
  // the run ends.
  logic               run_q;
  logic               admit_start_q;  // cycle after the restart mark
  logic               searching_q;
  kfs_search_reason_e reason_q;
  logic               refused_event_q;
  logic               verdict_taken;
  logic               refusal;

  assign verdict_taken = verdict & run_q & ~run_end_mark & ~restart_mark;
  assign refusal = verdict_taken & (verdict_reason != SEARCH_ADMITTED);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q           <= 1'b0;
      admit_start_q   <= 1'b0;
      searching_q     <= 1'b0;
      reason_q        <= SEARCH_ADMITTED;
      refused_event_q <= 1'b0;
    end else begin
      admit_start_q   <= restart_mark & cfg.search_enable;
      refused_event_q <= refusal;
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

  assign admit_start = admit_start_q & ~run_end_mark;

  // Value-store writes run from the end of the old run's beats until a
  // refusal. The port itself checks the filterbank fields and the run marks.
  // A refusal stops them in its own cycle, so that no queued word is
  // requested after the verdict.
  assign store_enable = run_q & enable_q & (reason_q == SEARCH_ADMITTED) & ~refusal & beats_open;

  assign dedisp_ctrl_searching = searching_q;
  assign dedisp_ctrl_reason = reason_q;
  assign dedisp_ctrl_refused_event = refused_event_q;

  // TIME SAMPLES
  // Record t of the run is time sample t. Its walk takes the first group in
  // the cycle after the record_end beat and must end before the close mark of
  // record t + 1, where the selection merges its result. The run's records
  // begin with its first record_start beat after the old run's beats.
  logic              values_open_q;  // the run's first record_start beat has come
  logic              record_first;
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
  assign merge = close_mark & searching_q;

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

  assign sample_time = sample_time_q;
  assign sample_slot = sample_slot_q;
  assign walk_time = (sample_time_q > TIME_W'({WALK_TIME_W{1'b1}}))
                   ? '1 : WALK_TIME_W'(sample_time_q);

  // GROUP SEQUENCING
  // The walk takes the groups in order. The boxcar step of a group starts
  // once the group's walk writes are granted and may overlap the walk of the
  // next group. Counts run 0 to G.
  logic [GROUP_COUNT_W-1:0] walk_started_q;
  logic [GROUP_COUNT_W-1:0] walk_done_q;
  logic [GROUP_COUNT_W-1:0] boxcar_started_q;
  logic                     walk_take;
  logic                     boxcar_take;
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

  assign walk_group   = walk_started_q[3:0];
  assign boxcar_group = boxcar_started_q[3:0];

endmodule
