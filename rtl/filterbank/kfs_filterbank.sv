// Filterbank: Stokes I channel and time sums, gain table, record control and search overlay.
module kfs_filterbank
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the fb_* fields are used here
    input  kfs_cfg_t                                 cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kfs_frame_t                               sk_filterbank_frame,
    input  kfs_power_channels_t                      sk_filterbank_power,
    input  kfs_table_req_t                           table_req,
    output kfs_table_rsp_t                           table_rsp,
    output kfs_record_ctrl_t                         filterbank_dma_ctrl,
    output logic                [    AXI_DATA_W-1:0] filterbank_dma_data,
    output kfs_header_t                              filterbank_dma_header,
    output logic                [CONFIG_COUNT_W-1:0] filterbank_ctrl_config_count,
    output logic                                     filterbank_busy,
    output kfs_fb_value_t                            filterbank_dedisp_value,
    /* verilator lint_off UNUSEDSIGNAL */  // address bits above the accumulator below full size
    input  kfs_overlay_req_t                         dedisp_filterbank_overlay,
    /* verilator lint_on UNUSEDSIGNAL */
    output kfs_overlay_rsp_t                         filterbank_dedisp_overlay
);

  // SIZES
  localparam int unsigned CHANNELS = CHANNELS_PER_CYCLE;
  localparam int unsigned PHASE_W = LOG2_POINTS - LOG2_LANES;  // beats per frame
  localparam int unsigned OUTPUT_W = LOG2_POINTS - 1;  // output channel index
  localparam int unsigned WORD_ADDR_W = LOG2_POINTS - 4;
  localparam int unsigned WORDS = 1 << WORD_ADDR_W;
  localparam int unsigned SLOTS = 8;  // output channels per RAM word
  localparam int unsigned VALUE_W = STOKES_I_W;
  localparam int unsigned SUM_W = 25;
  localparam int unsigned GROUP_SUM_W = VALUE_W + 6;
  localparam int unsigned ENTRY_W = 23;
  localparam int unsigned GAIN_W = 15;
  localparam int unsigned CHANNEL_LOG2_MAX = 6;
  localparam int unsigned ABORT_DELAY = 24;
  localparam int unsigned SEARCH_CHANNEL_LOG2_MIN = 4;  // overlay open from C = 16
  localparam logic [WORD_ADDR_W-1:0] LAST_WORD = '1;

  typedef struct packed {
    logic       enable;
    logic [2:0] channel_log2;
    logic [7:0] time_sum_m1;   // S - 1
    logic [1:0] bits;          // 0: 8, 1: 4, 2: 2 bits
    logic [4:0] shift;
  } fb_cfg_t;

  typedef struct packed {
    logic       enable;
    logic [2:0] channel_log2;
    logic [7:0] time_sum_m1;
    logic [1:0] bits;
    logic [4:0] shift;
    logic       first;         // first spectrum of a record
    logic       last;          // last spectrum of a record
  } frame_ctx_t;

  // CONFIGURATION COPY AND RESTART
  kfs_frame_t                      in_frame;
  logic                            in_start;
  logic                            in_end;
  logic                            in_valid_q;
  logic                            in_frame_open_q;
  logic                            loaded_q;
  logic       [CONFIG_COUNT_W-1:0] loaded_count_q;
  fb_cfg_t                         loaded_cfg_q;
  fb_cfg_t                         cfg_now;
  fb_cfg_t                         cfg_fresh;
  logic                            restart;
  logic                            run_end;
  logic                            frame_break;
  logic       [               7:0] spectrum_index_q;
  logic       [               7:0] spectrum_index_now;
  frame_ctx_t                      ctx_q;

  assign in_frame = sk_filterbank_frame;
  assign in_start = in_frame.valid & in_frame.frame_start;
  assign in_end = in_frame.valid & in_frame.frame_end;
  assign restart  = in_start & (~loaded_q | ~in_valid_q
                                | (in_frame.tag.config_count != loaded_count_q));

  // A frame that loses valid before its frame_end is broken.
  assign frame_break = in_frame_open_q & ~in_frame.valid;

  // Run end E, a commit or the loss of input valid
  assign run_end = in_valid_q & (~in_frame.valid | restart);

  always_comb begin
    cfg_fresh.enable = cfg.fb_enable;
    cfg_fresh.channel_log2 = (cfg.fb_channel_log2 > 3'(CHANNEL_LOG2_MAX))
                           ? 3'(CHANNEL_LOG2_MAX) : cfg.fb_channel_log2;
    if (cfg.fb_time_sum == '0) begin
      cfg_fresh.time_sum_m1 = '0;
    end else if (cfg.fb_time_sum > 9'd256) begin
      cfg_fresh.time_sum_m1 = 8'd255;
    end else begin
      cfg_fresh.time_sum_m1 = 8'(cfg.fb_time_sum - 1'b1);
    end
    cfg_fresh.bits = (cfg.fb_bits == 2'd3) ? 2'd2 : cfg.fb_bits;
    cfg_fresh.shift = cfg.fb_shift;

    cfg_now = restart ? cfg_fresh : loaded_cfg_q;
    if (restart || spectrum_index_q == loaded_cfg_q.time_sum_m1) begin
      spectrum_index_now = '0;
    end else begin
      spectrum_index_now = spectrum_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q       <= 1'b0;
      in_frame_open_q  <= 1'b0;
      loaded_q         <= 1'b0;
      loaded_count_q   <= '0;
      loaded_cfg_q     <= '0;
      spectrum_index_q <= '0;
    end else begin
      in_valid_q <= in_frame.valid;

      if (in_end || !in_frame.valid) begin
        in_frame_open_q <= 1'b0;
      end else if (in_start) begin
        in_frame_open_q <= 1'b1;
      end

      if (restart) begin
        loaded_q       <= 1'b1;
        loaded_count_q <= in_frame.tag.config_count;
        loaded_cfg_q   <= cfg_fresh;
      end

      if (in_start) begin
        spectrum_index_q <= spectrum_index_now;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q <= '0;
    end else if (in_start) begin
      ctx_q.enable       <= cfg_now.enable;
      ctx_q.channel_log2 <= cfg_now.channel_log2;
      ctx_q.time_sum_m1  <= cfg_now.time_sum_m1;
      ctx_q.bits         <= cfg_now.bits;
      ctx_q.shift        <= cfg_now.shift;
      ctx_q.first        <= spectrum_index_now == '0;
      ctx_q.last         <= spectrum_index_now == cfg_now.time_sum_m1;
    end
  end

  assign filterbank_ctrl_config_count = loaded_count_q;

  // STAGE 1, INPUT REGISTER
  logic                              s1_valid;
  logic                              s1_start;
  logic                              s1_end;
  logic                              s1_restart;
  logic                [PHASE_W-1:0] s1_phase;
  kfs_tag_t                          s1_tag;
  kfs_status_t                       s1_status;
  kfs_power_channels_t               s1_power;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid   <= 1'b0;
      s1_start   <= 1'b0;
      s1_end     <= 1'b0;
      s1_restart <= 1'b0;
      s1_phase   <= '0;
    end else begin
      s1_valid   <= in_frame.valid;
      s1_start   <= in_start;
      s1_end     <= in_end;
      s1_restart <= restart;
      if (in_start) begin
        s1_phase <= '0;
      end else if (in_frame.valid) begin
        s1_phase <= s1_phase + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    s1_tag    <= in_frame.tag;
    s1_status <= in_frame.status;
    s1_power  <= sk_filterbank_power;
  end

  // HEADER
  // Copy the finished header out on the record's last frame_end, so that it
  // stays stable while the beats drain and the next record starts summing.
  kfs_header_t header_sum_q;
  kfs_header_t header_out_q;
  kfs_header_t header_next;

  always_comb begin
    header_next = s1_start && ctx_q.first ? '0 : header_sum_q;
    if (s1_start && ctx_q.first) begin
      header_next.first_spectrum_hi = s1_tag.spectrum[SPECTRUM_W-1:32];
      header_next.first_spectrum_lo = s1_tag.spectrum[31:0];
      header_next.pps_count         = s1_tag.pps_count;
      header_next.sample_offset     = s1_tag.sample_offset;
      header_next.config_count      = s1_tag.config_count;
      header_next.flags.diode_on    = s1_tag.diode_on;
      header_next.flags.restart     = s1_restart;
      header_next.spectra           = 32'(ctx_q.time_sum_m1) + 32'd1;
      header_next.format            = {ctx_q.time_sum_m1, 3'b000, ctx_q.channel_log2, ctx_q.bits};
    end
    header_next.masked_channels = header_next.masked_channels + 32'($countones(s1_power.masked));
    if (s1_end) begin
      header_next.flags.zero_filled = header_next.flags.zero_filled | s1_status.zero_filled;
      header_next.flags.diode_transition = header_next.flags.diode_transition
                                         | s1_status.diode_transition;
      header_next.flags.fft_overflow = header_next.flags.fft_overflow | s1_status.fft_overflow;
      header_next.flags.saturation       = header_next.flags.saturation
                                         | (s1_status.saturation_count != '0);
      header_next.overflow_spectra = header_next.overflow_spectra + 32'(s1_status.fft_overflow);
      header_next.saturation_count = header_next.saturation_count + 32'(s1_status.saturation_count);
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      header_sum_q <= header_next;
    end
    if (s1_valid && s1_end && ctx_q.last && ctx_q.enable) begin
      header_out_q <= header_next;
    end
  end

  assign filterbank_dma_header = header_out_q;

  // STAGE 2, MASK AND PAIR SUMS
  logic                                   s2_valid;
  frame_ctx_t                             s2_ctx;
  logic       [ PHASE_W-1:0]              s2_phase;
  logic       [CHANNELS-1:0][VALUE_W-1:0] s2_value;
  logic       [         1:0][  VALUE_W:0] s2_pair;
  logic       [ VALUE_W+1:0]              s2_quad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic [CHANNELS-1:0][VALUE_W-1:0] value;
    for (int i = 0; i < CHANNELS; i++) begin
      value[i] = s1_power.masked[i] ? '0 : s1_power.stokes_i[i];
    end
    s2_value <= value;
    s2_pair[0] <= (VALUE_W + 1)'(value[0]) + (VALUE_W + 1)'(value[1]);
    s2_pair[1] <= (VALUE_W + 1)'(value[2]) + (VALUE_W + 1)'(value[3]);
    s2_quad    <= (VALUE_W + 2)'(value[0]) + (VALUE_W + 2)'(value[1])
                + (VALUE_W + 2)'(value[2]) + (VALUE_W + 2)'(value[3]);
    s2_ctx <= ctx_q;
    s2_phase <= s1_phase;
  end

  // STAGE 3, CHANNEL SUMS
  // At C of 8 and more one output channel spans C/4 beats and is summed in
  // group_sum_q.
  logic                                          s3_valid;
  logic                                          s3_emit;
  frame_ctx_t                                    s3_ctx;
  logic       [   OUTPUT_W-1:0]                  s3_output;
  logic       [   CHANNELS-1:0][GROUP_SUM_W-1:0] s3_sum;
  logic       [GROUP_SUM_W-1:0]                  group_sum_q;
  logic       [GROUP_SUM_W-1:0]                  group_sum_next;
  logic                                          group_first;
  logic                                          group_last;

  always_comb begin
    logic [PHASE_W-1:0] group_mask;
    group_mask     = PHASE_W'((1 << s2_ctx.channel_log2) >> 2) - 1'b1;
    group_first    = (s2_phase & group_mask) == '0;
    group_last     = (s2_phase & group_mask) == group_mask;
    group_sum_next = (group_first ? '0 : group_sum_q) + GROUP_SUM_W'(s2_quad);
  end

  always_ff @(posedge clk) begin
    if (s2_valid && s2_ctx.channel_log2 >= 3'd3) begin
      group_sum_q <= group_sum_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_emit  <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
      s3_emit  <= s2_valid & (s2_ctx.channel_log2 < 3'd3 | group_last);
    end
  end

  always_ff @(posedge clk) begin
    s3_ctx <= s2_ctx;
    s3_sum <= '0;
    case (s2_ctx.channel_log2)
      3'd0: begin
        for (int i = 0; i < CHANNELS; i++) begin
          s3_sum[i] <= GROUP_SUM_W'(s2_value[i]);
        end
        s3_output <= OUTPUT_W'({s2_phase, 2'b00});
      end
      3'd1: begin
        s3_sum[0] <= GROUP_SUM_W'(s2_pair[0]);
        s3_sum[1] <= GROUP_SUM_W'(s2_pair[1]);
        s3_output <= OUTPUT_W'({s2_phase, 1'b0});
      end
      3'd2: begin
        s3_sum[0] <= GROUP_SUM_W'(s2_quad);
        s3_output <= OUTPUT_W'(s2_phase);
      end
      default: begin
        s3_sum[0] <= group_sum_next;
        s3_output <= OUTPUT_W'(s2_phase >> (s2_ctx.channel_log2 - 3'd2));
      end
    endcase
  end

  // STAGE 4, ROUND OFF log2 C BITS
  logic                                   s4_valid;
  logic                                   s4_emit;
  frame_ctx_t                             s4_ctx;
  logic       [OUTPUT_W-1:0]              s4_output;
  logic       [CHANNELS-1:0][VALUE_W-1:0] s4_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
      s4_emit  <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
      s4_emit  <= s3_emit;
    end
  end

  always_ff @(posedge clk) begin
    logic [GROUP_SUM_W-1:0] half;
    half = (s3_ctx.channel_log2 == '0) ? '0 : GROUP_SUM_W'(1) << (s3_ctx.channel_log2 - 3'd1);
    for (int i = 0; i < CHANNELS; i++) begin
      s4_value[i] <= VALUE_W'((s3_sum[i] + half) >> s3_ctx.channel_log2);
    end
    s4_ctx    <= s3_ctx;
    s4_output <= s3_output;
  end

  // WORD ASSEMBLY
  logic [SLOTS-1:0][VALUE_W-1:0] word_q;
  logic [SLOTS-1:0][VALUE_W-1:0] word_next;
  logic                          word_complete;

  always_comb begin
    logic [2:0] slot;
    slot      = s4_output[2:0];
    word_next = word_q;
    case (s4_ctx.channel_log2)
      3'd0: begin
        for (int i = 0; i < CHANNELS; i++) begin
          word_next[{slot[2], 2'(i)}] = s4_value[i];
        end
        word_complete = slot[2];
      end
      3'd1: begin
        word_next[{slot[2:1], 1'b0}] = s4_value[0];
        word_next[{slot[2:1], 1'b1}] = s4_value[1];
        word_complete = &slot[2:1];
      end
      default: begin
        word_next[slot] = s4_value[0];
        word_complete   = &slot;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (s4_emit) begin
      word_q <= word_next;
    end
  end

  // WORD LAUNCH
  logic                                      launch_valid;
  frame_ctx_t                                launch_ctx;
  logic       [WORD_ADDR_W-1:0]              launch_word_addr;
  logic                                      launch_final;
  logic       [      SLOTS-1:0][VALUE_W-1:0] launch_word;

  logic                                      launch_next;
  logic       [WORD_ADDR_W-1:0]              launch_next_addr;

  assign launch_next      = s4_emit & word_complete & s4_ctx.enable;
  assign launch_next_addr = WORD_ADDR_W'(s4_output >> 3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_valid <= 1'b0;
    end else begin
      launch_valid <= launch_next;
    end
  end

  always_ff @(posedge clk) begin
    launch_ctx       <= s4_ctx;
    launch_word_addr <= launch_next_addr;
    launch_final     <= launch_next_addr == (LAST_WORD >> s4_ctx.channel_log2);
    launch_word      <= word_next;
  end

  // ACCUMULATOR RAM
  // Reads are issued one cycle before the launch, so that the word arrives at
  // r2 after the RAM read latency, and writes go four cycles after the
  // launch. Words are launched on every second cycle at most, always on the
  // same beat parity, so a read and a write never meet. The search overlay
  // gets the cycles that neither uses.
  logic                              acc_read;
  logic                              acc_write;
  logic [WORD_ADDR_W-1:0]            acc_write_addr;
  logic [      SLOTS-1:0][SUM_W-1:0] acc_write_data;
  logic [      SLOTS-1:0][SUM_W-1:0] acc_read_data;
  logic                              overlay_grant;
  logic [WORD_ADDR_W-1:0]            overlay_addr;

  if (RAM_READ_LATENCY != 3) begin : g_latency_check
    $error("kfs_filterbank: the RAM read stage is placed for a read latency of 3");
  end

  assign acc_read = launch_next & ~s4_ctx.first;
  assign overlay_addr = WORD_ADDR_W'(dedisp_filterbank_overlay.address);

  kfs_ram_sp #(
      .WIDTH(SLOTS * SUM_W),
      .DEPTH(WORDS)
  ) u_accumulator (
      .clk  (clk),
      .en   (acc_read | acc_write | overlay_grant),
      .we   (acc_write | (overlay_grant & dedisp_filterbank_overlay.write)),
      .addr (acc_write ? acc_write_addr : (acc_read ? launch_next_addr : overlay_addr)),
      .wdata(acc_write ? acc_write_data : dedisp_filterbank_overlay.wdata),
      .rdata(acc_read_data)
  );

  // SEARCH OVERLAY
  // Lowest priority. A request is served in its own cycle or not at all.
  logic [RAM_READ_LATENCY-1:0] overlay_read_q;

  assign overlay_grant = dedisp_filterbank_overlay.valid & loaded_cfg_q.enable
                       & (loaded_cfg_q.channel_log2 >= 3'(SEARCH_CHANNEL_LOG2_MIN)) & ~run_end
                       & ~acc_read & ~acc_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overlay_read_q <= '0;
    end else begin
      overlay_read_q <= {
        overlay_read_q[RAM_READ_LATENCY-2:0], overlay_grant & ~dedisp_filterbank_overlay.write
      };
    end
  end

  assign filterbank_dedisp_overlay.grant       = overlay_grant;
  assign filterbank_dedisp_overlay.rdata_valid = overlay_read_q[RAM_READ_LATENCY-1];
  assign filterbank_dedisp_overlay.rdata       = acc_read_data;

  // GAIN TABLE RAM
  logic                                gain_read;
  logic                                table_ram_en;
  logic                                table_ram_we;
  logic [WORD_ADDR_W-1:0]              table_ram_addr;
  logic [      SLOTS-1:0][ENTRY_W-1:0] table_ram_wdata;
  logic [      SLOTS-1:0][ENTRY_W-1:0] gain_read_data;

  assign gain_read = launch_next & s4_ctx.last;

  kfs_ram_sp #(
      .WIDTH(SLOTS * ENTRY_W),
      .DEPTH(WORDS)
  ) u_gain (
      .clk  (clk),
      .en   (gain_read | table_ram_en),
      .we   (~gain_read & table_ram_we),
      .addr (gain_read ? launch_next_addr : table_ram_addr),
      .wdata(table_ram_wdata),
      .rdata(gain_read_data)
  );

  // READ-MODIFY-WRITE PIPELINE
  logic                                      r1_valid;
  frame_ctx_t                                r1_ctx;
  logic       [WORD_ADDR_W-1:0]              r1_word_addr;
  logic                                      r1_final;
  logic       [      SLOTS-1:0][VALUE_W-1:0] r1_word;
  logic                                      r2_valid;
  frame_ctx_t                                r2_ctx;
  logic       [WORD_ADDR_W-1:0]              r2_word_addr;
  logic                                      r2_final;
  logic       [      SLOTS-1:0][VALUE_W-1:0] r2_word;
  logic                                      r3_valid;
  frame_ctx_t                                r3_ctx;
  logic       [WORD_ADDR_W-1:0]              r3_word_addr;
  logic                                      r3_final;
  logic       [      SLOTS-1:0][  SUM_W-1:0] r3_sum;
  logic       [      SLOTS-1:0][ENTRY_W-1:0] r3_gain;
  logic                                      r4_write;
  logic       [WORD_ADDR_W-1:0]              r4_word_addr;
  logic       [      SLOTS-1:0][  SUM_W-1:0] r4_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
      r2_valid <= 1'b0;
      r3_valid <= 1'b0;
      r4_write <= 1'b0;
    end else begin
      r1_valid <= launch_valid;
      r2_valid <= r1_valid;
      r3_valid <= r2_valid;
      r4_write <= r3_valid & ~r3_ctx.last;
    end
  end

  always_ff @(posedge clk) begin
    r1_ctx       <= launch_ctx;
    r1_word_addr <= launch_word_addr;
    r1_final     <= launch_final;
    r1_word      <= launch_word;

    r2_ctx       <= r1_ctx;
    r2_word_addr <= r1_word_addr;
    r2_final     <= r1_final;
    r2_word      <= r1_word;

    r3_ctx       <= r2_ctx;
    r3_word_addr <= r2_word_addr;
    r3_final     <= r2_final;
    r3_gain      <= gain_read_data;
    for (int i = 0; i < SLOTS; i++) begin
      r3_sum[i] <= (r2_ctx.first ? '0 : acc_read_data[i]) + SUM_W'(r2_word[i]);
    end

    r4_word_addr <= r3_word_addr;
    r4_sum       <= r3_sum;
  end

  assign acc_write      = r4_write;
  assign acc_write_addr = r4_word_addr;
  assign acc_write_data = r4_sum;

  // SERIALIZER
  // A finished word leaves as two beats of four output channels.
  logic                                      serial_valid;
  logic                                      serial_pending_q;
  logic       [WORD_ADDR_W-1:0]              serial_word_addr_q;
  logic                                      serial_final_q;
  frame_ctx_t                                serial_ctx_q;
  logic       [   CHANNELS-1:0][  SUM_W-1:0] serial_hold_sum_q;
  logic       [   CHANNELS-1:0][ENTRY_W-1:0] serial_hold_gain_q;
  logic       [   CHANNELS-1:0][  SUM_W-1:0] serial_sum;
  logic       [   CHANNELS-1:0][ENTRY_W-1:0] serial_gain;
  logic       [   CHANNELS-1:0][ GAIN_W-1:0] serial_gain_value;
  logic       [   CHANNELS-1:0][        7:0] serial_offset;
  logic       [WORD_ADDR_W-1:0]              serial_word_addr;
  logic                                      serial_final;
  /* verilator lint_off UNUSEDSIGNAL */  // only the output settings are read here
  frame_ctx_t                                serial_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      serial_half;
  logic                                      word_to_output;

  assign word_to_output = r3_valid & r3_ctx.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serial_pending_q <= 1'b0;
    end else begin
      serial_pending_q <= word_to_output;
    end
  end

  always_ff @(posedge clk) begin
    if (word_to_output) begin
      serial_hold_sum_q  <= r3_sum[SLOTS-1:CHANNELS];
      serial_hold_gain_q <= r3_gain[SLOTS-1:CHANNELS];
      serial_word_addr_q <= r3_word_addr;
      serial_final_q     <= r3_final;
      serial_ctx_q       <= r3_ctx;
    end
  end

  always_comb begin
    serial_valid     = word_to_output | serial_pending_q;
    serial_half      = ~word_to_output;
    serial_sum       = word_to_output ? r3_sum[CHANNELS-1:0] : serial_hold_sum_q;
    serial_gain      = word_to_output ? r3_gain[CHANNELS-1:0] : serial_hold_gain_q;
    serial_word_addr = word_to_output ? r3_word_addr : serial_word_addr_q;
    serial_final     = word_to_output ? r3_final : serial_final_q;
    serial_ctx       = word_to_output ? r3_ctx : serial_ctx_q;
    for (int i = 0; i < CHANNELS; i++) begin
      serial_gain_value[i] = serial_gain[i][GAIN_W-1:0];
      serial_offset[i]     = serial_gain[i][ENTRY_W-1:GAIN_W];
    end
  end

  // BROKEN FRAME
  // The abort request trails the broken frame by more than the pipeline
  // depth, so every beat already launched has left before it.
  logic [ABORT_DELAY-1:0] break_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      break_pipe <= '0;
    end else begin
      break_pipe <= {break_pipe[ABORT_DELAY-2:0], frame_break};
    end
  end

  // SEARCH TAP MARKS
  // The marks report the input one cycle late, beside the loaded settings.
  logic          tap_close_q;
  logic          tap_run_end_q;
  kfs_fb_value_t tap_marks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_close_q   <= 1'b0;
      tap_run_end_q <= 1'b0;
    end else begin
      tap_close_q   <= in_end & ctx_q.last & ctx_q.enable;
      tap_run_end_q <= run_end;
    end
  end

  always_comb begin
    tap_marks = '0;
    tap_marks.close = tap_close_q;
    tap_marks.restart = s1_restart;
    tap_marks.run_end = tap_run_end_q;
    tap_marks.enable = loaded_cfg_q.enable;
    tap_marks.channel_log2 = loaded_cfg_q.channel_log2;
    tap_marks.time_sum_m1 = loaded_cfg_q.time_sum_m1;
    tap_marks.bits = loaded_cfg_q.bits;
    tap_marks.first_spectrum = {header_out_q.first_spectrum_hi, header_out_q.first_spectrum_lo};
  end

  // OUTPUT
  logic pack_busy;

  kfs_filterbank_pack #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_pack (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .beat_valid             (serial_valid),
      .beat_sum               (serial_sum),
      .beat_gain              (serial_gain_value),
      .beat_offset            (serial_offset),
      .beat_group             (PHASE_W'({serial_word_addr, serial_half})),
      .beat_last              (serial_final & serial_half),
      .beat_bits              (serial_ctx.bits),
      .beat_shift             (serial_ctx.shift),
      .beat_channel_log2      (serial_ctx.channel_log2),
      .abort_request          (break_pipe[ABORT_DELAY-1]),
      .filterbank_dma_ctrl    (filterbank_dma_ctrl),
      .filterbank_dma_data    (filterbank_dma_data),
      .pack_busy              (pack_busy),
      .tap_marks              (tap_marks),
      .filterbank_dedisp_value(filterbank_dedisp_value)
  );

  assign filterbank_busy = s1_valid | s2_valid | s3_valid | s4_valid | launch_valid | r1_valid
                         | r2_valid | r3_valid | serial_pending_q | (|break_pipe) | pack_busy;

  // GAIN TABLE ACCESS
  kfs_filterbank_table #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .table_req    (table_req),
      .table_rsp    (table_rsp),
      .write_allowed(~loaded_cfg_q.enable | ~(in_frame.valid | filterbank_busy)),
      .port_busy    (gain_read),
      .ram_en       (table_ram_en),
      .ram_we       (table_ram_we),
      .ram_addr     (table_ram_addr),
      .ram_wdata    (table_ram_wdata),
      .ram_rdata    (gain_read_data)
  );

endmodule
