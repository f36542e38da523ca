// Formal harness for the control unit's commit, shadow bank and APB progress.
module kfs_ctrl_formal
  import kfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB host
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [           3:0] apb_pstrb,
    input logic                  pps,

    // Chain
    input logic                      ingress_running,
    input logic [    SPECTRUM_W-1:0] ingress_spectrum,
    input logic                      ingress_commit_taken,
    input logic [CONFIG_COUNT_W-1:0] ingress_config_count,
    input logic [CONFIG_COUNT_W-1:0] filterbank_config_count,
    input logic                      chain_busy,

    // Table answers
    input kfs_table_rsp_t ingress_table_rsp,
    input kfs_table_rsp_t pfb_table_rsp,
    input kfs_table_rsp_t filterbank_table_rsp,
    input kfs_table_rsp_t dedisp_table_rsp,

    // Search status and queue, free because no property reads them
    input kfs_search_entry_t        dedisp_head,
    input logic               [6:0] dedisp_level,
    input logic                     dedisp_candidate_event,
    input logic                     dedisp_dropped_event,
    input logic                     dedisp_refused_event,
    input logic                     dedisp_searching,
    input kfs_search_reason_e       dedisp_reason
);

  localparam int unsigned WAIT_BOUND = 64;  // wait states of one APB access, the control timeout

  // DESIGN
  logic                                    apb_pready;
  logic                                    apb_pslverr;
  logic              [     APB_DATA_W-1:0] apb_prdata;
  logic                                    irq;
  kfs_cfg_t                                cfg;
  kfs_ingress_live_t                       live;
  kfs_ring_cfg_t     [          RINGS-1:0] ring;
  logic                                    start;
  logic                                    stop;
  logic                                    commit_armed;
  logic              [     SPECTRUM_W-1:0] commit_spectrum;
  logic              [    PPS_COUNT_W-1:0] pps_count;
  logic              [SAMPLE_OFFSET_W-1:0] sample_offset;
  kfs_table_req_t                          table_req;
  logic                                    dedisp_stopped;
  logic              [               12:0] dedisp_curve_count;
  logic                                    dedisp_pop;

  kfs_ctrl #(
      .LOG2_POINTS(10)
  ) u_ctrl (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .apb_psel                        (apb_psel),
      .apb_penable                     (apb_penable),
      .apb_pwrite                      (apb_pwrite),
      .apb_paddr                       (apb_paddr),
      .apb_pwdata                      (apb_pwdata),
      .apb_pstrb                       (apb_pstrb),
      .apb_pprot                       (3'd0),
      .apb_prdata                      (apb_prdata),
      .apb_pready                      (apb_pready),
      .apb_pslverr                     (apb_pslverr),
      .pps                             (pps),
      .irq                             (irq),
      .ctrl_units_cfg                  (cfg),
      .ctrl_ingress_live               (live),
      .ctrl_dma_ring                   (ring),
      .ctrl_ingress_start              (start),
      .ctrl_ingress_stop               (stop),
      .ctrl_ingress_commit_armed       (commit_armed),
      .ctrl_ingress_commit_spectrum    (commit_spectrum),
      .ctrl_ingress_pps_count          (pps_count),
      .ctrl_ingress_sample_offset      (sample_offset),
      .ctrl_units_table_req            (table_req),
      .ingress_ctrl_running            (ingress_running),
      .ingress_ctrl_spectrum           (ingress_spectrum),
      .ingress_ctrl_commit_taken       (ingress_commit_taken),
      .ingress_ctrl_config_count       (ingress_config_count),
      .ingress_ctrl_spectrum_event     (1'b0),
      .ingress_ctrl_zero_filled_event  (1'b0),
      .ingress_ctrl_overrange_event    (5'd0),
      .ingress_ctrl_pattern_error_event(1'b0),
      .ingress_ctrl_table_rsp          (ingress_table_rsp),
      .pfb_ctrl_table_rsp              (pfb_table_rsp),
      .filterbank_ctrl_table_rsp       (filterbank_table_rsp),
      .fft_ctrl_overflow               ('0),
      .fft_ctrl_spectrum_overflow      (1'b0),
      .stokes_ctrl_saturation_event    (1'b0),
      .sk_ctrl_flagged_event           (5'd0),
      .filterbank_ctrl_config_count    (filterbank_config_count),
      .dma_ctrl_head                   ('0),
      .dma_ctrl_irq                    ('0),
      .dma_ctrl_published_event        ('0),
      .dma_ctrl_dropped_event          ('0),
      .dma_ctrl_axi_error_event        (1'b0),
      .dma_ctrl_axi_halted             (1'b0),
      .chain_busy                      (chain_busy),
      .ctrl_dedisp_stopped             (dedisp_stopped),
      .ctrl_dedisp_curve_count         (dedisp_curve_count),
      .ctrl_dedisp_pop                 (dedisp_pop),
      .dedisp_ctrl_table_rsp           (dedisp_table_rsp),
      .dedisp_ctrl_head                (dedisp_head),
      .dedisp_ctrl_level               (dedisp_level),
      .dedisp_ctrl_candidate_event     (dedisp_candidate_event),
      .dedisp_ctrl_dropped_event       (dedisp_dropped_event),
      .dedisp_ctrl_refused_event       (dedisp_refused_event),
      .dedisp_ctrl_searching           (dedisp_searching),
      .dedisp_ctrl_reason              (dedisp_reason)
  );

  // Internal state that the properties name
  kfs_cfg_t shadow;
  logic     commit_pending;
  logic     commit_taken;
  logic     commit_complete;
  logic     arm_accept;
  logic     run_active;
  logic     start_loading;

  assign shadow          = u_ctrl.shadow_q;
  assign commit_pending  = u_ctrl.commit_pending;
  assign commit_taken    = u_ctrl.commit_taken;
  assign commit_complete = u_ctrl.commit_complete;
  assign arm_accept      = u_ctrl.u_run.arm_accept;
  assign run_active      = u_ctrl.run_active;
  assign start_loading   = u_ctrl.start_loading;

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

  // APB HOST
  logic                  access;
  logic                  shadow_address;
  logic                  table_data_address;
  logic                  setup_q;
  logic                  waiting_q;
  logic                  completed_q;
  logic                  pwrite_q;
  logic [APB_ADDR_W-1:0] paddr_q;
  logic [APB_DATA_W-1:0] pwdata_q;
  logic [           3:0] pstrb_q;

  assign access = apb_psel && apb_penable;
  assign shadow_address = (apb_paddr >= 16'h0100) && (apb_paddr <= 16'h0144) && (apb_paddr[1:0] == 2'b00);
  assign table_data_address = (apb_paddr[15:5] == 11'h030) && apb_paddr[2]
                            && !(apb_pwrite && (apb_pstrb != 4'hF));

  always_ff @(posedge clk) begin
    setup_q     <= apb_psel && !apb_penable;
    waiting_q   <= access && !apb_pready;
    completed_q <= access && apb_pready;
    pwrite_q    <= apb_pwrite;
    paddr_q     <= apb_paddr;
    pwdata_q    <= apb_pwdata;
    pstrb_q     <= apb_pstrb;
  end

  always_comb begin
    if (apb_penable) begin
      assume (apb_psel);
      assume (!first_cycle && (setup_q || waiting_q));
    end
    if (!first_cycle && (setup_q || waiting_q)) begin
      assume (access);
      assume (apb_pwrite == pwrite_q);
      assume (apb_paddr == paddr_q);
      assume (apb_pwdata == pwdata_q);
      assume (apb_pstrb == pstrb_q);
    end
    if (!first_cycle && completed_q) begin
      assume (!apb_penable);
    end
  end

  // TABLE UNITS
  // A unit answers only the request addressed to it, late or never.
  logic answer;

  always_comb begin
    unique case (table_req.table_id)
      TABLE_PFB_COEF:     answer = pfb_table_rsp.done;
      TABLE_FB_GAIN:      answer = filterbank_table_rsp.done;
      TABLE_HISTOGRAM:    answer = ingress_table_rsp.done;
      TABLE_SEARCH_CURVE: answer = dedisp_table_rsp.done;
    endcase
  end

  always_comb begin
    assume (!pfb_table_rsp.done || (table_req.valid && (table_req.table_id == TABLE_PFB_COEF)));
    assume (!filterbank_table_rsp.done || (table_req.valid && (table_req.table_id == TABLE_FB_GAIN)));
    assume (!ingress_table_rsp.done || (table_req.valid && (table_req.table_id == TABLE_HISTOGRAM)));
    assume (!dedisp_table_rsp.done || (table_req.valid && (table_req.table_id == TABLE_SEARCH_CURVE)));
  end

  // OBSERVERS
  logic rst_q;
  logic chain_idle;
  logic bank_tracks;
  logic take;
  logic cancel;
  kfs_cfg_t cfg_q;
  kfs_cfg_t shadow_q;
  logic [SPECTRUM_W-1:0] commit_spectrum_q;
  logic ingress_running_q;
  logic arm_accept_q;
  logic bank_tracks_q;
  logic commit_pending_q;
  logic commit_taken_q;
  logic commit_complete_q;
  logic take_q;
  logic take_seen;  // a take since the last accepted arm
  logic done_seen;  // a completion since the last accepted arm
  logic [1:0] open_commits;  // accepted arms not yet completed, cancels seen a cycle late
  logic [7:0] wait_count;  // wait states since the reset released
  logic target_valid;  // count of the taken commit known
  logic [CONFIG_COUNT_W-1:0] target;
  logic completion_due;
  logic start_q;
  logic start_loading_q;
  logic loading_expected;  // START_LOADING as the rule gives it
  logic [CONFIG_COUNT_W-1:0] start_ingress_count;  // counts in the start cycle
  logic [CONFIG_COUNT_W-1:0] start_filterbank_count;
  logic arm_access;

  assign chain_idle  = !chain_busy && !ingress_running;
  assign bank_tracks = !run_active && chain_idle && !start;
  assign take        = commit_armed && ingress_commit_taken;
  assign cancel      = commit_pending_q && !commit_pending && !commit_complete_q;

  always_ff @(posedge clk) begin
    rst_q             <= rst_n;
    cfg_q             <= cfg;
    shadow_q          <= shadow;
    commit_spectrum_q <= commit_spectrum;
    ingress_running_q <= ingress_running;
    arm_accept_q      <= arm_accept;
    bank_tracks_q     <= bank_tracks;
    commit_pending_q  <= commit_pending;
    commit_taken_q    <= commit_taken;
    commit_complete_q <= commit_complete;
    take_q            <= take;
    start_q           <= start;
    start_loading_q   <= start_loading;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loading_expected <= 1'b0;
    end else if (start) begin
      loading_expected       <= 1'b1;
      start_ingress_count    <= ingress_config_count;
      start_filterbank_count <= filterbank_config_count;
    end else if ((filterbank_config_count != start_filterbank_count)
                 || (chain_idle && (ingress_config_count != start_ingress_count))) begin
      loading_expected <= 1'b0;
    end
  end

  assign arm_access = access && apb_pwrite && (apb_paddr == 16'h0008) && (apb_pwdata[3:0] == 4'h8);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_seen    <= 1'b0;
      done_seen    <= 1'b0;
      open_commits <= '0;
    end else begin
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
      open_commits <= open_commits + 2'(arm_accept) - 2'(commit_complete) - 2'(cancel);
    end
  end

  // The new count is read one cycle after the take.
  always_ff @(posedge clk) begin
    if (!rst_n || commit_complete || arm_accept) begin
      target_valid <= 1'b0;
    end else if (take_q) begin
      target_valid <= 1'b1;
      target       <= ingress_config_count;
    end
  end

  assign completion_due = commit_taken
                        && ((target_valid && (filterbank_config_count == target)) || chain_idle);

  always_ff @(posedge clk) begin
    if (!rst_n || !rst_q || !access || apb_pready) begin
      wait_count <= '0;
    end else begin
      wait_count <= wait_count + 8'd1;
    end
  end

  // PROPERTIES
  // Every check that compares with the cycle before needs the reset released in both cycles.
  logic settled;

  assign settled = !first_cycle && rst_n && rst_q;

  always_ff @(posedge clk) begin
    // Reset and progress
    reset_holds_pready : assert (rst_n || !apb_pready);
    if (!first_cycle) begin
      release_holds_pready : assert (rst_q || !apb_pready);
    end
    if (settled) begin
      register_access_no_wait : assert (!access || table_data_address || apb_pready);
      misaligned_refused :
      assert (!(access && apb_pready && (apb_paddr[1:0] != 2'b00)) || apb_pslverr);
    end
    if (rst_n) begin
      access_bounded : assert (!access || apb_pready || (wait_count <= 8'(WAIT_BOUND)));
    end
    if (settled) begin
      timeout_matches_design : assert (WAIT_BOUND == u_ctrl.TABLE_TIMEOUT);
    end

    // Committed bank
    if (rst_n) begin
      bank_matches_shadow : assert (!commit_pending || (cfg == shadow));
    end
    if (settled) begin
      bank_held_while_pending : assert (!commit_pending_q || (cfg == cfg_q));
      bank_held_while_running : assert (!ingress_running_q || arm_accept_q || (cfg == cfg_q));
      bank_changes_at_arm_or_idle : assert ((cfg == cfg_q) || arm_accept_q || bank_tracks_q);
      bank_follows_shadow_idle : assert (!bank_tracks_q || (cfg == shadow));
      bank_loaded_at_arm : assert (!arm_accept_q || (cfg == shadow_q));
    end

    // Start loading
    if (rst_n && !first_cycle) begin
      loading_rule : assert (start_loading == loading_expected);
      arm_never_while_loading : assert (!arm_accept || (!start && !start_loading));
      arm_refused_while_loading :
      assert (!(arm_access && apb_pready && (start || start_loading)) || apb_pslverr);
      status_shows_loading :
      assert (!(access && apb_pready && !apb_pwrite && (apb_paddr == 16'h000C))
              || (apb_prdata[11] == start_loading));
    end
    if (settled) begin
      bank_held_in_start_cycle : assert (!start_q || (cfg == cfg_q));
      bank_held_while_loading : assert (!start_loading_q || bank_tracks_q || (cfg == cfg_q));
    end

    // Shadow writes
    if (rst_n) begin
      shadow_write_refused :
      assert (!(access && apb_pready && apb_pwrite && commit_pending && shadow_address) || apb_pslverr);
    end
    if (settled) begin
      shadow_held_while_pending : assert (!commit_pending_q || (shadow == shadow_q));
      armed_spectrum_held : assert (!commit_pending_q || (commit_spectrum == commit_spectrum_q));
    end

    // Armed, taken, cancelled
    if (rst_n) begin
      armed_only_pending : assert (!commit_armed || commit_pending);
      taken_only_pending : assert (!commit_taken || commit_pending);
      armed_or_taken : assert (!(commit_armed && commit_taken));
    end
    if (settled) begin
      take_ends_arming : assert (!take_q || (!commit_armed && commit_taken && commit_pending));
      taken_not_cancelled :
      assert (!commit_taken_q || commit_complete_q || (commit_pending && commit_taken));
      cancel_untaken : assert (!cancel || (!commit_taken_q && !take_q && stop));
    end

    // Ordering and count
    if (rst_n) begin
      completion_rule : assert (commit_complete == completion_due);
      done_after_take : assert (!commit_complete || take_seen);
      done_once_per_arm : assert (!commit_complete || !done_seen);
      arm_one_at_a_time : assert (!arm_accept || !commit_pending);
      open_commit_count : assert ((open_commits - 2'(cancel)) == 2'(commit_pending));
    end
  end

  // REACHABILITY
  always_ff @(posedge clk) begin
    if (settled) begin
      cover (commit_complete && ingress_running);
      cover (commit_complete && !ingress_running);
      cover (cancel);
      cover (take && u_ctrl.stop_write);
      cover (access && apb_pready && table_data_address && !apb_pslverr);
      cover (access && apb_pready && apb_pwrite && shadow_address && apb_pslverr);
      cover (wait_count == 8'(WAIT_BOUND + 1) && apb_pready && apb_pslverr);
      cover ((cfg != cfg_q) && bank_tracks_q);
      cover (arm_access && apb_pready && apb_pslverr && start);
      cover (start_loading_q && !start_loading && !chain_idle);
      cover (start_loading_q && !start_loading && chain_idle);
    end
  end

endmodule
