// Noise-diode sequencer, one decision per spectrum.
module kfs_ingress_diode
  import kfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        beat_valid,   // a beat of the run is decided this cycle
    input logic        frame_start,
    input logic        first,        // spectrum 0 of a run
    input logic        load,         // diode fields reloaded at this spectrum
    input logic        cfg_enable,
    input logic [15:0] cfg_period,
    input logic [15:0] cfg_on,
    input logic [ 7:0] cfg_settle,

    output logic diode_on,             // state of the spectrum that starts now
    output logic transition_spectrum,  // the same spectrum lies in a transition
    output logic noise_diode
);

  // CONSTANTS
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned REMAINING_W = 9;  // 3 + settle up to 258
  localparam int unsigned WINDOW_SPECTRA = 3;

  // LOADED FIELDS
  logic               enable_q;
  logic [COUNT_W-1:0] period_q;
  logic [COUNT_W-1:0] on_count_q;
  logic [        7:0] settle_q;

  logic               enable_now;
  logic [COUNT_W-1:0] period_now;
  logic [COUNT_W-1:0] on_count_now;
  logic [        7:0] settle_now;

  assign enable_now   = load ? cfg_enable : enable_q;
  assign period_now   = load ? cfg_period : period_q;
  assign on_count_now = load ? cfg_on : on_count_q;
  assign settle_now   = load ? cfg_settle : settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q   <= 1'b0;
      period_q   <= '0;
      on_count_q <= '0;
      settle_q   <= '0;
    end else if (frame_start && load) begin
      enable_q   <= cfg_enable;
      period_q   <= cfg_period;
      on_count_q <= cfg_on;
      settle_q   <= cfg_settle;
    end
  end

  // PHASE IN THE PERIOD
  // The phase of the following spectrum is prepared one cycle ahead, since
  // spectra are far apart.
  logic [    COUNT_W-1:0] phase_q;
  logic [    COUNT_W-1:0] phase_following_q;
  logic [    COUNT_W-1:0] phase_now;
  logic                   state_q;
  logic                   state_now;
  logic                   switch_now;
  logic [REMAINING_W-1:0] remaining_q;
  logic [REMAINING_W-1:0] remaining_now;
  logic                   transition_q;
  logic                   noise_diode_q;

  assign phase_now  = load ? '0 : phase_following_q;
  assign state_now  = enable_now && (period_now != '0) && (phase_now < on_count_now);
  assign switch_now = state_now != (first ? 1'b0 : state_q);

  // Transition spectra left from the previous run are dropped at spectrum 0,
  // because each run counts the state before its spectrum 0 as off.
  always_comb begin
    if (switch_now) begin
      remaining_now = REMAINING_W'(WINDOW_SPECTRA) + REMAINING_W'(settle_now);
    end else if (remaining_q != '0 && !first) begin
      remaining_now = remaining_q - 1'b1;
    end else begin
      remaining_now = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q           <= '0;
      phase_following_q <= '0;
      state_q           <= 1'b0;
      remaining_q       <= '0;
      transition_q      <= 1'b0;
      noise_diode_q     <= 1'b0;
    end else begin
      if (frame_start) begin
        phase_q      <= phase_now;
        state_q      <= state_now;
        remaining_q  <= remaining_now;
        transition_q <= remaining_now != '0;
      end
      if (phase_q + 1'b1 >= period_q) begin
        phase_following_q <= '0;
      end else begin
        phase_following_q <= phase_q + 1'b1;
      end
      noise_diode_q <= beat_valid && (frame_start ? state_now : state_q);
    end
  end

  assign diode_on    = frame_start ? state_now : state_q;
  assign transition_spectrum  = frame_start ? (remaining_now != '0) : transition_q;
  assign noise_diode = noise_diode_q;

endmodule
