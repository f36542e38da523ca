// FFT unit testbench, driven by a stimulus file and logging every output beat.
module tb_fft;
  import kfs_pkg::*;

  parameter int unsigned LOG2_POINTS = 10;
  localparam int unsigned FRAME_CYCLES = 1 << (LOG2_POINTS - LOG2_LANES);

  logic                                    clk;
  logic                                    rst_n;
  kfs_cfg_t                                cfg;
  kfs_frame_t                              pfb_fft_frame;
  kfs_complex_lanes_t                      pfb_fft_data;
  kfs_frame_t                              fft_separate_frame;
  kfs_complex_lanes_t                      fft_separate_data;
  logic               [FFT_STAGES_MAX-1:0] fft_ctrl_overflow;
  logic                                    fft_busy;

  kfs_fft #(
      .LOG2_POINTS(LOG2_POINTS)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .pfb_fft_frame     (pfb_fft_frame),
      .pfb_fft_data      (pfb_fft_data),
      .fft_separate_frame(fft_separate_frame),
      .fft_separate_data (fft_separate_data),
      .fft_ctrl_overflow (fft_ctrl_overflow),
      .fft_busy          (fft_busy)
  );

  // The tag queue pointers live in the frame submodule
  bind kfs_fft_frame kfs_fft_checker #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_checker (
      .clk               (clk),
      .rst_n             (rst_n),
      .pfb_fft_frame     (pfb_fft_frame),
      .fft_separate_frame(fft_separate_frame),
      .write_pointer_q   (write_pointer_q),
      .read_pointer_q    (read_pointer_q),
      .fft_busy          (fft_busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned edge_count = 0;
  always @(posedge clk) edge_count++;

  // STIMULUS
  string       stimulus_path;
  string       output_path;
  int          stimulus_file;
  int          output_file;
  int unsigned errors = 0;
  bit          stimulus_done = 0;

  initial begin
    if (!$value$plusargs("stimulus=%s", stimulus_path)) stimulus_path = "stimulus.txt";
    if (!$value$plusargs("output=%s", output_path)) output_path = "output.txt";
    stimulus_file = $fopen(stimulus_path, "r");
    output_file   = $fopen(output_path, "w");
    if (stimulus_file == 0 || output_file == 0) begin
      $display("FAIL cannot open %s or %s", stimulus_path, output_path);
      $fatal(1);
    end

    cfg = '0;
    pfb_fft_frame = '0;
    pfb_fft_data = '0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      logic [31:0] field[23];
      int count;
      @(negedge clk);
      count = $fscanf(
          stimulus_file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          field[0],
          field[1],
          field[2],
          field[3],
          field[4],
          field[5],
          field[6],
          field[7],
          field[8],
          field[9],
          field[10],
          field[11],
          field[12],
          field[13],
          field[14],
          field[15],
          field[16],
          field[17],
          field[18],
          field[19],
          field[20],
          field[21],
          field[22]
      );
      if (count != 23) break;
      pfb_fft_frame = '0;
      pfb_fft_frame.valid = field[0][0];
      pfb_fft_frame.frame_start = field[1][0];
      pfb_fft_frame.frame_end = field[2][0];
      pfb_fft_frame.tag.config_count = CONFIG_COUNT_W'(field[3]);
      pfb_fft_frame.tag.spectrum = SPECTRUM_W'(field[4]);
      pfb_fft_frame.status.zero_filled = field[5][0];
      cfg.fft_shift = FFT_STAGES_MAX'(field[6]);
      for (int lane = 0; lane < LANES; lane++) begin
        pfb_fft_data[lane].re = DATA_W'(field[7+2*lane]);
        pfb_fft_data[lane].im = DATA_W'(field[8+2*lane]);
      end
      if (pfb_fft_frame.valid && pfb_fft_frame.frame_start) begin
        $fdisplay(output_file, "I %0d", edge_count);
      end
    end
    pfb_fft_frame = '0;
    stimulus_done = 1;
  end

  // MONITOR
  logic        [FFT_STAGES_MAX-1:0] sticky = '0;
  logic                             output_valid_q = 1'b0;
  int unsigned                      beats_in_frame = 0;
  int unsigned                      frames_out = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      sticky |= fft_ctrl_overflow;
      if (fft_separate_frame.valid) begin
        string line;
        line = $sformatf(
            "B %0d %0d %0d %0x %0d %0d",
            edge_count,
            fft_separate_frame.frame_start,
            fft_separate_frame.frame_end,
            fft_separate_frame.tag.spectrum,
            fft_separate_frame.status.fft_overflow,
            fft_separate_frame.status.zero_filled
        );
        for (int lane = 0; lane < LANES; lane++) begin
          logic [DATA_W-1:0] part_re;
          logic [DATA_W-1:0] part_im;
          part_re = fft_separate_data[lane].re;
          part_im = fft_separate_data[lane].im;
          line = {line, $sformatf(" %05x %05x", part_re, part_im)};
        end
        $fdisplay(output_file, "%s", line);
        beats_in_frame = fft_separate_frame.frame_start ? 1 : beats_in_frame + 1;
        if (fft_separate_frame.frame_end) begin
          if (beats_in_frame != FRAME_CYCLES) begin
            $display("ERROR output frame of %0d beats", beats_in_frame);
            errors++;
          end
          frames_out++;
        end
      end
      // End of a run: report and clear the overflow pulses seen in it
      if (output_valid_q && !fft_separate_frame.valid) begin
        $fdisplay(output_file, "S %05x", sticky);
        sticky = '0;
      end
      output_valid_q = fft_separate_frame.valid;
    end
  end

  // END AND WATCHDOG
  initial begin
    int unsigned idle = 0;
    wait (stimulus_done);
    while (idle < 4 * FRAME_CYCLES + 400) begin
      @(negedge clk);
      idle = fft_separate_frame.valid ? 0 : idle + 1;
    end
    if (fft_separate_frame.valid) begin
      $display("ERROR watchdog: output still valid");
      errors++;
    end
    $fclose(output_file);
    if (errors == 0) begin
      $display("PASS fft testbench LOG2_POINTS=%0d, %0d frames out, %0d cycles", LOG2_POINTS,
               frames_out, edge_count);
      $finish;
    end else begin
      $display("FAIL fft testbench LOG2_POINTS=%0d, %0d errors", LOG2_POINTS, errors);
      $fatal(1);
    end
  end

  // A hung simulation ends as a failure after a fixed number of cycles
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  always @(posedge clk) begin
    if (edge_count > WATCHDOG_CYCLES) begin
      $display("FAIL fft testbench watchdog after %0d cycles", edge_count);
      $fatal(1);
    end
  end

endmodule
