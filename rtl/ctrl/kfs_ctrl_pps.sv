// PPS edge checker, flywheel time base and run position latch.
module kfs_ctrl_pps
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Pin and settings
    input logic        pps,
    input logic [31:0] period,       // cycles, 0 disables the checker
    input logic [15:0] tolerance,    // cycles
    input logic        period_write,

    // Run position
    input logic start,      // ctrl_ingress_start of this cycle
    input logic run_active,

    // Checker results
    output logic accept,   // accepted edge in this cycle
    output logic missing,
    output logic doubled,
    output logic locked,

    // Time of the current pin beat
    output logic [    PPS_COUNT_W-1:0] time_pps_count,
    output logic [SAMPLE_OFFSET_W-1:0] time_sample_offset,

    // Latched at each accepted edge
    output logic [     SPECTRUM_W-1:0] latch_spectrum,
    output logic [SAMPLE_OFFSET_W-1:0] latch_offset,
    output logic [    PPS_COUNT_W-1:0] latch_pps_count,
    output logic                       latch_valid
);

  localparam int unsigned FRAME_CYCLE_W = log2_frame_cycles(LOG2_POINTS);

  // PIN REGISTER AND EDGE
  logic pps_q;
  logic pps_previous_q;
  logic edge_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_q          <= 1'b0;
      pps_previous_q <= 1'b0;
    end else begin
      pps_q          <= pps;
      pps_previous_q <= pps_q;
    end
  end

  assign edge_seen = pps_q & ~pps_previous_q;

  // WINDOW BOUNDS
  logic [32:0] window_low_q;
  logic [32:0] window_high_q;
  logic [31:0] flywheel_step_q;  // one minus the period

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_low_q    <= '0;
      window_high_q   <= '0;
      flywheel_step_q <= 32'd1;
    end else begin
      window_low_q    <= (period > {16'd0, tolerance}) ? {1'b0, period - {16'd0, tolerance}} : '0;
      window_high_q   <= {1'b0, period} + {17'd0, tolerance};
      flywheel_step_q <= 32'd1 - period;
    end
  end

  // CHECKER
  logic        enabled;
  logic [31:0] check_phase_q;
  logic [31:0] check_phase_d;
  logic        have_reference_q;
  logic        have_reference_d;
  logic        good_once_q;
  logic        good_once_d;
  logic        locked_q;
  logic        locked_d;
  logic        in_window;
  logic        window_end;
  logic [31:0] flywheel_phase;

  // A lowered tolerance can leave the phase past the window end, so the end is
  // taken at or past its bound. A missing edge loads the phase counted from
  // the expected edge, which no tolerance write can move.
  assign enabled = (period != '0);
  assign in_window = ({1'b0, check_phase_q} >= window_low_q)
                   && ({1'b0, check_phase_q} <= window_high_q);
  assign window_end = ({1'b0, check_phase_q} >= window_high_q);
  assign flywheel_phase = check_phase_q + flywheel_step_q;

  always_comb begin
    check_phase_d    = check_phase_q + 32'd1;
    have_reference_d = have_reference_q;
    good_once_d      = good_once_q;
    locked_d         = locked_q;
    accept           = 1'b0;
    missing          = 1'b0;
    doubled          = 1'b0;

    if (!enabled || period_write) begin
      have_reference_d = 1'b0;
      good_once_d      = 1'b0;
      locked_d         = 1'b0;
    end else if (locked_q) begin
      if (edge_seen && in_window) begin
        accept        = 1'b1;
        check_phase_d = 32'd1;
      end else begin
        // Edge outside the window
        doubled = edge_seen;
        if (window_end) begin
          missing       = 1'b1;
          check_phase_d = flywheel_phase;
        end
      end
    end else if (!have_reference_q) begin
      if (edge_seen) begin
        have_reference_d = 1'b1;
        good_once_d      = 1'b0;
        check_phase_d    = 32'd1;
      end
    end else begin
      if (edge_seen && in_window) begin
        check_phase_d = 32'd1;
        if (good_once_q) begin
          accept   = 1'b1;
          locked_d = 1'b1;
        end else begin
          good_once_d = 1'b1;
        end
      end else if (edge_seen) begin
        good_once_d   = 1'b0;
        check_phase_d = 32'd1;
      end else if (window_end) begin
        have_reference_d = 1'b0;
        good_once_d      = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_phase_q    <= '0;
      have_reference_q <= 1'b0;
      good_once_q      <= 1'b0;
      locked_q         <= 1'b0;
    end else begin
      check_phase_q    <= check_phase_d;
      have_reference_q <= have_reference_d;
      good_once_q      <= good_once_d;
      locked_q         <= locked_d;
    end
  end

  assign locked = locked_q;

  // TIME BASE
  // The successor of the count is kept in a register, so the time port and
  // PRDATA select between two registers and wait on no carry.
  logic [PPS_COUNT_W-1:0] pps_count_q;
  logic [PPS_COUNT_W-1:0] pps_count_next_q;
  logic [           31:0] time_phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_count_q      <= '0;
      pps_count_next_q <= PPS_COUNT_W'(1);
      time_phase_q     <= '0;
    end else if (accept) begin
      pps_count_q      <= pps_count_next_q;
      pps_count_next_q <= pps_count_next_q + 1'b1;
      time_phase_q     <= 32'd1;
    end else if (missing) begin
      pps_count_q      <= pps_count_next_q;
      pps_count_next_q <= pps_count_next_q + 1'b1;
      time_phase_q     <= flywheel_phase;
    end else begin
      time_phase_q <= time_phase_q + 32'd1;
    end
  end

  assign time_pps_count     = accept ? pps_count_next_q : pps_count_q;
  assign time_sample_offset = accept ? '0 : {time_phase_q[SAMPLE_OFFSET_W-4:0], 3'b000};

  // RUN POSITION
  logic [FRAME_CYCLE_W-1:0] frame_cycle_q;
  logic [             31:0] spectrum_low_q;
  logic [  SPECTRUM_W-33:0] spectrum_high_q;
  logic [FRAME_CYCLE_W-1:0] position_cycle;
  logic [             31:0] position_low;
  logic [  SPECTRUM_W-33:0] position_high;
  logic                     frame_last;

  assign position_cycle = start ? '0 : frame_cycle_q;
  assign position_low   = start ? '0 : spectrum_low_q;
  assign position_high  = start ? '0 : spectrum_high_q;
  assign frame_last     = &frame_cycle_q;

  // The 48-bit spectrum count is split so no carry chain exceeds 32 bits.
  // Start selects after the increments, because it arrives late from the APB
  // write, and a start cycle is never the last of a frame.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_cycle_q   <= '0;
      spectrum_low_q  <= '0;
      spectrum_high_q <= '0;
    end else if (start) begin
      frame_cycle_q   <= FRAME_CYCLE_W'(1);
      spectrum_low_q  <= '0;
      spectrum_high_q <= '0;
    end else begin
      frame_cycle_q <= frame_cycle_q + 1'b1;
      spectrum_low_q <= frame_last ? spectrum_low_q + 32'd1 : spectrum_low_q;
      spectrum_high_q <= (frame_last && (&spectrum_low_q)) ? spectrum_high_q + 1'b1 : spectrum_high_q;
    end
  end

  // LATCH
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latch_spectrum  <= '0;
      latch_offset    <= '0;
      latch_pps_count <= '0;
      latch_valid     <= 1'b0;
    end else if (accept) begin
      latch_spectrum  <= {position_high, position_low};
      latch_offset    <= {{(SAMPLE_OFFSET_W - FRAME_CYCLE_W - 3) {1'b0}}, position_cycle, 3'b000};
      latch_pps_count <= pps_count_next_q;
      latch_valid     <= start | run_active;
    end
  end

endmodule
