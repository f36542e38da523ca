// Test source, a phase-accumulator tone plus LFSR noise on both polarizations.
module kfs_ingress_source
  import kfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        advance,         // a beat of the run is decided this cycle
    input logic        first,           // beat 0 of a run
    input logic [31:0] tone_step,       // in force for this beat
    input logic [ 7:0] tone_amplitude,
    input logic [ 7:0] noise_amplitude,

    output kfs_sample_lanes_t source_x,  // six cycles after the beat, unregistered
    output kfs_sample_lanes_t source_y
);

  // CONSTANTS
  localparam int unsigned POLS = 2;
  localparam int unsigned LFSR_W = 31;
  localparam int unsigned PHASE_W = 32;
  localparam int unsigned TABLE_W = 11;
  localparam int unsigned TONE_SHIFT = 11;
  localparam int unsigned NOISE_SHIFT = 7;
  localparam logic [LFSR_W-1:0] SEED_STEP = LFSR_W'(32'h0123_4567);

  typedef logic [PHASE_W-1:0] phase_t;

  function automatic logic [LFSR_W-1:0] lfsr_advance(logic [LFSR_W-1:0] state);
    logic [LFSR_W-1:0] next;
    next = state;
    for (int step = 0; step < 8; step++) begin
      next = {next[LFSR_W-2:0], next[30] ^ next[27]};
    end
    return next;
  endfunction

  // SETTINGS IN FORCE
  logic         first_1_q;
  logic         advance_1_q;
  phase_t       step_1_q;
  logic   [7:0] tone_amplitude_q [4];
  logic   [7:0] noise_amplitude_q[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_1_q   <= 1'b0;
      advance_1_q <= 1'b0;
    end else begin
      first_1_q   <= first;
      advance_1_q <= advance;
    end
  end

  always_ff @(posedge clk) begin
    step_1_q             <= tone_step;
    tone_amplitude_q[0]  <= tone_amplitude;
    noise_amplitude_q[0] <= noise_amplitude;
    for (int stage = 1; stage < 4; stage++) begin
      tone_amplitude_q[stage] <= tone_amplitude_q[stage-1];
    end
    for (int stage = 1; stage < 3; stage++) begin
      noise_amplitude_q[stage] <= noise_amplitude_q[stage-1];
    end
  end

  // LANE STEPS
  logic   first_2_q;
  logic   advance_2_q;
  phase_t lane_step_2_q [LANES];
  phase_t beat_step_2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_2_q   <= 1'b0;
      advance_2_q <= 1'b0;
    end else begin
      first_2_q   <= first_1_q;
      advance_2_q <= advance_1_q;
    end
  end

  always_ff @(posedge clk) begin
    lane_step_2_q[0] <= '0;
    lane_step_2_q[1] <= step_1_q;
    lane_step_2_q[2] <= step_1_q << 1;
    lane_step_2_q[3] <= (step_1_q << 1) + step_1_q;
    lane_step_2_q[4] <= step_1_q << 2;
    lane_step_2_q[5] <= (step_1_q << 2) + step_1_q;
    lane_step_2_q[6] <= (step_1_q << 2) + (step_1_q << 1);
    lane_step_2_q[7] <= (step_1_q << 3) - step_1_q;
    beat_step_2_q    <= step_1_q << 3;
  end

  // PHASE ACCUMULATOR AND LFSRS
  phase_t                   base_q;
  phase_t                   base_now;
  phase_t                   phase_3_q  [LANES];
  logic        [LFSR_W-1:0] lfsr_q     [ POLS] [LANES];
  logic signed [       7:0] uniform_3_q[ POLS] [LANES];

  assign base_now = first_2_q ? '0 : base_q;

  always_ff @(posedge clk) begin
    if (advance_2_q) begin
      base_q <= base_now + beat_step_2_q;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      phase_3_q[lane] <= base_now + lane_step_2_q[lane];
    end
  end

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [LFSR_W-1:0] state;
        logic [LFSR_W-1:0] next;
        state = first_2_q ? SEED_STEP * LFSR_W'(pol * LANES + lane + 1) : lfsr_q[pol][lane];
        next  = lfsr_advance(state);
        if (advance_2_q) begin
          lfsr_q[pol][lane] <= next;
        end
        uniform_3_q[pol][lane] <= next[7:0];
      end
    end
  end

  // SINE LOOKUP AND NOISE PARTIAL PRODUCTS
  logic        [TABLE_W-1:0] magnitude_4_q [LANES];
  logic                      negative_4_q  [LANES];
  logic signed [       12:0] noise_high_4_q[ POLS] [LANES];
  logic signed [       12:0] noise_low_4_q [ POLS] [LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_table
    logic [        7:0] table_index;
    logic [TABLE_W-1:0] table_value;

    assign table_index = phase_3_q[lane][30] ? ~phase_3_q[lane][29:22] : phase_3_q[lane][29:22];

    kfs_ingress_sine_table u_table (
        .index(table_index),
        .value(table_value)
    );

    always_ff @(posedge clk) begin
      magnitude_4_q[lane] <= table_value;
      negative_4_q[lane]  <= phase_3_q[lane][31];
    end
  end

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        noise_high_4_q[pol][lane] <= $signed(
            {1'b0, noise_amplitude_q[2][7:4]}
        ) * uniform_3_q[pol][lane];
        noise_low_4_q[pol][lane] <= $signed(
            {1'b0, noise_amplitude_q[2][3:0]}
        ) * uniform_3_q[pol][lane];
      end
    end
  end

  // TONE PARTIAL PRODUCTS AND NOISE SUM
  logic        [TABLE_W+4-1:0] tone_high_5_q[LANES];
  logic        [TABLE_W+4-1:0] tone_low_5_q [LANES];
  logic                        negative_5_q [LANES];
  logic signed [          8:0] noise_5_q    [ POLS] [LANES];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      tone_high_5_q[lane] <= tone_amplitude_q[3][7:4] * magnitude_4_q[lane];
      tone_low_5_q[lane]  <= tone_amplitude_q[3][3:0] * magnitude_4_q[lane];
      negative_5_q[lane]  <= negative_4_q[lane];
    end
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic signed [16:0] product;
        product = (17'(noise_high_4_q[pol][lane]) <<< 4) + 17'(noise_low_4_q[pol][lane])
            + 17'(1 << (NOISE_SHIFT - 1));
        noise_5_q[pol][lane] <= 9'(product >>> NOISE_SHIFT);
      end
    end
  end

  // TONE SUM
  logic        [7:0] tone_6_q    [LANES];
  logic              negative_6_q[LANES];
  logic signed [8:0] noise_6_q   [ POLS] [LANES];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      // The low bits are dropped by the rounding shift.
      logic [TABLE_W+8-1:0] product;
      /* verilator lint_on UNUSEDSIGNAL */
      product = ((TABLE_W + 8)'(tone_high_5_q[lane]) << 4) + (TABLE_W + 8)'(tone_low_5_q[lane])
          + (TABLE_W + 8)'(1 << (TONE_SHIFT - 1));
      tone_6_q[lane]     <= product[TABLE_W+8-1:TONE_SHIFT];
      negative_6_q[lane] <= negative_5_q[lane];
    end
    noise_6_q <= noise_5_q;
  end

  // SUM AND CLIP
  function automatic kfs_sample_t clip(logic signed [10:0] value);
    if (value > 11'sd127) return 8'sd127;
    if (value < -11'sd128) return -8'sd128;
    return value[7:0];
  endfunction

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [10:0] tone;
      tone = negative_6_q[lane] ? -$signed({3'b0, tone_6_q[lane]}) :
          $signed({3'b0, tone_6_q[lane]});
      source_x[lane] = clip(tone + 11'(noise_6_q[0][lane]));
      source_y[lane] = clip(tone + 11'(noise_6_q[1][lane]));
    end
  end

endmodule
