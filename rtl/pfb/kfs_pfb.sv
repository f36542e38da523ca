// Four-tap polyphase FIR, X into the real part and Y into the imaginary part.
module kfs_pfb
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    input kfs_frame_t        ingress_pfb_frame,
    input kfs_sample_lanes_t ingress_pfb_x,
    input kfs_sample_lanes_t ingress_pfb_y,

    input  kfs_table_req_t table_req,
    output kfs_table_rsp_t table_rsp,

    output kfs_frame_t         pfb_fft_frame,
    output kfs_complex_lanes_t pfb_fft_data
);

  localparam int unsigned TAPS = 4;

  // MEMORIES AND FRAME CONTROL
  kfs_sample_t [LANES-1:0][TAPS-1:0]             memory_lane_x;
  kfs_sample_t [LANES-1:0][TAPS-1:0]             memory_lane_y;
  logic        [LANES-1:0][TAPS-1:0][COEF_W-1:0] memory_lane_coef;

  kfs_pfb_memory #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_memory (
      .clk              (clk),
      .rst_n            (rst_n),
      .ingress_pfb_frame(ingress_pfb_frame),
      .ingress_pfb_x    (ingress_pfb_x),
      .ingress_pfb_y    (ingress_pfb_y),
      .table_req        (table_req),
      .table_rsp        (table_rsp),
      .memory_lane_x    (memory_lane_x),
      .memory_lane_y    (memory_lane_y),
      .memory_lane_coef (memory_lane_coef),
      .pfb_fft_frame    (pfb_fft_frame)
  );

  // FIR LANES
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    kfs_pfb_lane u_lane (
        .clk             (clk),
        .memory_lane_x   (memory_lane_x[lane]),
        .memory_lane_y   (memory_lane_y[lane]),
        .memory_lane_coef(memory_lane_coef[lane]),
        .lane_fft_data   (pfb_fft_data[lane])
    );
  end

endmodule
