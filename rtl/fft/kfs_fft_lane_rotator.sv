// Lane rotator, lane l times W_N^(l k1) with k1 the lane's output bin.
module kfs_fft_lane_rotator
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT,
    parameter int unsigned LATENCY = 64,
    localparam int unsigned POSITION_W = LOG2_POINTS - LOG2_LANES
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic               [    POSITION_W-1:0] frame_position_next,
    input  kfs_complex_lanes_t                      data_in,
    input  logic                                    upstream_valid,
    input  logic               [FFT_STAGES_MAX-1:0] upstream_shift,
    input  logic                                    upstream_overflow,
    output kfs_complex_lanes_t                      data_out,
    output logic                                    frame_valid,
    output logic               [FFT_STAGES_MAX-1:0] frame_shift,
    output logic                                    frame_overflow,
    output logic                                    saturated
);

  localparam int unsigned FRAME_CYCLES = 1 << POSITION_W;
  localparam int unsigned MULTIPLY_CYCLES = 3;
  localparam int unsigned TWIDDLE_LEAD = 8;  // index register, generator, multiplier copy

  // OUTPUT BIN
  logic [POSITION_W-1:0] request_position;
  logic [POSITION_W-1:0] bin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_position <= '0;
    end else begin
      request_position <= frame_position_next - POSITION_W'((LATENCY - TWIDDLE_LEAD) % FRAME_CYCLES);
    end
  end

  always_comb begin
    for (int i = 0; i < POSITION_W; i++) begin
      bin[i] = request_position[POSITION_W-1-i];
    end
  end

  // LANE 0
  kfs_complex_t lane0_q[MULTIPLY_CYCLES];

  always_ff @(posedge clk) begin
    lane0_q[0] <= data_in[0];
    for (int i = 1; i < MULTIPLY_CYCLES; i++) begin
      lane0_q[i] <= lane0_q[i-1];
    end
  end

  assign data_out[0] = lane0_q[MULTIPLY_CYCLES-1];

  // LANES 1 TO 7
  logic [LANES-1:1] lane_saturated;

  for (genvar lane = 1; lane < LANES; lane++) begin : g_lane
    logic        [LOG2_POINTS-1:0] index_q;
    logic signed [  TWIDDLE_W-1:0] twiddle_re;
    logic signed [  TWIDDLE_W-1:0] twiddle_im;

    always_ff @(posedge clk) begin
      index_q <= LOG2_POINTS'(LOG2_POINTS'(bin) * LOG2_POINTS'(lane));
    end

    kfs_twiddle #(
        .LOG2_POINTS(LOG2_POINTS)
    ) u_twiddle (
        .clk       (clk),
        .index     (index_q),
        .twiddle_re(twiddle_re),
        .twiddle_im(twiddle_im)
    );

    kfs_fft_cmul u_cmul (
        .clk       (clk),
        .data_in   (data_in[lane]),
        .twiddle_re(twiddle_re),
        .twiddle_im(twiddle_im),
        .data_out  (data_out[lane]),
        .saturated (lane_saturated[lane])
    );
  end

  // FRAME ATTRIBUTES
  logic [POSITION_W-1:0] position_out;
  logic                  frame_last;
  logic                  overflow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_out <= '0;
    end else begin
      position_out <= frame_position_next - POSITION_W'((LATENCY + MULTIPLY_CYCLES) % FRAME_CYCLES);
    end
  end
  assign frame_last = position_out == POSITION_W'(FRAME_CYCLES - 1);
  assign saturated  = frame_valid & (|lane_saturated);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid    <= 1'b0;
      frame_shift    <= '0;
      overflow_q     <= 1'b0;
      frame_overflow <= 1'b0;
    end else begin
      if (frame_last) begin
        frame_valid    <= upstream_valid;
        frame_shift    <= upstream_shift;
        frame_overflow <= overflow_q | saturated | upstream_overflow;
        overflow_q     <= 1'b0;
      end else begin
        overflow_q <= overflow_q | saturated;
      end
    end
  end

endmodule
