// Long integrator with single-buffered dumps to ring 0.
module kfs_integrator
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT
) (
    input  logic             clk,
    input  logic             rst_n,
    input  kfs_release_t     sk_integrator_release,
    output kfs_record_ctrl_t integrator_dma_ctrl,
    output kfs_dump_data_t   integrator_dma_data,
    output kfs_header_t      integrator_dma_header,
    output logic             integrator_busy
);

  localparam int unsigned PASS_BEAT_W = log2_block_cycles(LOG2_POINTS);
  localparam int unsigned WORD_W = LOG2_POINTS - 4;
  localparam int unsigned WORDS = 1 << WORD_W;
  localparam logic [RECORD_LENGTH_W-1:0] RecordLength =
      RECORD_LENGTH_W'(HEADER_BYTES + 9 * (1 << LOG2_POINTS));
  localparam int unsigned BLANK_W = 13;  // up to 4,096 SK blocks per integration

  typedef logic [CHANNELS_PER_CYCLE-1:0] channel_bits_t;

  // INPUT REGISTER
  kfs_release_t release_q;
  kfs_release_t release_data_q;
  logic release_valid_q;
  logic release_restart_q;
  logic release_stop_q;
  logic [PASS_BEAT_W-1:0] pass_beat_q;
  logic [PASS_BEAT_W-1:0] pass_beat;
  logic [PASS_BEAT_W-1:0] pass_beat_s0;  // beat at the input port, for the RAM read
  logic [WORD_W-1:0] word;
  logic [WORD_W-1:0] word_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q   <= 1'b0;
      release_restart_q <= 1'b0;
      release_stop_q    <= 1'b0;
    end else begin
      release_valid_q   <= sk_integrator_release.valid;
      release_restart_q <= sk_integrator_release.restart;
      release_stop_q    <= sk_integrator_release.stop;
    end
  end

  always_ff @(posedge clk) begin
    release_data_q <= sk_integrator_release;
  end

  always_comb begin
    release_q = release_data_q;
    release_q.valid = release_valid_q;
    release_q.restart = release_restart_q;
    release_q.stop = release_stop_q;
  end


  assign pass_beat = release_q.pass_start ? '0 : pass_beat_q + 1'b1;
  assign word = {release_q.block, pass_beat[PASS_BEAT_W-1:1]};
  assign pass_beat_s0 = sk_integrator_release.pass_start ? '0 : pass_beat + 1'b1;
  assign word_s0 = {sk_integrator_release.block, pass_beat_s0[PASS_BEAT_W-1:1]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_beat_q <= '0;
    end else if (release_q.valid) begin
      pass_beat_q <= pass_beat;
    end
  end

  // RECORD CONTROL
  logic record_open_q;
  logic dump_pass;
  logic record_first;
  logic record_last;
  logic dump_send;
  logic record_abort;
  logic run_end;
  logic single_block;
  logic record_pending_q;  // complete record whose dump has not begun
  logic record_lost;

  assign run_end = release_q.restart | release_q.stop;
  assign dump_pass = release_q.valid & release_q.integ_first & ~release_q.fresh;
  assign record_first = dump_pass & release_q.pass_start & (release_q.block == '0);
  assign record_last = release_q.pass_end & (release_q.block == '1);
  assign dump_send = dump_pass & (record_open_q | record_first);
  assign record_abort = run_end & record_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_open_q <= 1'b0;
    end else if (record_abort) begin
      record_open_q <= 1'b0;
    end else if (dump_send) begin
      record_open_q <= ~record_last;
    end
  end

  // LOST RECORD
  // With L = M the record is complete after block 15's pass, L/16 spectra
  // before block 0 opens it. A run that ends in between sends one start beat
  // with abort, which the DMA refuses and counts as a dropped record.
  assign single_block = release_q.integ_length == INTEG_LENGTH_W'(release_q.sk_m);
  assign record_lost  = run_end & record_pending_q & ~record_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_pending_q <= 1'b0;
    end else if (run_end) begin
      record_pending_q <= 1'b0;
    end else if (release_q.valid && record_last && single_block) begin
      record_pending_q <= 1'b1;
    end else if (record_first) begin
      record_pending_q <= 1'b0;
    end
  end

  // Dump control follows the beat to the RAM output
  kfs_record_ctrl_t dump_ctrl_q[2:4];
  logic [3:1] busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 2; s <= 4; s++) begin
        dump_ctrl_q[s] <= '0;
      end
      busy_q <= '0;
    end else begin
      dump_ctrl_q[2].valid <= dump_send | record_lost;
      dump_ctrl_q[2].record_start <= (dump_send & record_first) | record_lost;
      dump_ctrl_q[2].record_end <= dump_send & record_last;
      dump_ctrl_q[2].abort <= record_abort | record_lost;
      dump_ctrl_q[2].length <= RecordLength;
      dump_ctrl_q[3] <= dump_ctrl_q[2];
      dump_ctrl_q[4] <= dump_ctrl_q[3];
      busy_q <= {busy_q[2:1], release_q.valid | release_q.restart | release_q.stop};
    end
  end

  // INTEGRATOR RAM
  // Reads on even beats at the input port (stage 0), so that the word arrives
  // at stage 3 after the RAM read latency. Writes of both halves go on odd
  // beats at stage 6, an even distance from the read, so the two never meet
  // within a release stream.
  logic ram_read;
  logic ram_write;
  logic [WORD_W-1:0] ram_addr;
  kfs_dump_data_t [1:0] ram_wdata;
  kfs_dump_data_t [1:0] ram_rdata;
  kfs_dump_data_t old_s4;
  kfs_dump_data_t new_s5;
  kfs_dump_data_t new_s6;
  kfs_dump_data_t new_s7;
  logic [WORD_W-1:0] word_q[2:6];
  logic [6:2] odd_q;
  logic [6:2] valid_q;
  logic [5:2] first_q;
  kfs_release_channel_t [CHANNELS_PER_CYCLE-1:0] channel_q[2:4];

  if (RAM_READ_LATENCY != 3) begin : g_latency_check
    $error("kfs_integrator: the RAM read stage is placed for a read latency of 3");
  end

  assign ram_read  = sk_integrator_release.valid & ~pass_beat_s0[0];
  assign ram_write = valid_q[6] & odd_q[6] & ~ram_read;
  assign ram_addr  = ram_read ? word_s0 : word_q[6];
  assign ram_wdata = {new_s6, new_s7};

  kfs_ram_sp #(
      .WIDTH($bits(kfs_dump_data_t) * 2),
      .DEPTH(WORDS)
  ) u_ram (
      .clk  (clk),
      .en   (ram_read | ram_write),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[5:2], release_q.valid};
    end
  end

  always_ff @(posedge clk) begin
    word_q[2] <= word;
    odd_q[2] <= pass_beat[0];
    first_q[2] <= release_q.integ_first;
    channel_q[2] <= release_q.channel;
    for (int s = 3; s <= 6; s++) begin
      word_q[s] <= word_q[s-1];
      odd_q[s]  <= odd_q[s-1];
    end
    for (int s = 3; s <= 5; s++) begin
      first_q[s] <= first_q[s-1];
    end
    channel_q[3] <= channel_q[2];
    channel_q[4] <= channel_q[3];
    old_s4 <= ram_rdata[odd_q[3]];
  end

  // WORD UPDATE
  always_ff @(posedge clk) begin
    for (int i = 0; i < CHANNELS_PER_CYCLE; i++) begin
      if (first_q[4]) begin
        new_s5[i].xx <= INTEG_SUM_W'(channel_q[4][i].xx);
        new_s5[i].yy <= INTEG_SUM_W'(channel_q[4][i].yy);
        new_s5[i].xy_re <= INTEG_SUM_W'(channel_q[4][i].xy_re);
        new_s5[i].xy_im <= INTEG_SUM_W'(channel_q[4][i].xy_im);
        new_s5[i].flag_count <= FLAG_COUNT_W'(channel_q[4][i].flagged);
      end else begin
        new_s5[i].xx <= old_s4[i].xx + INTEG_SUM_W'(channel_q[4][i].xx);
        new_s5[i].yy <= old_s4[i].yy + INTEG_SUM_W'(channel_q[4][i].yy);
        new_s5[i].xy_re <= old_s4[i].xy_re + INTEG_SUM_W'(channel_q[4][i].xy_re);
        new_s5[i].xy_im <= old_s4[i].xy_im + INTEG_SUM_W'(channel_q[4][i].xy_im);
        new_s5[i].flag_count <= old_s4[i].flag_count + FLAG_COUNT_W'(channel_q[4][i].flagged);
      end
    end
    new_s6 <= new_s5;
    new_s7 <= new_s6;
  end

  // INTEGRATION COUNTS PER CHANNEL BLOCK
  typedef struct packed {
    logic [BLANK_W-1:0] blanked;
    logic [16:0]        diode_on;
    logic [31:0]        flagged;
    logic [31:0]        s2_saturated;
    logic               fresh;
  } integ_counts_t;

  integ_counts_t counts_q[CHANNEL_BLOCKS];
  kfs_tag_t block0_tag_q;
  logic [31:0] block0_overflow_q;
  logic [31:0] block0_saturation_q;
  logic [3:0] block0_flags_q;  // zero filled, transition, overflow, saturation
  integ_counts_t counts;
  integ_counts_t counts_next;
  logic [2:0] beat_flagged;
  logic [2:0] beat_saturated;
  channel_bits_t flagged_bits;
  channel_bits_t saturated_bits;
  logic pass_first;
  kfs_release_stats_t stats;
  logic [3:0] stats_flags;

  always_comb begin
    for (int i = 0; i < CHANNELS_PER_CYCLE; i++) begin
      flagged_bits[i]   = release_q.channel[i].flagged;
      saturated_bits[i] = release_q.channel[i].s2_saturated;
    end
  end

  assign beat_flagged = 3'($countones(flagged_bits));
  assign beat_saturated = 3'($countones(saturated_bits));
  assign pass_first = release_q.valid & release_q.pass_start;
  assign counts = counts_q[release_q.block];
  assign stats = release_q.stats;
  assign stats_flags = {
    stats.zero_filled, stats.diode_transition, stats.fft_overflow, stats.saturation
  };

  always_comb begin
    counts_next = counts;
    if (pass_first && release_q.integ_first) begin
      counts_next.blanked = BLANK_W'(release_q.blanked);
      counts_next.diode_on = release_q.blanked ? '0 : 17'(stats.diode_on_spectra);
      counts_next.flagged = 32'(beat_flagged);
      counts_next.s2_saturated = 32'(beat_saturated);
      counts_next.fresh = release_q.fresh;
    end else begin
      if (pass_first) begin
        counts_next.blanked = counts.blanked + BLANK_W'(release_q.blanked);
        counts_next.diode_on = counts.diode_on
                             + (release_q.blanked ? 17'd0 : 17'(stats.diode_on_spectra));
      end
      counts_next.flagged = counts.flagged + 32'(beat_flagged);
      counts_next.s2_saturated = counts.s2_saturated + 32'(beat_saturated);
    end
  end

  always_ff @(posedge clk) begin
    if (release_q.valid) begin
      counts_q[release_q.block] <= counts_next;
    end
    if (pass_first && release_q.block == '0) begin
      if (release_q.integ_first) begin
        block0_tag_q <= release_q.first_tag;
        block0_overflow_q <= 32'(stats.overflow_spectra);
        block0_saturation_q <= 32'(stats.saturation_count);
        block0_flags_q <= stats_flags;
      end else begin
        block0_overflow_q <= block0_overflow_q + 32'(stats.overflow_spectra);
        block0_saturation_q <= block0_saturation_q + 32'(stats.saturation_count);
        block0_flags_q <= block0_flags_q | stats_flags;
      end
    end
  end

  // HEADER
  // A dump pass first moves the finished integration's counts of its block
  // into the header, before the counts restart with the new block.
  kfs_header_t header_q;
  kfs_block_word_t block_word;

  assign block_word = '{blanked_blocks: 15'(counts.blanked), diode_on_spectra: counts.diode_on};

  always_ff @(posedge clk) begin
    if (pass_first && dump_send) begin
      if (record_first) begin
        header_q <= '0;
        header_q.first_spectrum_hi <= block0_tag_q.spectrum[SPECTRUM_W-1:32];
        header_q.first_spectrum_lo <= block0_tag_q.spectrum[31:0];
        header_q.pps_count <= block0_tag_q.pps_count;
        header_q.sample_offset <= block0_tag_q.sample_offset;
        header_q.config_count <= block0_tag_q.config_count;
        header_q.flags.diode_on <= block0_tag_q.diode_on;
        header_q.flags.zero_filled <= block0_flags_q[3];
        header_q.flags.diode_transition <= block0_flags_q[2];
        header_q.flags.fft_overflow <= block0_flags_q[1];
        header_q.flags.saturation <= block0_flags_q[0];
        header_q.flags.restart <= counts.fresh;
        header_q.spectra <= 32'(release_q.integ_length);
        header_q.overflow_spectra <= block0_overflow_q;
        header_q.saturation_count <= block0_saturation_q;
        header_q.flagged_blocks <= counts.flagged;
        header_q.blanked_blocks <= 32'(counts.blanked);
        header_q.reserved_14 <= counts.s2_saturated;
        header_q.block_word[0] <= block_word;
      end else begin
        header_q.flagged_blocks <= header_q.flagged_blocks + counts.flagged;
        header_q.blanked_blocks <= header_q.blanked_blocks + 32'(counts.blanked);
        header_q.reserved_14 <= header_q.reserved_14 + counts.s2_saturated;
        header_q.block_word[release_q.block] <= block_word;
      end
    end
  end

  // OUTPUTS
  assign integrator_dma_ctrl = dump_ctrl_q[4];
  assign integrator_dma_data = old_s4;
  assign integrator_dma_header = header_q;
  assign integrator_busy       = record_open_q | (|busy_q) | release_q.valid | release_q.restart
                               | release_q.stop;

endmodule
