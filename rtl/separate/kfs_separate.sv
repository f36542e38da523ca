// Bit-reversed to natural order and dual-real separation of X and Y.
module kfs_separate
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT
) (
    input  logic               clk,
    input  logic               rst_n,
    input  kfs_frame_t         fft_separate_frame,
    input  kfs_complex_lanes_t fft_separate_data,
    output kfs_frame_t         separate_stokes_frame,
    output kfs_channels_t      separate_stokes_x,
    output kfs_channels_t      separate_stokes_y,
    output logic               separate_busy
);

  localparam int unsigned PHASE_W = LOG2_POINTS - LOG2_LANES;
  localparam int unsigned HALF_LANES = LANES / 2;

  if (LOG2_POINTS < LOG2_POINTS_MIN || LOG2_POINTS > LOG2_POINTS_MAX) begin : g_size_check
    $error(
        "kfs_separate: LOG2_POINTS %0d is outside %0d to %0d",
        LOG2_POINTS,
        LOG2_POINTS_MIN,
        LOG2_POINTS_MAX
    );
  end

  // FRAME CONTROL
  logic               frame_half_write_s1;
  logic               frame_half_write_end_s1;
  logic               frame_half_write_s2;
  logic               frame_half_read_s1;
  logic               frame_half_start_s1;
  logic               frame_half_write_parity_s1;
  logic               frame_half_read_parity_s1;
  logic [PHASE_W-1:0] frame_half_phase_s1;
  logic               frame_half_returned_start;
  logic               frame_pair_read;
  logic               frame_pair_start;

  kfs_separate_frame #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_frame (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fft_separate_frame   (fft_separate_frame),
      .write_s1             (frame_half_write_s1),
      .write_end_s1         (frame_half_write_end_s1),
      .write_s2             (frame_half_write_s2),
      .read_s1              (frame_half_read_s1),
      .start_s1             (frame_half_start_s1),
      .write_parity_s1      (frame_half_write_parity_s1),
      .read_parity_s1       (frame_half_read_parity_s1),
      .phase_s1             (frame_half_phase_s1),
      .returned_start       (frame_half_returned_start),
      .lane_read            (frame_pair_read),
      .lane_start           (frame_pair_start),
      .separate_stokes_frame(separate_stokes_frame),
      .separate_busy        (separate_busy)
  );

  // LANES OF EACH HALF
  // Even FFT lanes carry low-half bins and odd lanes high-half bins.
  kfs_complex_t [HALF_LANES-1:0] fft_low_data;
  kfs_complex_t [HALF_LANES-1:0] fft_high_data;

  for (genvar j = 0; j < HALF_LANES; j++) begin : g_lane
    assign fft_low_data[j]  = fft_separate_data[2*j];
    assign fft_high_data[j] = fft_separate_data[2*j+1];
  end

  // REORDER BUFFER HALVES
  kfs_complex_t [HALF_LANES-1:0] low_pair_data;
  kfs_complex_t [HALF_LANES-1:0] high_pair_data;

  kfs_separate_half #(
      .LOG2_POINTS(LOG2_POINTS),
      .HALF       (0)
  ) u_low (
      .clk            (clk),
      .data_s0        (fft_low_data),
      .write_s1       (frame_half_write_s1),
      .write_end_s1   (frame_half_write_end_s1),
      .start_s1       (frame_half_start_s1),
      .returned_start (frame_half_returned_start),
      .write_s2       (frame_half_write_s2),
      .read_s1        (frame_half_read_s1),
      .write_parity_s1(frame_half_write_parity_s1),
      .read_parity_s1 (frame_half_read_parity_s1),
      .phase_s1       (frame_half_phase_s1),
      .lane_data      (low_pair_data)
  );

  kfs_separate_half #(
      .LOG2_POINTS(LOG2_POINTS),
      .HALF       (1)
  ) u_high (
      .clk            (clk),
      .data_s0        (fft_high_data),
      .write_s1       (frame_half_write_s1),
      .write_end_s1   (frame_half_write_end_s1),
      .start_s1       (frame_half_start_s1),
      .returned_start (frame_half_returned_start),
      .write_s2       (frame_half_write_s2),
      .read_s1        (frame_half_read_s1),
      .write_parity_s1(frame_half_write_parity_s1),
      .read_parity_s1 (frame_half_read_parity_s1),
      .phase_s1       (frame_half_phase_s1),
      .lane_data      (high_pair_data)
  );

  // PAIRING AND SEPARATION
  kfs_separate_pair u_pair (
      .clk              (clk),
      .lane_read        (frame_pair_read),
      .lane_start       (frame_pair_start),
      .low_data         (low_pair_data),
      .high_data        (high_pair_data),
      .separate_stokes_x(separate_stokes_x),
      .separate_stokes_y(separate_stokes_y)
  );

endmodule
