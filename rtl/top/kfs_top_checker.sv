// Drain and search assertions for kfs_top, bound from the testbench.
module kfs_top_checker
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT
) (
    input logic clk,
    input logic rst_sync_n,
    input logic ctrl_ingress_start,
    input logic ctrl_ingress_stop,
    input logic chain_busy,
    input logic ingress_ctrl_running,

    // Transient search
    input logic             dedisp_ctrl_candidate_event,
    input logic             dedisp_ctrl_dropped_event,
    input logic             dedisp_ctrl_refused_event,
    input kfs_overlay_req_t dedisp_filterbank_overlay
);

  // DRAIN FROM THE LAST PIN BEAT
  localparam int unsigned FRAME_CYCLES = 2 ** (LOG2_POINTS - LOG2_LANES);
  localparam int unsigned FRAME_BITS = LOG2_POINTS - LOG2_LANES;
  localparam int unsigned FFT_LATENCY = FRAME_CYCLES + FRAME_BITS + 3 * ((FRAME_BITS - 1) / 2) + 10;
  localparam int unsigned SK_OUTPUT = 8 + 7 + FFT_LATENCY + FRAME_CYCLES + 6 + 7 + 14;  // to filterbank
  localparam int unsigned DRAIN_MAX = SK_OUTPUT + 15;  // filterbank record ends on the last spectrum
  localparam int unsigned DRAIN_MIN = SK_OUTPUT + 6;  // filterbank disabled
  localparam int unsigned DRAIN_WARM_UP = 9;  // three spectra or fewer, nothing leaves the PFB
  localparam int unsigned STOP_BOUND = FRAME_CYCLES + DRAIN_MAX;
  localparam int unsigned COUNT_W = $clog2(STOP_BOUND + 2);

  logic chain_idle;

  assign chain_idle = !chain_busy && !ingress_ctrl_running;

  // RUN POSITION
  // Pin beat t belongs to the run from the start pulse in cycle t to the last
  // beat of the spectrum that holds the pin beat of the stop pulse.
  logic                  run_q;
  logic                  stop_seen_q;
  logic [FRAME_BITS-1:0] position_q;
  logic [           2:0] spectra_q;  // spectra begun, saturates at 4
  logic                  in_run;
  logic [FRAME_BITS-1:0] position;
  logic [           2:0] spectra;
  logic                  frame_last;
  logic                  last_beat;

  assign in_run     = run_q || ctrl_ingress_start;
  assign position   = run_q ? position_q : '0;
  assign spectra    = run_q ? spectra_q : 3'd1;
  assign frame_last = position == FRAME_BITS'(FRAME_CYCLES - 1);
  assign last_beat  = in_run && frame_last && (stop_seen_q || ctrl_ingress_stop);

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      run_q       <= 1'b0;
      stop_seen_q <= 1'b0;
      position_q  <= '0;
      spectra_q   <= '0;
    end else begin
      run_q       <= in_run && !last_beat;
      stop_seen_q <= in_run && !last_beat && (stop_seen_q || ctrl_ingress_stop);
      position_q  <= position + 1'b1;
      if (frame_last && spectra != 3'd4) begin
        spectra_q <= spectra + 1'b1;
      end else begin
        spectra_q <= spectra;
      end
    end
  end

  // DRAIN COUNTERS
  // drain_count is k in cycle p+k after the last pin beat p, and stop_count
  // is k in cycle a+k after the access cycle a of the STOP write.
  logic               draining_q;
  logic [COUNT_W-1:0] drain_count_q;
  logic [        2:0] drain_spectra_q;
  logic               stop_wait_q;
  logic [COUNT_W-1:0] stop_count_q;
  logic [COUNT_W-1:0] drain_low;
  logic [COUNT_W-1:0] drain_high;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      draining_q      <= 1'b0;
      drain_count_q   <= '0;
      drain_spectra_q <= '0;
      stop_wait_q     <= 1'b0;
      stop_count_q    <= '0;
    end else begin
      if (last_beat) begin
        draining_q      <= 1'b1;
        drain_count_q   <= COUNT_W'(1);
        drain_spectra_q <= spectra;
      end else if (draining_q && chain_idle) begin
        draining_q <= 1'b0;
      end else if (draining_q && drain_count_q != '1) begin
        drain_count_q <= drain_count_q + 1'b1;
      end

      // A new run ends the wait early, because its start shows an idle chain
      if (in_run && ctrl_ingress_stop && !stop_wait_q) begin
        stop_wait_q  <= 1'b1;
        stop_count_q <= COUNT_W'(2);
      end else if (ctrl_ingress_start || stop_count_q == COUNT_W'(STOP_BOUND)) begin
        stop_wait_q <= 1'b0;
      end else if (stop_wait_q) begin
        stop_count_q <= stop_count_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (drain_spectra_q <= 3'd3) begin
      drain_low  = COUNT_W'(DRAIN_WARM_UP);
      drain_high = COUNT_W'(DRAIN_WARM_UP);
    end else begin
      drain_low  = COUNT_W'(DRAIN_MIN);
      drain_high = COUNT_W'(DRAIN_MAX);
    end
  end

  // DRAIN BOUNDS
  a_drain_not_early :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    draining_q && chain_idle |-> drain_count_q >= drain_low);

  a_drain_not_late :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    draining_q && drain_count_q >= drain_high |-> chain_idle);

  a_idle_by_stop_bound :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    stop_wait_q && stop_count_q == COUNT_W'(STOP_BOUND) |-> chain_idle);

  // SEARCH INSIDE THE CHAIN'S BUSY TIME
  // The search adds nothing to chain_busy, so every action of it must fall
  // in a cycle in which the chain is busy anyway.
  logic search_action;

  assign search_action = dedisp_ctrl_candidate_event | dedisp_ctrl_dropped_event
                       | dedisp_ctrl_refused_event | dedisp_filterbank_overlay.valid;

  a_search_inside_busy :
  assert property (@(posedge clk) disable iff (!rst_sync_n) search_action |-> chain_busy);

  // Worst case for the cover point in the testbench
  logic drain_worst;

  assign drain_worst = stop_wait_q && (stop_count_q == COUNT_W'(STOP_BOUND)) && draining_q && chain_idle;

endmodule
