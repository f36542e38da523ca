// Transient search: connects the run control, curve, walk, port, boxcar, selection and queue.
module kfs_dedisp
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  kfs_cfg_t                  cfg,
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

  // RUN END MARK
  logic run_end_mark;

  assign run_end_mark = filterbank_dedisp_value.run_end;

  // RUN CONTROL
  logic                      fb_enable;
  logic               [ 2:0] channel_log2;
  logic               [ 7:0] time_sum_m1;
  logic               [12:0] curve_count;
  logic                      diode_enable;
  logic               [15:0] diode_period;
  logic               [15:0] diode_on;
  logic               [ 4:0] groups;
  logic               [ 3:0] widths;
  logic               [ 3:0] shift;
  logic               [ 7:0] hold;
  logic               [23:0] k0;
  logic               [15:0] dk;
  logic               [15:0] threshold;
  logic                      admit_start;
  logic                      verdict;
  kfs_search_reason_e        verdict_reason;
  logic                      state_ready;
  logic                      store_enable;
  logic                      run_record_end;
  logic                      merge;
  logic                      walk_start;
  logic               [ 3:0] walk_group;
  logic               [11:0] walk_time;
  logic                      sample_slot;
  logic                      walk_busy;
  logic                      walk_done;
  logic                      boxcar_start;
  logic               [ 3:0] boxcar_group;
  logic               [15:0] sample_time;
  logic                      boxcar_ready;
  logic                      boxcar_busy;
  logic                      select_busy;

  kfs_dedisp_run u_run (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cfg                      (cfg),
      .filterbank_dedisp_value  (filterbank_dedisp_value),
      .ctrl_dedisp_curve_count  (ctrl_dedisp_curve_count),
      .fb_enable                (fb_enable),
      .channel_log2             (channel_log2),
      .time_sum_m1              (time_sum_m1),
      .curve_count              (curve_count),
      .diode_enable             (diode_enable),
      .diode_period             (diode_period),
      .diode_on                 (diode_on),
      .groups                   (groups),
      .widths                   (widths),
      .shift                    (shift),
      .hold                     (hold),
      .k0                       (k0),
      .dk                       (dk),
      .threshold                (threshold),
      .admit_start              (admit_start),
      .verdict                  (verdict),
      .verdict_reason           (verdict_reason),
      .state_ready              (state_ready),
      .store_enable             (store_enable),
      .dedisp_ctrl_searching    (dedisp_ctrl_searching),
      .dedisp_ctrl_reason       (dedisp_ctrl_reason),
      .dedisp_ctrl_refused_event(dedisp_ctrl_refused_event),
      .run_record_end           (run_record_end),
      .merge                    (merge),
      .walk_start               (walk_start),
      .walk_group               (walk_group),
      .walk_time                (walk_time),
      .sample_slot              (sample_slot),
      .walk_busy                (walk_busy),
      .walk_done                (walk_done),
      .boxcar_start             (boxcar_start),
      .boxcar_group             (boxcar_group),
      .sample_time              (sample_time),
      .boxcar_ready             (boxcar_ready),
      .boxcar_busy              (boxcar_busy),
      .select_busy              (select_busy)
  );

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
      .admit_start     (admit_start),
      .admit_abandon   (run_end_mark),
      .fb_enable       (fb_enable),
      .channel_log2    (channel_log2),
      .time_sum_m1     (time_sum_m1),
      .curve_count     (curve_count),
      .diode_enable    (diode_enable),
      .diode_period    (diode_period),
      .diode_on        (diode_on),
      .groups          (groups),
      .widths          (widths),
      .k0              (k0),
      .dk              (dk),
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

  // WALK
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  logic                                  walk_channel_step;
  /* verilator lint_on UNUSEDSIGNAL */
  kfs_overlay_req_t                      walk_port_request;
  logic                                  port_walk_grant;
  logic                                  port_walk_rdata_valid;
  logic                                  port_walk_store_pending;
  logic             [OVERLAY_DATA_W-1:0] port_rdata;

  kfs_dedisp_walk #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_walk (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .channel_log2           (channel_log2),
      .decreasing             (decreasing),
      .search_k0              (k0),
      .search_dk              (dk),
      .run_end                (run_end_mark),
      .start                  (walk_start),
      .start_group            (walk_group),
      .start_time             (walk_time),
      .start_slot             (sample_slot),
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
      .widths             (widths),
      .shift              (shift),
      .threshold          (threshold),
      .state_base         (OVERLAY_ADDR_W'(state_first)),
      .run_end            (run_end_mark),
      .walk_boxcar_start  (boxcar_start),
      .walk_boxcar_group  (boxcar_group),
      .walk_boxcar_time   (sample_time),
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
      .hold               (hold),
      .time_sum_m1        (time_sum_m1),
      .record_end         (run_record_end),
      .first_spectrum     (filterbank_dedisp_value.first_spectrum),
      .merge              (merge),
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
