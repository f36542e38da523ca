// Checker binds, one block per unit; the build defines KFS_CHECKER_<UNIT> for each checker present.

// A connection to a name the unit no longer has must fail the build, not
// bind an undriven implicit net.
`default_nettype none

// Checkers whose ports match names in the unit
`define KFS_BIND_SIZED(unit) \
  bind kfs_``unit kfs_``unit``_checker #(.LOG2_POINTS(LOG2_POINTS)) u_``unit``_checker (.*);
`define KFS_BIND_PLAIN(unit) \
  bind kfs_``unit kfs_``unit``_checker u_``unit``_checker (.*);

`ifdef KFS_CHECKER_INGRESS_SIZED
`KFS_BIND_SIZED(ingress)
`elsif KFS_CHECKER_INGRESS
`KFS_BIND_PLAIN(ingress)
`endif

`ifdef KFS_CHECKER_PFB_SIZED
`KFS_BIND_SIZED(pfb)
`elsif KFS_CHECKER_PFB
`KFS_BIND_PLAIN(pfb)
`endif

`ifdef KFS_CHECKER_SEPARATE_SIZED
`KFS_BIND_SIZED(separate)
`elsif KFS_CHECKER_SEPARATE
`KFS_BIND_PLAIN(separate)
`endif

`ifdef KFS_CHECKER_STOKES_SIZED
`KFS_BIND_SIZED(stokes)
`elsif KFS_CHECKER_STOKES
`KFS_BIND_PLAIN(stokes)
`endif

`ifdef KFS_CHECKER_FILTERBANK_SIZED
`KFS_BIND_SIZED(filterbank)
`elsif KFS_CHECKER_FILTERBANK
`KFS_BIND_PLAIN(filterbank)
`endif

`ifdef KFS_CHECKER_DMA_SIZED
`KFS_BIND_SIZED(dma)
`elsif KFS_CHECKER_DMA
`KFS_BIND_PLAIN(dma)
`endif

// The FFT checker watches the tag queue of the frame submodule, whose
// port names match those of the unit
`ifdef KFS_CHECKER_FFT_SIZED
bind kfs_fft_frame kfs_fft_checker #(.LOG2_POINTS(LOG2_POINTS)) u_fft_checker (.*);
`endif

// Checkers that watch pipeline registers under their own names
`ifdef KFS_CHECKER_SK_SIZED
bind kfs_sk_control kfs_sk_checker #(
    .LOG2_POINTS(LOG2_POINTS)
) u_sk_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .frame_s1    (frame_q[1]),
    .ctrl_s2     (ctrl_s2),
    .pass_push_s2(pass_push_s2),
    .queue_pop   (queue_pop),
    .sum_read    (sum_read),
    .ctrl_s5     (ctrl_q[5]),
    .ctrl_s13    (ctrl_q[13])
);
`endif

`ifdef KFS_CHECKER_INTEGRATOR_SIZED
bind kfs_integrator kfs_integrator_checker #(
    .LOG2_POINTS(LOG2_POINTS)
) u_integrator_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .release_s1(release_q),
    .dma_ctrl  (integrator_dma_ctrl)
);
`endif

`ifdef KFS_CHECKER_CTRL
bind kfs_ctrl kfs_ctrl_checker u_ctrl_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .apb_psel      (apb_psel),
    .apb_penable   (apb_penable),
    .apb_pwrite    (apb_pwrite),
    .apb_paddr     (apb_paddr),
    .apb_pwdata    (apb_pwdata),
    .apb_pready    (apb_pready),
    .apb_pslverr   (apb_pslverr),
    .commit_armed  (commit_armed),
    .commit_pending(commit_pending),
    .commit_taken  (commit_taken),
    .arm_accept    (u_run.arm_accept),
    .run_active    (run_active),
    .shadow        (shadow_q),
    .cfg           (ctrl_units_cfg),
    .start         (ctrl_ingress_start),
    .stop          (ctrl_ingress_stop),
    .table_req     (ctrl_units_table_req),
    .table_answer  (u_table.response.done)
);
`endif

// The search checker reads the run state, the curve port, the queued writes
// and the merge steps of the unit. The datapath accesses of the accumulator
// come from the filterbank beside it, found upwards by its instance name.
`ifdef KFS_CHECKER_DEDISP_SIZED
bind kfs_dedisp kfs_dedisp_checker #(
    .LOG2_POINTS(LOG2_POINTS)
) u_dedisp_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .filterbank_dedisp_value    (filterbank_dedisp_value),
    .dedisp_filterbank_overlay  (dedisp_filterbank_overlay),
    .filterbank_dedisp_overlay  (filterbank_dedisp_overlay),
    .table_req                  (table_req),
    .dedisp_ctrl_table_rsp      (dedisp_ctrl_table_rsp),
    .ctrl_dedisp_pop            (ctrl_dedisp_pop),
    .dedisp_ctrl_head           (dedisp_ctrl_head),
    .dedisp_ctrl_level          (dedisp_ctrl_level),
    .dedisp_ctrl_candidate_event(dedisp_ctrl_candidate_event),
    .dedisp_ctrl_dropped_event  (dedisp_ctrl_dropped_event),
    .dedisp_ctrl_refused_event  (dedisp_ctrl_refused_event),
    .dedisp_ctrl_searching      (dedisp_ctrl_searching),
    .dedisp_ctrl_reason         (dedisp_ctrl_reason),
    .admit_start                (u_run.admit_start_q),
    .verdict                    (verdict),
    .verdict_taken              (u_run.verdict_taken),
    .verdict_reason             (verdict_reason),
    .state_ready                (state_ready),
    .decreasing                 (decreasing),
    .groups                     (groups),
    .walk_pending               (u_run.walk_pending_q),
    .sample_active              (u_run.sample_active_q),
    .sample_time                (sample_time),
    .sample_slot                (sample_slot),
    .record_spectrum            (u_select.spectrum_q),
    .walks_complete             (u_run.walks_complete),
    .channel_step               (walk_channel_step),
    .filterbank_access          (u_filterbank.acc_read || u_filterbank.acc_write),
    .search_read                (u_curve.search_read),
    .select_queue_push          (select_queue_push),
    .select_queue_entry         (select_queue_entry),
    .held_valid                 (u_select.held_valid_q),
    .merge_replace              (u_select.merge_replace),
    .merge_worse                (u_select.merge_worse),
    .hold                       (hold),
    .store_count                (u_port.queue_count_q),
    .store_head_address         (u_port.queue_q[0].address),
    .store_next_address         (u_port.queue_q[1].address),
    .store_flush                (u_port.flush_q),
    .store_flush_address        (u_port.push_entry.address),
    .state_write                (state_write),
    .state_address              (OVERLAY_ADDR_W'(state_address)),
    .boxcar_write               (u_boxcar.req_valid_q && u_boxcar.req_write_q),
    .boxcar_address             (u_boxcar.req_address_q),
    .rmw_read_grant             (u_walk.rmw_read_grant),
    .rmw_write_grant            (u_walk.rmw_write_grant)
);
`endif

// The drain checker sits at the top, where chain_busy is formed
`ifdef KFS_CHECKER_TOP_SIZED
`KFS_BIND_SIZED(top)
`endif

`default_nettype wire
