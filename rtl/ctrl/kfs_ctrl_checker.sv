// Protocol and commit assertions for kfs_ctrl, bound from the testbench.
module kfs_ctrl_checker
  import kfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic                  apb_pready,
    input logic                  apb_pslverr,

    // Commit and run state
    input logic     commit_armed,
    input logic     commit_pending,
    input logic     commit_taken,
    input logic     arm_accept,
    input logic     run_active,
    input kfs_cfg_t shadow,
    input kfs_cfg_t cfg,
    input logic     start,
    input logic     stop,

    // Table port
    input kfs_table_req_t table_req,
    input logic           table_answer  // done of the addressed unit
);

  // RESET
  // Checked without a disable, because the point is the reset cycles themselves.
  a_pready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready);

  a_pready_low_after_release :
  assert property (@(posedge clk) !$past(rst_n) |-> !apb_pready);

  // APB SEQUENCE
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && !apb_penable |=> apb_psel && apb_penable);

  a_stable_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && !apb_pready |=> apb_psel && apb_penable && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ));

  a_error_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_psel && apb_penable && apb_pready);

  // COMMIT
  a_armed_means_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_armed |-> commit_pending);

  a_armed_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit_armed && commit_taken));

  a_shadow_frozen_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_pending |=> shadow == $past(shadow));

  a_cfg_frozen_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) run_active && !arm_accept |=> cfg == $past(
      cfg
  ));

  a_arm_needs_no_pending :
  assert property (@(posedge clk) disable iff (!rst_n) arm_accept |-> !commit_pending);

  // PORTS BY UPWARD REFERENCE
  // The testbench bind connects only the ports above, so the twins of the
  // formal properties reach the rest of the bound kfs_ctrl by name.
  logic                      ingress_running;
  logic                      chain_idle;
  logic                      take;
  logic                      commit_complete;
  logic [CONFIG_COUNT_W-1:0] ingress_config_count;
  logic [CONFIG_COUNT_W-1:0] filterbank_config_count;
  logic [    SPECTRUM_W-1:0] commit_spectrum;
  logic [               3:0] apb_pstrb;
  logic                      table_expired;
  logic                      table_answer_current;  // answer with the tag of the request
  logic                      start_loading;
  logic                      status_start_loading;  // STATUS bit 11 as read
  logic                      run_busy;
  logic                      dedisp_stopped;
  logic                      dedisp_pop;
  logic [              12:0] curve_count;

  assign ingress_running         = kfs_ctrl.ingress_ctrl_running;
  assign chain_idle              = !kfs_ctrl.chain_busy && !kfs_ctrl.ingress_ctrl_running;
  assign take                    = commit_armed && kfs_ctrl.ingress_ctrl_commit_taken;
  assign commit_complete         = kfs_ctrl.commit_complete;
  assign ingress_config_count    = kfs_ctrl.ingress_ctrl_config_count;
  assign filterbank_config_count = kfs_ctrl.filterbank_ctrl_config_count;
  assign commit_spectrum         = kfs_ctrl.ctrl_ingress_commit_spectrum;
  assign apb_pstrb               = kfs_ctrl.apb_pstrb;
  assign table_expired           = kfs_ctrl.u_table.expired;
  assign table_answer_current    = table_answer && (kfs_ctrl.u_table.response.tag == table_req.tag);
  assign start_loading           = kfs_ctrl.start_loading;
  assign status_start_loading    = kfs_ctrl.apb_prdata[11];
  assign run_busy                = run_active || kfs_ctrl.start_pending || kfs_ctrl.pps_start_armed;
  assign dedisp_stopped          = kfs_ctrl.ctrl_dedisp_stopped;
  assign dedisp_pop              = kfs_ctrl.ctrl_dedisp_pop;
  assign curve_count             = kfs_ctrl.ctrl_dedisp_curve_count;

  // DECODE AND TRACKING
  logic                      access;
  logic                      shadow_address;
  logic                      table_data_address;
  logic                      bank_tracks;
  logic                      released;  // reset released before this cycle
  logic                      take_seen;  // a take since the last accepted arm
  logic                      done_seen;  // a completion since the last accepted arm
  logic                      take_delay;
  logic                      pending_before;
  logic                      complete_before;
  logic                      cancel;  // pending fell in the cycle before without a completion
  logic [               1:0] open_commits;  // accepted arms not yet completed, cancels a cycle late
  logic                      target_valid;
  logic [CONFIG_COUNT_W-1:0] target;
  logic [               7:0] wait_count;  // wait states of the current access since release
  logic                      arm_access;
  logic [CONFIG_COUNT_W-1:0] start_ingress_count;  // counts in the start cycle
  logic [CONFIG_COUNT_W-1:0] start_filterbank_count;
  logic                      start_loaded;

  assign access = apb_psel && apb_penable;
  assign shadow_address = (apb_paddr >= 16'h0100) && (apb_paddr <= 16'h0144) && (apb_paddr[1:0] == 2'b00);
  assign table_data_address = (apb_paddr[15:5] == 11'h030) && apb_paddr[2]
                            && !(apb_pwrite && (apb_pstrb != 4'hF));
  assign bank_tracks = !run_active && chain_idle && !start;
  assign cancel = pending_before && !commit_pending && !complete_before;
  assign arm_access = access && apb_pwrite && (apb_paddr == 16'h0008) && (apb_pwdata[3:0] == 4'h8);
  assign start_loaded = (filterbank_config_count != start_filterbank_count)
                      || (chain_idle && (ingress_config_count != start_ingress_count));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released               <= 1'b0;
      take_seen              <= 1'b0;
      done_seen              <= 1'b0;
      take_delay             <= 1'b0;
      pending_before         <= 1'b0;
      complete_before        <= 1'b0;
      open_commits           <= '0;
      target_valid           <= 1'b0;
      target                 <= '0;
      wait_count             <= '0;
      start_ingress_count    <= '0;
      start_filterbank_count <= '0;
    end else begin
      if (start) begin
        start_ingress_count    <= ingress_config_count;
        start_filterbank_count <= filterbank_config_count;
      end
      released        <= 1'b1;
      wait_count      <= (access && released && !apb_pready) ? wait_count + 8'd1 : 8'd0;
      take_delay      <= take;
      pending_before  <= commit_pending;
      complete_before <= commit_complete;
      open_commits    <= open_commits + 2'(arm_accept) - 2'(commit_complete) - 2'(cancel);
      if (arm_accept) begin
        take_seen <= 1'b0;
        done_seen <= 1'b0;
      end else begin
        if (take) begin
          take_seen <= 1'b1;
        end
        if (commit_complete) begin
          done_seen <= 1'b1;
        end
      end
      if (commit_complete || arm_accept) begin
        target_valid <= 1'b0;
      end else if (take_delay) begin
        target_valid <= 1'b1;
        target       <= ingress_config_count;
      end
    end
  end

  // FORMAL TWINS: PROGRESS
  a_register_access_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && released && !table_data_address |-> apb_pready);

  a_misaligned_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && apb_pready && (apb_paddr[1:0] != 2'b00) |-> apb_pslverr);

  a_table_request_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && !apb_pready && released |=> table_req.valid || apb_pready);

  a_answer_completes :
  assert property (@(posedge clk) disable iff (!rst_n) table_req.valid && table_answer_current |=> apb_pready);

  a_table_access_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && released && !apb_pready |-> wait_count <= 8'(kfs_ctrl.TABLE_TIMEOUT));

  a_timeout_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
    table_expired && !table_answer_current |=> apb_pready && apb_pslverr);

  // FORMAL TWINS: COMMITTED BANK
  a_bank_matches_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) commit_pending |-> cfg == shadow);

  a_cfg_frozen_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_pending |=> $stable(cfg));

  a_cfg_frozen_while_ingress_runs :
  assert property (@(posedge clk) disable iff (!rst_n) ingress_running && !arm_accept |=> $stable(
      cfg
  ));

  a_cfg_changes_at_arm_or_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !arm_accept && !bank_tracks |=> $stable(
      cfg
  ));

  a_cfg_follows_shadow_idle :
  assert property (@(posedge clk) disable iff (!rst_n) bank_tracks |=> cfg == shadow);

  a_cfg_loaded_at_arm :
  assert property (@(posedge clk) disable iff (!rst_n) arm_accept |=> cfg == $past(shadow));

  // FORMAL TWINS: SHADOWS
  a_shadow_write_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && apb_pready && apb_pwrite && commit_pending && shadow_address |-> apb_pslverr);

  a_armed_spectrum_held :
  assert property (@(posedge clk) disable iff (!rst_n) commit_pending |=> $stable(commit_spectrum));

  // FORMAL TWINS: TAKE, CANCEL, COMPLETION
  a_taken_means_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_taken |-> commit_pending);

  a_take_ends_arming :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> !commit_armed && commit_taken && commit_pending);

  a_taken_not_cancelled :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_pending && !commit_complete && (commit_taken || take) |=> commit_pending && commit_taken);

  a_cancel_needs_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_pending && !commit_complete |=> commit_pending || stop);

  a_completion_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_complete == (commit_taken
                        && ((target_valid && (filterbank_config_count == target)) || chain_idle)));

  a_done_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) commit_complete |-> take_seen);

  a_done_once_per_arm :
  assert property (@(posedge clk) disable iff (!rst_n) commit_complete |-> !done_seen);

  a_open_commit_count :
  assert property (@(posedge clk) disable iff (!rst_n) (open_commits - 2'(cancel)) == 2'(commit_pending));

  // START LOADING
  a_start_loading_in_reset :
  assert property (@(posedge clk) !rst_n |-> !start_loading);

  a_start_sets_loading :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> start_loading);

  a_loading_clears_when_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_loading && !start && start_loaded |=> !start_loading);

  a_loading_held_until_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) start_loading && !start_loaded |=> start_loading);

  a_loading_needs_start :
  assert property (@(posedge clk) disable iff (!rst_n) !start_loading && !start |=> !start_loading);

  a_cfg_held_in_start_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> $stable(cfg));

  // Only an idle chain lets the bank follow the shadows, and then no unit can load it
  a_cfg_held_while_loading :
  assert property (@(posedge clk) disable iff (!rst_n) start_loading && !bank_tracks |=> $stable(
      cfg
  ));

  a_no_arm_while_loading :
  assert property (@(posedge clk) disable iff (!rst_n) arm_accept |-> !start && !start_loading);

  a_arm_refused_while_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
    arm_access && apb_pready && (start || start_loading) |-> apb_pslverr);

  a_status_shows_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && apb_pready && !apb_pwrite && (apb_paddr == 16'h000C) |-> status_start_loading == start_loading);

  // RUN PULSES
  a_start_single :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> !start);

  a_stop_single :
  assert property (@(posedge clk) disable iff (!rst_n) stop |=> !stop);

  a_start_stop_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(start && stop));

  // TABLE PORT
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    table_req.valid && !table_answer_current && !table_expired |=> table_req.valid && $stable(
      table_req
  ));

  a_request_drops_after_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    table_req.valid && (table_answer_current || table_expired) |=> !table_req.valid);

  // An answer with another tag is late, from an access that has timed out,
  // and must leave the current access waiting.
  a_stale_answer_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
    table_req.valid && table_answer && !table_answer_current && !table_expired |=> !apb_pready);

  // TRANSIENT SEARCH
  logic stopped_idle;
  logic curve_count_write;
  logic candidate_read;

  assign stopped_idle = !run_busy && chain_idle;
  assign curve_count_write = access && apb_pready && apb_pwrite && (apb_paddr == 16'h0704);
  assign candidate_read = access && apb_pready && !apb_pwrite && (apb_paddr == 16'h071C);

  a_stopped_is_last_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) released |-> dedisp_stopped == $past(
      stopped_idle
  ));

  a_curve_count_refused_unless_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
    curve_count_write && !stopped_idle |-> apb_pslverr);

  a_curve_count_changes_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(curve_count_write && !apb_pslverr) |=> $stable(
      curve_count
  ));

  a_pop_is_data3_read :
  assert property (@(posedge clk) disable iff (!rst_n) dedisp_pop == candidate_read);

  // A pop is an access cycle, and the next access needs a setup cycle first
  a_pops_apart :
  assert property (@(posedge clk) disable iff (!rst_n) dedisp_pop |=> !dedisp_pop);

  a_tag_per_access :
  assert property (@(posedge clk) disable iff (!rst_n) table_req.valid && !$past(
      table_req.valid
  ) |-> table_req.tag == $past(
      table_req.tag
  ) + 1'b1);

  // SETUP TIMING
  // Registers read at setup must not change before the access completes, the
  // STOP and PPS_PERIOD strobes taken from the setup must meet a completing
  // access, and the successor register of the PPS count must stay one above it.
  a_command_cycle_is_access :
  assert property (@(posedge clk) disable iff (!rst_n) kfs_ctrl.command_cycle |-> access);

  a_setup_command_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
    kfs_ctrl.stop_write || kfs_ctrl.pps_period_write |-> access && apb_pready && !apb_pslverr);

  a_setup_read_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && apb_pready |-> kfs_ctrl.held_data_q == kfs_ctrl.setup_data
                           && kfs_ctrl.read_select_q == kfs_ctrl.setup_select);

  a_pps_count_successor :
  assert property (@(posedge clk) disable iff (!rst_n)
    kfs_ctrl.u_pps.pps_count_next_q == kfs_ctrl.u_pps.pps_count_q + 1'b1);

endmodule
