// Test-plan cover points, bound into the top level for coverage runs.
module kfs_cover
  import kfs_pkg::*;
(
    input logic clk,
    input logic rst_n,      // raw reset pin
    input logic rst_sync_n,

    // Control
    input logic running,
    input logic commit_taken,
    input logic commit_complete,
    input logic arm_refused,
    input logic start,
    input logic pps_start_armed,
    input logic pps_missing,
    input logic pps_doubled,
    input logic apb_access_done,
    input logic apb_pslverr,
    input logic table_refused,
    input logic pfb_bound_answer,        // answer four cycles after the request rose
    input logic histogram_bound_answer,  // answer four cycles after the request rose
    input logic gain_table_answer,
    input logic irq,
    input logic drain_worst,             // first idle cycle after a STOP at the drain bound

    // Signal path
    input logic                              zero_filled_event,
    input logic                              histogram_forward,
    input logic         [FFT_STAGES_MAX-1:0] fft_overflow,
    input logic                              stokes_saturation,
    input kfs_release_t                      release_beat,

    // Records and DMA
    input kfs_record_ctrl_t             integrator_record,
    input kfs_record_ctrl_t             filterbank_record,
    input logic             [RINGS-1:0] ring_full_drop,
    input logic             [RINGS-1:0] fifo_overflow_abort,
    input logic             [RINGS-1:0] offer_valid,
    input logic             [RINGS-1:0] published_event,
    input logic                         axi_error_event,
    input logic             [      5:0] outstanding
);

  // TRACKING
  logic dump_open_q;  // integrator record between record_start and its end or abort
  logic error_seen_q;
  logic after_restart_q;  // a restart pulse, and no ring 0 record start since
  logic after_stop_q;  // a stop pulse, and no ring 0 record start since
  logic running_q;
  logic irq_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      dump_open_q     <= 1'b0;
      error_seen_q    <= 1'b0;
      after_restart_q <= 1'b0;
      after_stop_q    <= 1'b0;
    end else begin
      if (integrator_record.abort
          || (integrator_record.valid && integrator_record.record_end)) begin
        dump_open_q <= 1'b0;
      end else if (integrator_record.valid && integrator_record.record_start) begin
        dump_open_q <= 1'b1;
      end
      if (axi_error_event) begin
        error_seen_q <= 1'b1;
      end
      if (release_beat.restart) begin
        after_restart_q <= 1'b1;
        after_stop_q    <= 1'b0;
      end else if (release_beat.stop) begin
        after_restart_q <= 1'b0;
        after_stop_q    <= 1'b1;
      end else if (integrator_record.valid && integrator_record.record_start) begin
        after_restart_q <= 1'b0;
        after_stop_q    <= 1'b0;
      end
    end
  end

  // A start beat that carries abort stands for a complete record refused before its dump
  logic record_refused;
  assign record_refused = integrator_record.valid && integrator_record.record_start
      && integrator_record.abort;

  // Sampled with no reset so that the cycle a reset arrives still sees the run
  always_ff @(posedge clk) begin
    running_q <= running;
    irq_q     <= irq;
  end

  logic release_flagged;
  logic release_s2_saturated;

  always_comb begin
    release_flagged      = 1'b0;
    release_s2_saturated = 1'b0;
    for (int channel = 0; channel < CHANNELS_PER_CYCLE; channel++) begin
      release_flagged |= release_beat.channel[channel].flagged;
      release_s2_saturated |= release_beat.channel[channel].s2_saturated;
    end
  end

  // CONTROL
  commit_while_running :
  cover property (@(posedge clk) disable iff (!rst_sync_n) commit_taken && running);

  commit_completed :
  cover property (@(posedge clk) disable iff (!rst_sync_n) commit_complete);

  late_arm_refused :
  cover property (@(posedge clk) disable iff (!rst_sync_n) arm_refused);

  start_on_pps :
  cover property (@(posedge clk) disable iff (!rst_sync_n) start && pps_start_armed);

  pps_missing_flagged :
  cover property (@(posedge clk) disable iff (!rst_sync_n) pps_missing);

  pps_doubled_flagged :
  cover property (@(posedge clk) disable iff (!rst_sync_n) pps_doubled);

  apb_error_response :
  cover property (@(posedge clk) disable iff (!rst_sync_n) apb_access_done && apb_pslverr);

  table_write_refused :
  cover property (@(posedge clk) disable iff (!rst_sync_n) table_refused);

  pfb_coef_answer_at_bound :
  cover property (@(posedge clk) disable iff (!rst_sync_n) pfb_bound_answer);

  histogram_answer_at_bound :
  cover property (@(posedge clk) disable iff (!rst_sync_n) histogram_bound_answer);

  // The gain table answers at its bound only when the datapath takes the RAM
  // port in both waiting cycles, which the chain's gain reads never do.
  fb_gain_answered :
  cover property (@(posedge clk) disable iff (!rst_sync_n) gain_table_answer);

  interrupt_raised :
  cover property (@(posedge clk) disable iff (!rst_sync_n) irq && !irq_q);

  drain_at_stop_bound :
  cover property (@(posedge clk) disable iff (!rst_sync_n) drain_worst);

  // The reset pin is sampled on purpose here, to see a reset arrive during a run.
  /* verilator lint_off SYNCASYNCNET */
  reset_while_running :
  cover property (@(posedge clk) !rst_n && running_q);
  /* verilator lint_on SYNCASYNCNET */

  // SIGNAL PATH
  zero_filled_cycle :
  cover property (@(posedge clk) disable iff (!rst_sync_n) zero_filled_event);

  histogram_forwarded :
  cover property (@(posedge clk) disable iff (!rst_sync_n) histogram_forward);

  fft_stage_overflow :
  cover property (@(posedge clk) disable iff (!rst_sync_n) |fft_overflow);

  stokes_saturated :
  cover property (@(posedge clk) disable iff (!rst_sync_n) stokes_saturation);

  sk_block_blanked :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      release_beat.valid && release_beat.blanked);

  sk_block_blanked_by_diode :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      release_beat.valid && release_beat.blanked && release_beat.stats.diode_transition);

  sk_block_flagged :
  cover property (@(posedge clk) disable iff (!rst_sync_n) release_beat.valid && release_flagged);

  sk_s2_saturated :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      release_beat.valid && release_s2_saturated);

  // RECORDS
  stop_during_dump :
  cover property (@(posedge clk) disable iff (!rst_sync_n) release_beat.stop && dump_open_q);

  restart_mid_record :
  cover property (@(posedge clk) disable iff (!rst_sync_n) release_beat.restart && dump_open_q);

  integrator_record_aborted :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      integrator_record.abort && !integrator_record.valid);

  restart_before_dump :
  cover property (@(posedge clk) disable iff (!rst_sync_n) record_refused && after_restart_q);

  stop_before_dump :
  cover property (@(posedge clk) disable iff (!rst_sync_n) record_refused && after_stop_q);

  filterbank_record_aborted :
  cover property (@(posedge clk) disable iff (!rst_sync_n) filterbank_record.abort);

  // DMA
  ring_full_drop_integrator :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ring_full_drop[0]);

  ring_full_drop_filterbank :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ring_full_drop[1]);

  fifo_overflow_aborted :
  cover property (@(posedge clk) disable iff (!rst_sync_n) |fifo_overflow_abort);

  both_rings_offer :
  cover property (@(posedge clk) disable iff (!rst_sync_n) &offer_valid);

  outstanding_at_limit :
  cover property (@(posedge clk) disable iff (!rst_sync_n) outstanding == 6'(AXI_OUTSTANDING_MAX));

  axi_error_taken :
  cover property (@(posedge clk) disable iff (!rst_sync_n) axi_error_event);

  publish_after_axi_error :
  cover property (@(posedge clk) disable iff (!rst_sync_n) error_seen_q && |published_event);

endmodule

// Internal names are reached from the top level, so a renamed signal fails the build.
bind kfs_top kfs_cover u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .rst_sync_n(rst_sync_n),
    .running(ingress_ctrl_running),
    .commit_taken(ingress_ctrl_commit_taken),
    .commit_complete(u_ctrl.commit_complete),
    .arm_refused(u_ctrl.arm_refused),
    .start(ctrl_ingress_start),
    .pps_start_armed(u_ctrl.pps_start_armed),
    .pps_missing(u_ctrl.pps_missing),
    .pps_doubled(u_ctrl.pps_doubled),
    .apb_access_done(apb_psel && apb_penable && apb_pready),
    .apb_pslverr(apb_pslverr),
    .table_refused      ((ingress_ctrl_table_rsp.done && ingress_ctrl_table_rsp.error)
                         || (pfb_ctrl_table_rsp.done && pfb_ctrl_table_rsp.error)
                         || (filterbank_ctrl_table_rsp.done && filterbank_ctrl_table_rsp.error)),
    .pfb_bound_answer(u_pfb.u_pfb_checker.answer_at_bound),
    .histogram_bound_answer(u_ingress.u_ingress_checker.answer_at_bound),
    .gain_table_answer(filterbank_ctrl_table_rsp.done),
    .irq(irq),
    .drain_worst(u_top_checker.drain_worst),
    .zero_filled_event(ingress_ctrl_zero_filled_event),
    .histogram_forward(|u_ingress.u_histogram.stage_forward_q),
    .fft_overflow(fft_ctrl_overflow),
    .stokes_saturation(stokes_ctrl_saturation_event),
    .release_beat(sk_integrator_release),
    .integrator_record(integrator_dma_ctrl),
    .filterbank_record(filterbank_dma_ctrl),
    .ring_full_drop({
      u_dma.u_ring1.u_ingest.start_beat && !u_dma.u_ring1.u_ingest.admit
          && u_dma.u_ring1.u_ingest.active && !u_dma.u_ring1.u_ingest.hold && !u_dma.u_ring1.u_ingest.space_ok,
      u_dma.u_ring0.u_ingest.start_beat && !u_dma.u_ring0.u_ingest.admit
          && u_dma.u_ring0.u_ingest.active && !u_dma.u_ring0.u_ingest.hold && !u_dma.u_ring0.u_ingest.space_ok
    }),
    .fifo_overflow_abort({
      u_dma.u_ring1.u_ingest.abort_open && !u_dma.u_ring1.u_ingest.fifo_ok && !u_dma.u_ring1.u_ingest.hold
          && !u_dma.u_ring1.u_ingest.ctrl_s1.abort && !u_dma.u_ring1.u_ingest.start_beat,
      u_dma.u_ring0.u_ingest.abort_open && !u_dma.u_ring0.u_ingest.fifo_ok && !u_dma.u_ring0.u_ingest.hold
          && !u_dma.u_ring0.u_ingest.ctrl_s1.abort && !u_dma.u_ring0.u_ingest.start_beat
    }),
    .offer_valid(u_dma.offer_valid),
    .published_event(dma_ctrl_published_event),
    .axi_error_event(dma_ctrl_axi_error_event),
    .outstanding(u_dma.outstanding)
);
