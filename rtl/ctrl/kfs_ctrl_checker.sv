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
    table_req.valid && !table_answer |=> table_req.valid && $stable(
      table_req
  ));

  a_request_drops_after_answer :
  assert property (@(posedge clk) disable iff (!rst_n) table_req.valid && table_answer |=> !table_req.valid);

endmodule
