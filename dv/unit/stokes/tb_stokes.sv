// Unit testbench for the Stokes products, driven from vector files.
module tb_stokes;
  import kfs_pkg::*;

  localparam int unsigned FRAME_W = $bits(kfs_frame_t);
  localparam int unsigned CHANNELS_W = $bits(kfs_channels_t);
  localparam int unsigned VECTOR_W = 5 + FRAME_W + 2 * CHANNELS_W;
  localparam int unsigned MAX_VECTORS = 1 << 16;
  localparam int unsigned DRAIN_CYCLES = 32;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DEVICE UNDER TEST
  kfs_cfg_t             cfg;
  kfs_frame_t           separate_stokes_frame;
  kfs_channels_t        separate_stokes_x;
  kfs_channels_t        separate_stokes_y;
  kfs_frame_t           stokes_sk_frame;
  kfs_stokes_channels_t stokes_sk_data;
  logic                 stokes_ctrl_saturation_event;

  kfs_stokes u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .cfg                         (cfg),
      .separate_stokes_frame       (separate_stokes_frame),
      .separate_stokes_x           (separate_stokes_x),
      .separate_stokes_y           (separate_stokes_y),
      .stokes_sk_frame             (stokes_sk_frame),
      .stokes_sk_data              (stokes_sk_data),
      .stokes_ctrl_saturation_event(stokes_ctrl_saturation_event)
  );

  // STIMULUS AND MONITOR
  logic [VECTOR_W-1:0] vectors[MAX_VECTORS];
  int unsigned vector_count;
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

    // cfg starts random apart from the field under test
    for (int i = 0; i < $bits(kfs_cfg_t); i++) begin
      cfg[i] = 1'($urandom());
    end
    separate_stokes_frame = '0;
    separate_stokes_x = '0;
    separate_stokes_y = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (cycle = 0; cycle < vector_count + DRAIN_CYCLES; cycle++) begin
      if (stokes_sk_frame.valid || stokes_ctrl_saturation_event) begin
        $fwrite(output_file, "%0d %x %x %0d\n", cycle, stokes_sk_frame, stokes_sk_data,
                stokes_ctrl_saturation_event);
      end
      if (cycle < vector_count) begin
        {cfg.stokes_shift, separate_stokes_frame, separate_stokes_x, separate_stokes_y} =
            vectors[cycle];
      end else begin
        separate_stokes_frame = '0;
      end
      @(negedge clk);
    end
    $fclose(output_file);
    $finish;
  end

endmodule
