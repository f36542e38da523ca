// Test-plan cover points, bound into the top level for coverage runs.
module kfs_cover
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT
) (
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
    input logic             [      5:0] outstanding,

    // Transient search
    input kfs_cfg_t                 cfg,
    input kfs_fb_value_t            search_value,
    input kfs_overlay_req_t         search_request,
    input kfs_overlay_rsp_t         search_response,
    input kfs_table_req_t           table_request,
    input kfs_table_rsp_t           curve_answer,
    input logic                     search_pop,
    input logic               [6:0] search_level,
    input logic                     candidate_event,
    input logic                     candidate_dropped,
    input logic                     searching,
    input kfs_search_reason_e       search_reason,
    input logic                     search_decreasing,
    input logic                     sample_active,      // a time sample is being searched
    input logic                     walks_complete      // every group of it has walked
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

  // TRANSIENT SEARCH
  // Word layout of the Transient search note: value store from word N/256, then
  // words A and B of each trial
  localparam int unsigned POINTS = 1 << LOG2_POINTS;
  localparam int unsigned REGION_FIRST = POINTS / 256;
  localparam int unsigned VALUE_WORDS_16 = (POINTS / 32 + 24) / 25;
  localparam int unsigned VALUE_WORDS_32 = (POINTS / 64 + 24) / 25;
  localparam int unsigned VALUE_WORDS_64 = (POINTS / 128 + 24) / 25;
  localparam int unsigned QUEUE_DEPTH = 64;
  localparam int unsigned DEADLINE_NEAR = 64;
  localparam int unsigned BIN_W = 25;
  localparam int unsigned BINS_PER_WORD = 8;

  // Word A fields
  typedef struct packed {
    logic [67:0] zero;
    logic [27:0] sigma;
    logic [27:0] mu;
    logic [15:0] count;
    logic [11:0] smallest;  // m_d
    logic [11:0] largest;  // D_d
    logic [12:0] pointer;
    logic [9:0] ring_words;
    logic [12:0] base;
  } search_word_a_t;

  logic                      restart_mark;
  logic                      run_end_mark;
  logic                      close_mark;
  logic                      push;
  logic                      real_pop;
  logic                      granted_read;
  logic                      granted_write;
  logic [OVERLAY_ADDR_W-1:0] state_first;  // word A of trial 0 in the loaded layout
  logic [               8:0] trials_q;  // N_DM loaded at the restart mark
  logic [               7:0] hold_q;  // H_c loaded at the restart mark

  assign restart_mark = search_value.restart;
  assign run_end_mark = search_value.run_end;
  assign close_mark = search_value.close;
  assign push = candidate_event || candidate_dropped;
  assign real_pop = search_pop && search_level != '0;
  assign granted_read = search_request.valid && !search_request.write && search_response.grant;
  assign granted_write = search_request.valid && search_request.write && search_response.grant;

  always_comb begin
    case (search_value.channel_log2)
      3'd4: state_first = OVERLAY_ADDR_W'(REGION_FIRST + 2 * VALUE_WORDS_16);
      3'd5: state_first = OVERLAY_ADDR_W'(REGION_FIRST + 2 * VALUE_WORDS_32);
      default: state_first = OVERLAY_ADDR_W'(REGION_FIRST + 2 * VALUE_WORDS_64);
    endcase
  end

  // The unit loads its settings in the cycle of the restart mark
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      trials_q <= '0;
      hold_q   <= '0;
    end else if (restart_mark) begin
      if (cfg.search_groups == '0) begin
        trials_q <= 9'd16;
      end else if (cfg.search_groups > 5'd16) begin
        trials_q <= 9'd256;
      end else begin
        trials_q <= {cfg.search_groups, 4'd0};
      end
      hold_q <= cfg.search_hold;
    end
  end

  // Word A reads, matched with their data RAM_READ_LATENCY cycles later
  logic           [RAM_READ_LATENCY-1:0]                     read_flight_q;
  logic           [RAM_READ_LATENCY-1:0][OVERLAY_ADDR_W-1:0] read_address_q;
  logic                                                      word_a_read;
  logic                                                      word_a_offset_even;
  logic           [  OVERLAY_ADDR_W-1:0]                     read_address;
  logic           [  OVERLAY_ADDR_W-1:0]                     word_a_offset;
  search_word_a_t                                            word_a;
  search_word_a_t                                            written_word_a;

  always_ff @(posedge clk) begin
    read_flight_q  <= {read_flight_q[RAM_READ_LATENCY-2:0], granted_read};
    read_address_q <= {read_address_q[RAM_READ_LATENCY-2:0], search_request.address};
  end

  assign read_address = read_address_q[RAM_READ_LATENCY-1];
  assign word_a_offset = read_address - state_first;
  assign word_a_offset_even = !word_a_offset[0];
  assign word_a = search_word_a_t'(search_response.rdata);
  assign written_word_a = search_word_a_t'(search_request.wdata);
  assign word_a_read = searching && read_flight_q[RAM_READ_LATENCY-1]
      && search_response.rdata_valid && read_address >= state_first
      && word_a_offset < OVERLAY_ADDR_W'(2 * trials_q) && word_a_offset_even;

  // A trial that completed a sample earlier in the run adds every channel, so
  // its walk runs from bin p down to p - (D - m) and wraps when p < D - m.
  logic ring_wrap;
  assign ring_wrap = word_a_read && word_a.count != '0
      && 13'(word_a.pointer) < 13'(word_a.largest - word_a.smallest);

  // Open and add fields in one word. Word A names the open bin p of the time
  // sample, and the adds of that word lie in its fields below p mod 8. A field
  // there that the write back changes holds an add. The tables hold one time
  // sample and are emptied at each close and restart mark.
  logic [OVERLAY_DATA_W-1:0] read_data[int];
  int unsigned open_field[int];
  logic open_add_write_q;

  // The tables are dynamic arrays, which take no nonblocking writes
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    automatic int written = int'(search_request.address);
    open_add_write_q <= 1'b0;
    if (!rst_sync_n || close_mark || restart_mark) begin
      read_data.delete();
      open_field.delete();
    end else begin
      if (search_response.rdata_valid && read_flight_q[RAM_READ_LATENCY-1]) begin
        read_data[int'(read_address)] = search_response.rdata;
      end
      if (word_a_read && word_a.largest != word_a.smallest) begin
        open_field[int'(word_a.base)+int'(word_a.pointer)/BINS_PER_WORD] =
            int'(word_a.pointer) % BINS_PER_WORD;
      end
      if (granted_write && open_field.exists(written) && read_data.exists(written)) begin
        for (int unsigned field = 0; field < open_field[written]; field++) begin
          if (search_request.wdata[field*BIN_W+:BIN_W] != read_data[written][field*BIN_W+:BIN_W]) begin
            open_add_write_q <= 1'b1;
          end
        end
        open_field.delete(written);
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // A time sample searched to its end within 64 cycles of the close mark
  logic                      sample_ended_q;
  logic               [15:0] since_sample_q;
  logic                      sample_active_q;
  logic                      access_popped_q;  // the last APB access popped an entry
  logic                      close_mark_q;
  logic                      run_end_mark_q;
  logic                      walk_withheld_q;  // a walk request was not granted
  kfs_search_reason_e        search_reason_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      sample_ended_q  <= 1'b0;
      since_sample_q  <= '0;
      sample_active_q <= 1'b0;
      access_popped_q <= 1'b0;
      close_mark_q    <= 1'b0;
      run_end_mark_q  <= 1'b0;
      walk_withheld_q <= 1'b0;
      search_reason_q <= SEARCH_ADMITTED;
    end else begin
      sample_active_q <= sample_active;
      close_mark_q    <= close_mark;
      run_end_mark_q  <= run_end_mark;
      walk_withheld_q <= sample_active && search_request.valid && !search_response.grant;
      search_reason_q <= search_reason;
      if (sample_active_q && !sample_active) begin
        sample_ended_q <= 1'b1;
        since_sample_q <= '0;
      end else if (close_mark || run_end_mark) begin
        sample_ended_q <= 1'b0;
      end else if (since_sample_q != '1) begin
        since_sample_q <= since_sample_q + 1'b1;
      end
      if (apb_access_done) begin
        access_popped_q <= real_pop;
      end
    end
  end

  // Admission
  logic reason_changed;
  assign reason_changed = search_reason != search_reason_q;

  search_refused_filterbank :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      reason_changed && search_reason == SEARCH_REFUSED_FILTERBANK);

  search_refused_channels :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      reason_changed && search_reason == SEARCH_REFUSED_CHANNELS);

  search_refused_curve :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      reason_changed && search_reason == SEARCH_REFUSED_CURVE);

  search_refused_diode :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      reason_changed && search_reason == SEARCH_REFUSED_DIODE);

  search_refused_delay :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      reason_changed && search_reason == SEARCH_REFUSED_DELAY);

  search_refused_fit :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      reason_changed && search_reason == SEARCH_REFUSED_FIT);

  // FIT is checked before RATE, so every RATE refusal is one of a search that fits
  search_refused_rate :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      reason_changed && search_reason == SEARCH_REFUSED_RATE);

  search_admitted :
  cover property (@(posedge clk) disable iff (!rst_sync_n) $rose(searching));

  // Curve and buffer
  search_decreasing_curve :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      searching && search_decreasing && close_mark);

  // m_d rises with d, so m_0 > 0 means m_d > 0 for every trial
  search_smallest_delay_above_zero :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      searching && granted_write && search_request.address == state_first
      && written_word_a.smallest != '0);

  search_ring_wrap_in_walk :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ring_wrap);

  search_open_and_add_in_word :
  cover property (@(posedge clk) disable iff (!rst_sync_n) open_add_write_q);

  // Walk timing
  search_walk_near_deadline :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      close_mark && searching && sample_ended_q && since_sample_q < 16'(DEADLINE_NEAR));

  // A request of a walk that is not granted outside a run end E meets a
  // datapath access of the accumulator
  search_walk_stalled :
  cover property (@(posedge clk) disable iff (!rst_sync_n) walk_withheld_q && !run_end_mark);

  search_run_end_in_walk :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      run_end_mark && sample_active && !walks_complete);

  // Pushes
  search_push_at_hold :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      push && close_mark_q && !run_end_mark && hold_q != '0);

  search_push_hold_zero :
  cover property (@(posedge clk) disable iff (!rst_sync_n) push && hold_q == '0);

  search_push_after_close_at_run_end :
  cover property (@(posedge clk) disable iff (!rst_sync_n) push && run_end_mark && close_mark_q);

  search_push_at_run_end :
  cover property (@(posedge clk) disable iff (!rst_sync_n) push && run_end_mark_q);

  // Queue
  search_push_full_with_pop :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      push && search_pop && search_level == 7'(QUEUE_DEPTH));

  search_push_full_dropped :
  cover property (@(posedge clk) disable iff (!rst_sync_n) candidate_dropped);

  search_pop_empty :
  cover property (@(posedge clk) disable iff (!rst_sync_n) search_pop && search_level == '0);

  search_pops_consecutive :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      apb_access_done && real_pop && access_popped_q);

  // Curve table
  search_curve_read_in_walk :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      curve_answer.done && !curve_answer.error && !table_request.write && sample_active);

  search_curve_write_refused_running :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      curve_answer.done && curve_answer.error && table_request.write
      && table_request.index < TABLE_INDEX_W'(POINTS / 32) && running);

endmodule

// Internal names are reached from the top level, so a renamed signal fails the build.
bind kfs_top kfs_cover #(
    .LOG2_POINTS(LOG2_POINTS)
) u_cover (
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
    .outstanding(u_dma.outstanding),
    .cfg(ctrl_units_cfg),
    .search_value(filterbank_dedisp_value),
    .search_request(dedisp_filterbank_overlay),
    .search_response(filterbank_dedisp_overlay),
    .table_request(ctrl_units_table_req),
    .curve_answer(dedisp_ctrl_table_rsp),
    .search_pop(ctrl_dedisp_pop),
    .search_level(dedisp_ctrl_level),
    .candidate_event(dedisp_ctrl_candidate_event),
    .candidate_dropped(dedisp_ctrl_dropped_event),
    .searching(dedisp_ctrl_searching),
    .search_reason(dedisp_ctrl_reason),
    .search_decreasing(u_dedisp.u_dedisp_checker.decreasing),
    .sample_active(u_dedisp.u_dedisp_checker.sample_active),
    .walks_complete(u_dedisp.u_dedisp_checker.walks_complete)
);
