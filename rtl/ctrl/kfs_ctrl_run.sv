// Run state, armed commit and the committed parameter bank.
module kfs_ctrl_run
  import kfs_pkg::*;
#(
    parameter kfs_cfg_t CFG_RESET = '0
) (
    input logic clk,
    input logic rst_n,

    // Accepted host commands, one access cycle each
    input logic                      start_write,
    input logic                      start_pps_write,
    input logic                      stop_write,
    input logic                      arm_write,
    input logic     [SPECTRUM_W-1:0] commit_spectrum,
    input kfs_cfg_t                  shadow,
    input kfs_cfg_t                  shadow_next,
    input logic                      pps_accept,

    // Chain state
    input logic                      chain_busy,
    input logic                      ingress_running,
    input logic [    SPECTRUM_W-1:0] ingress_spectrum,
    input logic                      ingress_commit_taken,
    input logic [CONFIG_COUNT_W-1:0] ingress_config_count,
    input logic [CONFIG_COUNT_W-1:0] filterbank_config_count,

    // To the units
    output kfs_cfg_t                  cfg,
    output logic                      start,
    output logic                      stop,
    output logic                      commit_armed,
    output logic     [SPECTRUM_W-1:0] commit_armed_spectrum,

    // State and events
    output logic run_active,
    output logic start_pending,
    output logic pps_start_armed,
    output logic commit_pending,
    output logic commit_taken,
    output logic start_loading,
    output logic arm_blocked,
    output logic late_arm,
    output logic arm_refused,
    output logic commit_complete
);

  typedef enum logic [1:0] {
    RUN_IDLE,
    RUN_START_WAIT,
    RUN_PPS_WAIT,
    RUN_ACTIVE
  } run_state_e;

  run_state_e                      run_state_q;
  logic                            start_pulse_q;
  logic                            stop_pulse_q;
  logic                            chain_idle;
  logic                            chain_idle_q;
  logic                            pps_start_due;
  logic                            pps_start;
  logic                            start_now;
  kfs_cfg_t                        cfg_q;
  logic                            commit_armed_q;
  logic                            commit_pending_q;
  logic                            commit_taken_q;
  logic                            taken_delay_q;
  logic                            target_valid_q;
  logic       [CONFIG_COUNT_W-1:0] target_q;
  logic       [    SPECTRUM_W-1:0] armed_spectrum_q;
  logic                            late_arm_q;
  logic                            arm_late;
  logic                            arm_accept;
  logic                            take;
  logic                            cancel;
  logic                            start_loading_q;
  logic       [CONFIG_COUNT_W-1:0] start_ingress_count_q;
  logic       [CONFIG_COUNT_W-1:0] start_filterbank_count_q;
  logic                            start_loaded;

  assign chain_idle = ~chain_busy & ~ingress_running;

  // RUN STATE
  // A STOP write in the cycle of the accepted edge cancels the start
  assign pps_start_due = (run_state_q == RUN_PPS_WAIT) & pps_accept & chain_idle & chain_idle_q;
  assign pps_start = pps_start_due & ~stop_write;
  assign start_now = (start_write & chain_idle)
                   | ((run_state_q == RUN_START_WAIT) & chain_idle & ~stop_write);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_state_q   <= RUN_IDLE;
      start_pulse_q <= 1'b0;
      stop_pulse_q  <= 1'b0;
      chain_idle_q  <= 1'b1;
    end else begin
      start_pulse_q <= start_now;
      stop_pulse_q  <= stop_write;
      chain_idle_q  <= chain_idle;
      if (stop_write) begin
        run_state_q <= RUN_IDLE;
      end else if (start_now || pps_start) begin
        run_state_q <= RUN_ACTIVE;
      end else if (start_write) begin
        run_state_q <= RUN_START_WAIT;
      end else if (start_pps_write) begin
        run_state_q <= RUN_PPS_WAIT;
      end
    end
  end

  assign start           = start_pulse_q | pps_start;
  assign stop            = stop_pulse_q;
  assign run_active      = (run_state_q == RUN_ACTIVE);
  assign start_pending   = (run_state_q == RUN_START_WAIT);
  assign pps_start_armed = (run_state_q == RUN_PPS_WAIT);

  // COMMITTED BANK
  // Outside a run the bank follows the shadows, but only while the chain is
  // empty, because a stop soon after a start leaves frames of the new count in
  // flight that units have not loaded yet.
  logic cfg_track;

  assign cfg_track = ~run_active & chain_idle & ~start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= CFG_RESET;
    end else if (arm_accept) begin
      cfg_q <= shadow;
    end else if (cfg_track) begin
      cfg_q <= shadow_next;
    end
  end

  assign cfg = cfg_q;

  // START LOADING
  // Both counts are stable in the start cycle, because the chain is idle. The
  // flag clears when either has moved, not when it reaches the start's count:
  // a commit armed before the start and taken in the PFB warm-up gives the
  // first spectrum to reach the filterbank the count after the start's. A run
  // that ends before any of its spectra reaches the filterbank clears the
  // flag once the chain is idle.
  assign start_loaded = (filterbank_config_count != start_filterbank_count_q)
                      | (chain_idle & (ingress_config_count != start_ingress_count_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_loading_q          <= 1'b0;
      start_ingress_count_q    <= '0;
      start_filterbank_count_q <= '0;
    end else if (start) begin
      start_loading_q          <= 1'b1;
      start_ingress_count_q    <= ingress_config_count;
      start_filterbank_count_q <= filterbank_config_count;
    end else if (start_loading_q && start_loaded) begin
      start_loading_q <= 1'b0;
    end
  end

  assign start_loading = start_loading_q;

  // The STOP term of the PPS start is left out, because an ARM access carries
  // no STOP, and with it the refusal would loop through the STOP strobe.
  assign arm_blocked = start_loading_q | start_pulse_q | pps_start_due;

  // COMMIT
  assign arm_late = ingress_running & (ingress_spectrum > commit_spectrum);
  assign arm_accept = arm_write & ~arm_late;
  assign arm_refused = arm_write & arm_late;
  assign take = commit_armed_q & ingress_commit_taken;
  assign cancel = stop_write & commit_armed_q & ~ingress_commit_taken;
  assign commit_complete = commit_pending_q & commit_taken_q
                         & ((target_valid_q & (filterbank_config_count == target_q)) | chain_idle);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_armed_q   <= 1'b0;
      commit_pending_q <= 1'b0;
      commit_taken_q   <= 1'b0;
      taken_delay_q    <= 1'b0;
      target_valid_q   <= 1'b0;
      target_q         <= '0;
      armed_spectrum_q <= '0;
      late_arm_q       <= 1'b0;
    end else begin
      taken_delay_q <= take;
      if (arm_accept) begin
        commit_armed_q   <= 1'b1;
        commit_pending_q <= 1'b1;
        commit_taken_q   <= 1'b0;
        target_valid_q   <= 1'b0;
        armed_spectrum_q <= commit_spectrum;
        late_arm_q       <= 1'b0;
      end else begin
        if (arm_refused) begin
          late_arm_q <= 1'b1;
        end
        if (take) begin
          commit_armed_q <= 1'b0;
          commit_taken_q <= 1'b1;
        end
        if (cancel) begin
          commit_armed_q   <= 1'b0;
          commit_pending_q <= 1'b0;
        end
        // The count is sampled a cycle after the take, so it holds whether the
        // ingress updates it with the take or one cycle later
        if (taken_delay_q) begin
          target_q       <= ingress_config_count;
          target_valid_q <= 1'b1;
        end
        if (commit_complete) begin
          commit_pending_q <= 1'b0;
          commit_taken_q   <= 1'b0;
          target_valid_q   <= 1'b0;
        end
      end
    end
  end

  assign commit_armed          = commit_armed_q;
  assign commit_armed_spectrum = armed_spectrum_q;
  assign commit_pending        = commit_pending_q;
  assign commit_taken          = commit_taken_q;
  assign late_arm              = late_arm_q;

endmodule
