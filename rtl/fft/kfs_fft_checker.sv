// Assertions for kfs_fft, bound from the testbench.
module kfs_fft_checker
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT
) (
    input logic             clk,
    input logic             rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input kfs_frame_t       pfb_fft_frame,       // beat markers only
    input kfs_frame_t       fft_separate_frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [1:0] write_pointer_q,
    input logic       [1:0] read_pointer_q,
    input logic             fft_busy
);

  localparam int unsigned FRAME_CYCLES = 1 << (LOG2_POINTS - LOG2_LANES);

  logic [1:0] frames_held;
  assign frames_held = write_pointer_q - read_pointer_q;

  // INPUT STREAM
  // Runs are whole frames, so valid only falls after a frame_end.
  assert property (@(posedge clk) disable iff (!rst_n)
      pfb_fft_frame.valid && !pfb_fft_frame.frame_end |=> pfb_fft_frame.valid)
  else $error("input valid fell inside a frame");

  assert property (@(posedge clk) disable iff (!rst_n)
      pfb_fft_frame.valid && pfb_fft_frame.frame_start |-> ##(FRAME_CYCLES - 1) pfb_fft_frame.frame_end)
  else $error("input frame is not %0d beats long", FRAME_CYCLES);

  // A new run restarts the frame position, so every frame of the last run
  // must have left first.
  assert property (@(posedge clk) disable iff (!rst_n)
      pfb_fft_frame.valid && pfb_fft_frame.frame_start && !$past(
      pfb_fft_frame.valid
  ) |-> frames_held == 2'd0 && !fft_separate_frame.valid)
  else $error("run started while the previous run was still in the FFT");

  // TAG QUEUE
  assert property (@(posedge clk) disable iff (!rst_n)
      pfb_fft_frame.valid && pfb_fft_frame.frame_start |-> frames_held != 2'd3)
  else $error("tag queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
      fft_separate_frame.valid && fft_separate_frame.frame_start |-> frames_held != 2'd0)
  else $error("output frame without a queued tag");

  // OUTPUT STREAM
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_separate_frame.frame_start || fft_separate_frame.frame_end |-> fft_separate_frame.valid)
  else $error("output frame marker without valid");

  assert property (@(posedge clk) disable iff (!rst_n)
      fft_separate_frame.frame_start |-> ##(FRAME_CYCLES - 1) fft_separate_frame.frame_end)
  else $error("output frame is not %0d beats long", FRAME_CYCLES);

  assert property (@(posedge clk) disable iff (!rst_n)
      fft_separate_frame.valid && !fft_separate_frame.frame_end |=> fft_separate_frame.valid)
  else $error("output valid fell inside a frame");

  assert property (@(posedge clk) disable iff (!rst_n) fft_separate_frame.valid && !$past(
      fft_separate_frame.valid
  ) |-> fft_separate_frame.frame_start)
  else $error("output run does not begin with frame_start");

  // BUSY
  // The chain reads idle without fft_busy between a frame's last input beat
  // and its first output beat.
  assert property (@(posedge clk) disable iff (!rst_n)
      pfb_fft_frame.valid && pfb_fft_frame.frame_end |=> fft_busy)
  else $error("fft_busy low after a frame entered");

  assert property (@(posedge clk) disable iff (!rst_n)
      fft_separate_frame.valid && fft_separate_frame.frame_start |-> fft_busy)
  else $error("fft_busy low at a frame's first output beat");

endmodule
