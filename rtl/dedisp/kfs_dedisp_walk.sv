// Dedispersion walk of one group of sixteen trials over one time sample.
module kfs_dedisp_walk
  import kfs_pkg::*;
#(
    parameter  int unsigned LOG2_POINTS  = LOG2_POINTS_DEFAULT,
    localparam int unsigned CURVE_WORD_W = LOG2_POINTS - 6
) (
    input logic clk,
    input logic rst_n,

    // RUN SETTINGS, stable from the verdict to the run end
    input logic [ 2:0] channel_log2,  // loaded c, 4 to 6
    input logic        decreasing,    // walk from o = V-1 downwards
    input logic [23:0] search_k0,
    input logic [15:0] search_dk,

    // GROUP HANDSHAKE
    input  logic        run_end,      // run_end mark, abandons the group
    input  logic        start,        // taken while busy is low
    input  logic [ 3:0] start_group,
    input  logic [11:0] start_time,   // t_in, saturating at 4,095
    input  logic        start_slot,   // value store slot, t_in mod 2
    output logic        busy,
    output logic        done,         // every write of the group has been granted

    // DELAY CURVE
    output logic                    walk_curve_read,
    output logic [CURVE_WORD_W-1:0] walk_curve_word,
    input  logic                    curve_walk_valid,  // data of the reads in order
    input  logic [            31:0] curve_walk_data,

    // OVERLAY PORT
    output kfs_overlay_req_t                      walk_port_request,
    input  logic                                  port_walk_grant,
    input  logic                                  port_walk_rdata_valid,
    input  logic             [OVERLAY_DATA_W-1:0] port_rdata,
    input  logic                                  port_walk_store_pending,

    // CHECKER VIEW
    output logic channel_step
);

  localparam int unsigned WORD_W = LOG2_POINTS - 4;
  localparam int unsigned TRIAL_LANES = 16;
  localparam int unsigned PRODUCT_W = 28;
  localparam int unsigned RUNS_W = 176;

  // SHARED SCHEDULING
  logic                                  advance;
  logic                                  flush;
  logic [TRIAL_LANES-1:0]                lane_load;
  logic [           11:0]                group_time;
  logic [            3:0][PRODUCT_W-1:0] coarse_s4;
  logic [            3:0][PRODUCT_W-1:0] fine_s4;
  logic                                  valid_s5;
  logic [            7:0]                value_s6;
  logic [TRIAL_LANES-1:0]                rmw_lane;
  logic                                  rmw_read_grant;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  logic                                  rmw_write_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TRIAL_LANES-1:0]                lane_leave;
  logic [TRIAL_LANES-1:0]                lane_cur_valid;
  logic [TRIAL_LANES-1:0]                lane_pending_valid;
  logic [TRIAL_LANES-1:0][   WORD_W-1:0] lane_pending_address;
  logic [TRIAL_LANES-1:0][   RUNS_W-1:0] lane_pending_runs;

  kfs_dedisp_walk_frame #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_frame (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .channel_log2           (channel_log2),
      .decreasing             (decreasing),
      .search_k0              (search_k0),
      .search_dk              (search_dk),
      .run_end                (run_end),
      .start                  (start),
      .start_group            (start_group),
      .start_time             (start_time),
      .start_slot             (start_slot),
      .busy                   (busy),
      .done                   (done),
      .walk_curve_read        (walk_curve_read),
      .walk_curve_word        (walk_curve_word),
      .curve_walk_valid       (curve_walk_valid),
      .curve_walk_data        (curve_walk_data),
      .walk_port_request      (walk_port_request),
      .port_walk_grant        (port_walk_grant),
      .port_walk_rdata_valid  (port_walk_rdata_valid),
      .port_rdata             (port_rdata),
      .port_walk_store_pending(port_walk_store_pending),
      .advance                (advance),
      .flush                  (flush),
      .lane_load              (lane_load),
      .group_time             (group_time),
      .coarse_s4              (coarse_s4),
      .fine_s4                (fine_s4),
      .valid_s5               (valid_s5),
      .value_s6               (value_s6),
      .rmw_lane               (rmw_lane),
      .rmw_read_grant         (rmw_read_grant),
      .lane_leave             (lane_leave),
      .lane_cur_valid         (lane_cur_valid),
      .lane_pending_valid     (lane_pending_valid),
      .lane_pending_address   (lane_pending_address),
      .lane_pending_runs      (lane_pending_runs),
      .channel_step           (channel_step),
      .rmw_write_grant        (rmw_write_grant)
  );

  // TRIAL LANES
  // Lane 4i + j adds coarse sum i and fine sum j, so it scales by 4i + j.
  for (genvar lane = 0; lane < TRIAL_LANES; lane++) begin : g_lane
    kfs_dedisp_walk_lane #(
        .LOG2_POINTS(LOG2_POINTS)
    ) u_lane (
        .clk             (clk),
        .rst_n           (rst_n),
        .run_end         (run_end),
        .advance         (advance),
        .flush           (flush),
        .load            (lane_load[lane]),
        .group_time      (group_time),
        .state_base      (port_rdata[WORD_W-1:0]),
        .state_ring_words(port_rdata[22:13]),
        .state_pointer   (port_rdata[35:23]),
        .state_m         (port_rdata[59:48]),
        .coarse_s4       (coarse_s4[lane/4]),
        .fine_s4         (fine_s4[lane%4]),
        .valid_s5        (valid_s5),
        .value_s6        (value_s6),
        .selected        (rmw_lane[lane]),
        .rmw_read_grant  (rmw_read_grant),
        .leave           (lane_leave[lane]),
        .cur_valid       (lane_cur_valid[lane]),
        .pending_valid   (lane_pending_valid[lane]),
        .pending_address (lane_pending_address[lane]),
        .pending_runs    (lane_pending_runs[lane])
    );
  end

endmodule
