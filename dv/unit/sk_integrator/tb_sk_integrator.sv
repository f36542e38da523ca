// Testbench driving random Stokes frames through the SK unit and the integrator.
// File fields are read into plain integers, and the filterbank tag is logged in part.
/* verilator lint_off UNUSEDSIGNAL */
module tb_sk_integrator
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = 10
);

  localparam int unsigned FRAME_BEATS = 1 << (LOG2_POINTS - LOG2_LANES);
  localparam int unsigned MAX_CONFIGS = 16;

  logic clk;
  logic rst_n;
  logic logging;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT
  kfs_cfg_t                   cfg;
  kfs_frame_t                 stokes_sk_frame;
  kfs_stokes_channels_t       stokes_sk_data;
  kfs_release_t               sk_integrator_release;
  kfs_frame_t                 sk_filterbank_frame;
  kfs_power_channels_t        sk_filterbank_power;
  logic                 [4:0] sk_ctrl_flagged_event;
  kfs_record_ctrl_t           integrator_dma_ctrl;
  kfs_dump_data_t             integrator_dma_data;
  kfs_header_t                integrator_dma_header;
  logic                       integrator_busy;

  kfs_sk #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_sk (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .stokes_sk_frame      (stokes_sk_frame),
      .stokes_sk_data       (stokes_sk_data),
      .sk_integrator_release(sk_integrator_release),
      .sk_filterbank_frame  (sk_filterbank_frame),
      .sk_filterbank_power  (sk_filterbank_power),
      .sk_ctrl_flagged_event(sk_ctrl_flagged_event)
  );

  kfs_integrator #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_integrator (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sk_integrator_release(sk_integrator_release),
      .integrator_dma_ctrl  (integrator_dma_ctrl),
      .integrator_dma_data  (integrator_dma_data),
      .integrator_dma_header(integrator_dma_header),
      .integrator_busy      (integrator_busy)
  );

  // CHECKERS
  bind kfs_sk_control kfs_sk_checker #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_sk_checker (
      .clk         (clk),
      .rst_n       (rst_n),
      .frame_s1    (frame_q[1]),
      .ctrl_s2     (ctrl_s2),
      .pass_push_s2(pass_push_s2),
      .queue_pop   (queue_pop),
      .sum_read    (sum_read),
      .ctrl_s5     (ctrl_q[5]),
      .ctrl_s13    (ctrl_q[13])
  );

  bind kfs_integrator kfs_integrator_checker #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_integrator_checker (
      .clk       (clk),
      .rst_n     (rst_n),
      .release_s1(release_q),
      .dma_ctrl  (integrator_dma_ctrl)
  );

  // STIMULUS HASH
  function automatic int unsigned mix(input int unsigned value);
    int unsigned x;
    x = value;
    x = x ^ (x >> 16);
    x = x * 32'h7feb352d;
    x = x ^ (x >> 15);
    x = x * 32'h846ca68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic int gauss(input int unsigned r);
    return int'(r & 255) + int'((r >> 8) & 255) + int'((r >> 16) & 255) + int'(r >> 24) - 510;
  endfunction

  function automatic int clamp(input longint value, input longint low, input longint high);
    if (value < low) return int'(low);
    if (value > high) return int'(high);
    return int'(value);
  endfunction

  function automatic kfs_stokes_t stokes(input int unsigned seed, input int unsigned spectrum,
                                         input int unsigned channel, input int level,
                                         input int mode);
    int unsigned key;
    int unsigned r5;
    longint xr, xi, yr, yi;
    kfs_stokes_t value;
    key = mix(seed ^ mix(spectrum ^ mix(channel)));
    xr  = longint'(gauss(mix(key ^ 1)));
    xi  = longint'(gauss(mix(key ^ 2)));
    yr  = longint'(gauss(mix(key ^ 3)));
    yi  = longint'(gauss(mix(key ^ 4)));
    r5  = mix(key ^ 5);
    if (channel % 8 == 0) begin
      xr = 200;
      xi = 0;
      yr = 150;
      yi = 50;
    end else if (channel % 8 == 1 && (r5 & 15) == 0) begin
      xr = xr * 4;
      xi = xi * 4;
      yr = yr * 4;
      yi = yi * 4;
    end
    value.xx = 16'(clamp((xr * xr + xi * xi) >>> level, 0, 65535));
    value.yy = 16'(clamp((yr * yr + yi * yi) >>> level, 0, 65535));
    value.xy_re = 16'(clamp((xr * yr + xi * yi) >>> level, -32768, 32767));
    value.xy_im = 16'(clamp((xi * yr - xr * yi) >>> level, -32768, 32767));
    if (mode == 1) value.xy_im = 16'sd1;
    return value;
  endfunction

  // CONFIGURATIONS
  int config_m[MAX_CONFIGS];
  int config_shift[MAX_CONFIGS];
  int config_t_lo[MAX_CONFIGS];
  int config_t_hi[MAX_CONFIGS];
  int config_l[MAX_CONFIGS];

  // OUTPUT FILES
  int record_file;
  int power_file;
  int dump_power;
  longint unsigned flagged_total;
  longint unsigned cycle;
  longint unsigned max_cycles;

  initial begin
    cycle = 0;
    flagged_total = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Fields are logged by name, so the comparison does not depend on the
  // packing of the header struct.
  task automatic log_header(input kfs_header_t header);
    kfs_header_flags_t flags;
    logic [31:0] unused;
    flags = header.flags;
    unused = header.masked_channels | header.reserved_15 | header.drop_count | header.length
           | 32'(header.format) | 32'(header.magic) | 32'(header.version) | 32'(header.record_type)
           | 32'(flags.reserved);
    $fwrite(record_file, "E %0d %0d %0d %0d", {header.first_spectrum_hi, header.first_spectrum_lo},
            header.pps_count, header.sample_offset, header.config_count);
    $fwrite(record_file, " %0d %0d %0d %0d %0d %0d", flags.diode_on, flags.zero_filled,
            flags.diode_transition, flags.fft_overflow, flags.saturation, flags.restart);
    $fwrite(record_file, " %0d %0d %0d %0d %0d %0d %0d", header.spectra, header.overflow_spectra,
            header.saturation_count, header.flagged_blocks, header.blanked_blocks,
            header.reserved_14, unused);
    for (int c = 0; c < CHANNEL_BLOCKS; c++) begin
      $fwrite(record_file, " %0d %0d", header.block_word[c].blanked_blocks,
              header.block_word[c].diode_on_spectra);
    end
    $fwrite(record_file, "\n");
  endtask

  always @(posedge clk) begin
    if (logging) begin
      flagged_total <= flagged_total + 64'(sk_ctrl_flagged_event);
      // A valid beat with abort is a lost record, refused by the DMA
      if (integrator_dma_ctrl.abort && integrator_dma_ctrl.valid) begin
        $fdisplay(record_file, "L %0d %0d %0d", integrator_dma_ctrl.record_start,
                  integrator_dma_ctrl.record_end, integrator_dma_ctrl.length);
      end else if (integrator_dma_ctrl.abort) begin
        $fdisplay(record_file, "A");
      end
      if (integrator_dma_ctrl.valid && !integrator_dma_ctrl.abort) begin
        if (integrator_dma_ctrl.record_start) begin
          $fdisplay(record_file, "S %0d", integrator_dma_ctrl.length);
        end
        $fdisplay(record_file, "D %h", integrator_dma_data);
        if (integrator_dma_ctrl.record_end) begin
          log_header(integrator_dma_header);
        end
      end
      if (dump_power != 0 && sk_filterbank_frame.valid) begin
        if (sk_filterbank_frame.frame_start) begin
          $fdisplay(power_file, "F %h", sk_filterbank_frame.tag.spectrum);
        end
        $fdisplay(power_file, "%h %h", sk_filterbank_power.masked, sk_filterbank_power.stokes_i);
      end
    end
  end

  // FRAME PLAYER
  initial begin
    string dir;
    int config_file;
    int frame_file;
    int summary_file;
    int count;
    int index, m, shift, t_lo, t_hi, l;
    int gap, config_index, level, mode;
    longint unsigned spectrum;
    int unsigned pps, offset, config_count, diode, zero_filled, switching, overflow, saturation;
    int unsigned seed;

    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 64'd100_000_000;
    dump_power  = $test$plusargs("power") ? 1 : 0;

    config_file = $fopen({dir, "/configs.txt"}, "r");
    frame_file  = $fopen({dir, "/frames.txt"}, "r");
    if (config_file == 0 || frame_file == 0) $fatal(1, "missing input files in %s", dir);
    while ($fscanf(
        config_file, "%d %d %d %d %d %d", index, m, shift, t_lo, t_hi, l
    ) == 6) begin
      config_m[index] = m;
      config_shift[index] = shift;
      config_t_lo[index] = t_lo;
      config_t_hi[index] = t_hi;
      config_l[index] = l;
    end
    record_file = $fopen({dir, "/rtl_records.txt"}, "w");
    power_file = $fopen({dir, "/rtl_power.txt"}, "w");

    cfg = kfs_cfg_t'({$bits(kfs_cfg_t) / 32 + 1{$urandom}});
    stokes_sk_frame = '0;
    rst_n = 1'b0;
    logging = 1'b0;
    stokes_sk_data = kfs_stokes_channels_t'({$bits(kfs_stokes_channels_t) / 32 + 1{$urandom}});
    repeat (5) @(posedge clk);
    rst_n   <= 1'b1;
    logging <= 1'b1;
    repeat (3) @(posedge clk);

    forever begin
      count = $fscanf(
          frame_file,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d",
          gap,
          config_index,
          spectrum,
          pps,
          offset,
          config_count,
          diode,
          zero_filled,
          switching,
          overflow,
          saturation,
          level,
          mode
      );
      if (count != 13) break;
      repeat (gap) begin
        stokes_sk_frame <= kfs_frame_t'({$bits(kfs_frame_t) / 32 + 1{$urandom}});
        stokes_sk_frame.valid <= 1'b0;
        stokes_sk_data <= kfs_stokes_channels_t'({$bits(kfs_stokes_channels_t) / 32 + 1{$urandom}});
        @(posedge clk);
      end
      cfg.sk_m <= 9'(config_m[config_index]);
      cfg.sk_s2_shift <= 5'(config_shift[config_index]);
      cfg.sk_t_lo <= 16'(config_t_lo[config_index]);
      cfg.sk_t_hi <= 16'(config_t_hi[config_index]);
      cfg.integ_length <= 17'(config_l[config_index]);
      for (int beat = 0; beat < FRAME_BEATS; beat++) begin
        kfs_frame_t frame;
        kfs_stokes_channels_t data;
        frame = kfs_frame_t'({$bits(kfs_frame_t) / 32 + 1{$urandom}});
        frame.valid = 1'b1;
        frame.frame_start = (beat == 0);
        frame.frame_end = (beat == FRAME_BEATS - 1);
        if (beat == 0) begin
          frame.tag.spectrum = SPECTRUM_W'(spectrum);
          frame.tag.pps_count = pps;
          frame.tag.sample_offset = offset;
          frame.tag.config_count = CONFIG_COUNT_W'(config_count);
          frame.tag.diode_on = diode[0];
        end
        if (beat == FRAME_BEATS - 1) begin
          frame.status.zero_filled = zero_filled[0];
          frame.status.diode_transition = switching[0];
          frame.status.fft_overflow = overflow[0];
          frame.status.saturation_count = 16'(saturation);
        end
        for (int i = 0; i < CHANNELS_PER_CYCLE; i++) begin
          data[i] = stokes(seed, 32'(spectrum), 32'(4 * beat + i), level, mode);
        end
        stokes_sk_frame <= frame;
        stokes_sk_data  <= data;
        @(posedge clk);
      end
    end

    stokes_sk_frame.valid <= 1'b0;
    repeat (200) @(posedge clk);
    summary_file = $fopen({dir, "/rtl_summary.txt"}, "w");
    $fdisplay(summary_file, "FLAGGED %0d", flagged_total);
    $fdisplay(summary_file, "BUSY %0d", integrator_busy);
    $fdisplay(summary_file, "CYCLES %0d", cycle);
    $fclose(summary_file);
    $fclose(record_file);
    $fclose(power_file);
    $display("simulation done at cycle %0d", cycle);
    $finish;
  end

endmodule
