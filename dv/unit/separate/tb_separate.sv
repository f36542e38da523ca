// Unit testbench for the reorder and separation, driven from vector files.
module tb_separate;
  import kfs_pkg::*;

  parameter int unsigned LOG2_POINTS = 10;

  localparam int unsigned FRAME_W = $bits(kfs_frame_t);
  localparam int unsigned DATA_IN_W = $bits(kfs_complex_lanes_t);
  localparam int unsigned VECTOR_W = 1 + FRAME_W + DATA_IN_W;  // reset, frame, data
  localparam int unsigned MAX_VECTORS = 1 << 16;
  localparam int unsigned DRAIN_CYCLES = (1 << (LOG2_POINTS - 3)) + 64;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DEVICE UNDER TEST
  kfs_frame_t         fft_separate_frame;
  kfs_complex_lanes_t fft_separate_data;
  kfs_frame_t         separate_stokes_frame;
  kfs_channels_t      separate_stokes_x;
  kfs_channels_t      separate_stokes_y;
  logic               separate_busy;

  kfs_separate #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fft_separate_frame   (fft_separate_frame),
      .fft_separate_data    (fft_separate_data),
      .separate_stokes_frame(separate_stokes_frame),
      .separate_stokes_x    (separate_stokes_x),
      .separate_stokes_y    (separate_stokes_y),
      .separate_busy        (separate_busy)
  );

  bind kfs_separate kfs_separate_checker #(.LOG2_POINTS(LOG2_POINTS)) u_checker (.*);

  // STIMULUS AND MONITOR
  logic [VECTOR_W-1:0] vectors[MAX_VECTORS];
  int unsigned vector_count;
  logic reset_request;
  int unsigned cycle;
  int output_file;
  string vector_path;
  string output_path;

  initial begin
    if (!$value$plusargs("vectors=%s", vector_path)) $fatal(1, "no +vectors");
    if (!$value$plusargs("count=%d", vector_count)) $fatal(1, "no +count");
    if (!$value$plusargs("out=%s", output_path)) $fatal(1, "no +out");
    if (vector_count > MAX_VECTORS) $fatal(1, "too many vectors");
    $readmemh(vector_path, vectors, 0, vector_count - 1);
    output_file = $fopen(output_path, "w");

    fft_separate_frame = '0;
    fft_separate_data = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (cycle = 0; cycle < vector_count + DRAIN_CYCLES; cycle++) begin
      if (separate_stokes_frame.valid) begin
        $fwrite(output_file, "%0d %x %x %x\n", cycle, separate_stokes_frame, separate_stokes_x,
                separate_stokes_y);
      end
      if (cycle < vector_count) begin
        {reset_request, fft_separate_frame, fft_separate_data} = vectors[cycle];
        rst_n = ~reset_request;
      end else begin
        fft_separate_frame = '0;
      end
      @(negedge clk);
    end

    if (separate_stokes_frame.valid) begin
      $display("FAIL: output valid still high after the drain");
      $fwrite(output_file, "HUNG\n");
    end
    $fclose(output_file);
    $finish;
  end

endmodule
