// Formal harness for the search overlay port of the filterbank accumulator.
module kfs_dedisp_formal_overlay
  import kfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kfs_cfg_t                                  cfg,
    input kfs_frame_t                                sk_filterbank_frame,
    input kfs_power_channels_t                       sk_filterbank_power,
    input kfs_table_req_t                            table_req,
    input kfs_overlay_req_t                          request,              // free search requester
    input logic                [LOG2_POINTS_MIN-5:0] watched_word          // free constant
);

  localparam int unsigned LOG2_POINTS = LOG2_POINTS_MIN;
  localparam int unsigned WORD_ADDR_W = LOG2_POINTS - 4;
  localparam int unsigned REGION_FIRST = 1 << (LOG2_POINTS - 8);  // N/256
  localparam int unsigned REGION_END = 1 << (LOG2_POINTS - 4);  // N/16
  localparam int unsigned FRAME_BEATS = 1 << (LOG2_POINTS - 3);

  // DESIGN
  kfs_table_rsp_t                        table_rsp;
  kfs_record_ctrl_t                      filterbank_dma_ctrl;
  logic             [    AXI_DATA_W-1:0] filterbank_dma_data;
  kfs_header_t                           filterbank_dma_header;
  logic             [CONFIG_COUNT_W-1:0] filterbank_ctrl_config_count;
  logic                                  filterbank_busy;
  kfs_fb_value_t                         value;
  kfs_overlay_rsp_t                      response;

  kfs_filterbank #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_filterbank (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .cfg                         (cfg),
      .sk_filterbank_frame         (sk_filterbank_frame),
      .sk_filterbank_power         (sk_filterbank_power),
      .table_req                   (table_req),
      .table_rsp                   (table_rsp),
      .filterbank_dma_ctrl         (filterbank_dma_ctrl),
      .filterbank_dma_data         (filterbank_dma_data),
      .filterbank_dma_header       (filterbank_dma_header),
      .filterbank_ctrl_config_count(filterbank_ctrl_config_count),
      .filterbank_busy             (filterbank_busy),
      .filterbank_dedisp_value     (value),
      .dedisp_filterbank_overlay   (request),
      .filterbank_dedisp_overlay   (response)
  );

  // Datapath and RAM port, by name inside the unit
  logic                   datapath_read;
  logic                   datapath_write;
  logic [WORD_ADDR_W-1:0] datapath_read_word;
  logic [WORD_ADDR_W-1:0] datapath_write_word;
  logic                   ram_en;
  logic                   ram_we;
  logic [WORD_ADDR_W-1:0] ram_addr;
  logic [          199:0] ram_wdata;

  assign datapath_read       = u_filterbank.acc_read;
  assign datapath_write      = u_filterbank.acc_write;
  assign datapath_read_word  = u_filterbank.launch_next_addr;
  assign datapath_write_word = u_filterbank.acc_write_addr;
  assign ram_en              = u_filterbank.u_accumulator.en;
  assign ram_we              = u_filterbank.u_accumulator.we;
  assign ram_addr            = u_filterbank.u_accumulator.addr;
  assign ram_wdata           = u_filterbank.u_accumulator.wdata;

  // RESET
  // The harness starts in reset and may reset again on any cycle.
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // LOADED SETTINGS
  // Rebuilt from the input by the restart rule of the Filterbank note.
  kfs_frame_t                      in_frame;
  logic                            twin_valid_q;
  logic                            twin_loaded_q;
  logic       [CONFIG_COUNT_W-1:0] twin_count_q;
  logic                            twin_enable_q;
  logic       [               2:0] twin_channel_log2_q;
  logic                            twin_restart;
  logic                            twin_run_end;
  logic                            twin_open;

  assign in_frame = sk_filterbank_frame;
  assign twin_restart = in_frame.valid && in_frame.frame_start
                     && (!twin_loaded_q || !twin_valid_q
                         || (in_frame.tag.config_count != twin_count_q));
  assign twin_run_end = twin_valid_q && (!in_frame.valid || twin_restart);
  assign twin_open = twin_enable_q && (twin_channel_log2_q >= 3'd4);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      twin_valid_q        <= 1'b0;
      twin_loaded_q       <= 1'b0;
      twin_count_q        <= '0;
      twin_enable_q       <= 1'b0;
      twin_channel_log2_q <= '0;
    end else begin
      twin_valid_q <= in_frame.valid;
      if (twin_restart) begin
        twin_loaded_q       <= 1'b1;
        twin_count_q        <= in_frame.tag.config_count;
        twin_enable_q       <= cfg.fb_enable;
        twin_channel_log2_q <= (cfg.fb_channel_log2 > 3'd6) ? 3'd6 : cfg.fb_channel_log2;
      end
    end
  end

  // FRAME STREAM
  // Frames of N/8 beats with frame_start and frame_end on the first and last
  // beat, valid only inside a frame, and a frame broken only by the loss of
  // valid. After a broken frame the next one starts 25 cycles or more after
  // the first cycle without valid (Filterbank note, Records).
  localparam int unsigned BREAK_GAP = 25;

  logic                           frame_open_q;
  logic [$clog2(FRAME_BEATS)-1:0] beat_q;
  logic [$clog2(BREAK_GAP+1)-1:0] since_break_q;  // held at BREAK_GAP

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_open_q  <= 1'b0;
      beat_q        <= '0;
      since_break_q <= ($clog2(BREAK_GAP + 1))'(BREAK_GAP);
    end else begin
      if (!in_frame.valid || in_frame.frame_end) begin
        frame_open_q <= 1'b0;
        beat_q       <= '0;
      end else begin
        frame_open_q <= 1'b1;
        beat_q       <= beat_q + 1'b1;
      end
      if (frame_open_q && !in_frame.valid) begin
        since_break_q <= ($clog2(BREAK_GAP + 1))'(1);
      end else if (since_break_q < ($clog2(BREAK_GAP + 1))'(BREAK_GAP)) begin
        since_break_q <= since_break_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && !first_cycle && in_frame.valid) begin
      assume (in_frame.frame_start == !frame_open_q);
      assume (in_frame.frame_end == (beat_q == '1));
      assume (!in_frame.frame_start || (since_break_q == ($clog2(BREAK_GAP + 1))'(BREAK_GAP)));
    end
  end

  // GRANTED READS
  logic                        granted_read;
  logic [RAM_READ_LATENCY-1:0] granted_read_q;

  assign granted_read = response.grant && !request.write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted_read_q <= '0;
    end else begin
      granted_read_q <= {granted_read_q[RAM_READ_LATENCY-2:0], granted_read};
    end
  end

  // PORT PROPERTIES
  // These hold for any requester.
  logic settled;

  assign settled = !first_cycle && rst_n;

`ifndef OVERLAY_FORMAL_DATA
  always_comb begin
    if (settled) begin
      grant_requested : assert (!response.grant || request.valid);
      grant_no_datapath : assert (!response.grant || (!datapath_read && !datapath_write));
      grant_open : assert (!response.grant || (twin_open && !twin_run_end));
      free_cycle_granted :
      assert (!(request.valid && !datapath_read && !datapath_write && twin_open && !twin_run_end)
              || response.grant);
      port_datapath_read :
      assert (!datapath_read || (ram_en && !ram_we && (ram_addr == datapath_read_word)));
      port_datapath_write :
      assert (!datapath_write || (ram_en && ram_we && (ram_addr == datapath_write_word)
                                  && (ram_wdata == u_filterbank.acc_write_data)));
      port_grant :
      assert (!response.grant || (ram_en && (ram_we == request.write)
                                  && (ram_addr == WORD_ADDR_W'(request.address))
                                  && (!request.write || (ram_wdata == request.wdata))));
      port_idle : assert (datapath_read || datapath_write || response.grant || !ram_en);
      read_data_valid : assert (response.rdata_valid == granted_read_q[RAM_READ_LATENCY-1]);
    end
  end
`endif

`ifdef OVERLAY_FORMAL_DATA
  // SEARCH RULES
  // The search keeps to its region and makes no request from the cycle of a
  // restart mark to the seventh cycle after it, so none before E_r + 9
  // (Transient search note, Overlay port use).
  localparam int unsigned RESTART_QUIET = 8;

  logic [3:0] since_restart_q;  // cycles since the last restart mark, held at 15

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_restart_q <= '1;
    end else if (value.restart) begin
      since_restart_q <= 4'd1;
    end else if (since_restart_q != '1) begin
      since_restart_q <= since_restart_q + 1'b1;
    end
  end

  always_comb begin
    if (request.valid) begin
      assume ((request.address >= OVERLAY_ADDR_W'(REGION_FIRST))
              && (request.address < OVERLAY_ADDR_W'(REGION_END)));
      assume (!value.restart && (since_restart_q >= 4'(RESTART_QUIET)));
    end
  end

  // SEARCH WRITES AND DATAPATH READS
  // The watched word is marked when the search writes it and cleared when the
  // datapath writes it. The datapath must never read it while marked.
  logic [WORD_ADDR_W-1:0] watched_q;
  logic                   search_owns_q;

  always_ff @(posedge clk) begin
    watched_q <= watched_word;
  end

  always_comb begin
    if (!first_cycle) begin
      assume (watched_word == watched_q);
    end
  end

  always_ff @(posedge clk) begin
    if (first_cycle) begin
      search_owns_q <= 1'b0;
    end else if (response.grant && request.write
                 && (WORD_ADDR_W'(request.address) == watched_word)) begin
      search_owns_q <= 1'b1;
    end else if (datapath_write && (datapath_write_word == watched_word)) begin
      search_owns_q <= 1'b0;
    end
  end

  always_comb begin
    if (settled) begin
      datapath_reads_own_word :
      assert (!(datapath_read && (datapath_read_word == watched_word)) || !search_owns_q);
    end
  end

  // SEARCH WRITES OF THE RUN
  // A second mark is set by a search write of the watched word and cleared
  // at the next restart mark. No datapath write may reach the word while it is
  // set, so the writes of an old run never land on a word of the new run.
  logic run_owns_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_owns_q <= 1'b0;
    end else if (value.restart) begin
      run_owns_q <= 1'b0;
    end else if (response.grant && request.write
                 && (WORD_ADDR_W'(request.address) == watched_word)) begin
      run_owns_q <= 1'b1;
    end
  end

  always_comb begin
    if (settled) begin
      run_word_kept :
      assert (!(run_owns_q && datapath_write && (datapath_write_word == watched_word)));
    end
  end

  // RECORD VIEW OF THE WATCHED WORD
  // Invariants for the induction. A frame of c touches the watched word w when
  // the unit is enabled and w < N/(16C), and its beat 2C(w + 1) - 1 completes
  // the word. The datapath reads the word four cycles after that beat in a
  // frame that is not the first of its record, and writes it nine cycles after
  // it in a frame that is not the last. A record writes the word in its first
  // frame, before any read.
  localparam int unsigned BEAT_W = $clog2(FRAME_BEATS);
  localparam int unsigned END_W = BEAT_W + WORD_ADDR_W + 1;
  localparam int unsigned READ_DELAY = 4;
  localparam int unsigned WRITE_DELAY = 9;

  logic [          2:0] frame_log2;  // c of the frame on the input
  logic [    END_W-1:0] word_end;  // beat after the watched word's last beat
  logic                 touches;
  logic                 word_beat;  // the watched word's last beat is on the input
  logic                 read_beat;
  logic                 write_beat;
  logic [ READ_DELAY:1] read_pipe_q;
  logic [WRITE_DELAY:1] write_pipe_q;
  logic                 record_writes_q;  // the input record has passed a write beat
  logic                 frame_done_q;  // the last frame on the input ended with frame_end
  logic [          7:0] spectrum_index;
  logic [          7:0] time_sum_m1;

  assign frame_log2 = u_filterbank.ctx_q.channel_log2;
  assign word_end = (END_W'(watched_word) + 1'b1) << ({1'b0, frame_log2} + 4'd1);
  assign touches = u_filterbank.ctx_q.enable && (word_end <= END_W'(FRAME_BEATS));
  assign word_beat = in_frame.valid && frame_open_q && touches
                   && (END_W'(beat_q) == word_end - 1'b1);
  assign read_beat = word_beat && !u_filterbank.ctx_q.first;
  assign write_beat = word_beat && !u_filterbank.ctx_q.last;
  assign spectrum_index = u_filterbank.spectrum_index_q;
  assign time_sum_m1 = u_filterbank.loaded_cfg_q.time_sum_m1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pipe_q     <= '0;
      write_pipe_q    <= '0;
      record_writes_q <= 1'b0;
      frame_done_q    <= 1'b0;
    end else begin
      read_pipe_q  <= {read_pipe_q[READ_DELAY-1:1], read_beat};
      write_pipe_q <= {write_pipe_q[WRITE_DELAY-1:1], write_beat};
      if (u_filterbank.in_start && (u_filterbank.spectrum_index_now == '0)) begin
        record_writes_q <= 1'b0;
      end else if (write_beat) begin
        record_writes_q <= 1'b1;
      end
      if (in_frame.valid && in_frame.frame_end) begin
        frame_done_q <= 1'b1;
      end else if (!in_frame.valid || in_frame.frame_start) begin
        frame_done_q <= 1'b0;
      end
    end
  end

  // Write stages fed by beats since the last restart mark
  logic [WRITE_DELAY:1] since_restart_stages;

  always_comb begin
    for (int i = 1; i <= WRITE_DELAY; i++) begin
      since_restart_stages[i] = (i <= int'(since_restart_q));
    end
  end

  always_comb begin
    if (settled) begin
      // datapath accesses of the watched word
      watched_read_timing :
      assert ((datapath_read && (datapath_read_word == watched_word)) == read_pipe_q[READ_DELAY]);
      watched_write_timing :
      assert ((datapath_write && (datapath_write_word == watched_word))
              == write_pipe_q[WRITE_DELAY]);

      // frame and record state of the unit
      beat_count : assert (!frame_open_q || (u_filterbank.s1_phase == BEAT_W'(beat_q - 1'b1)));
      frame_settings :
      assert ((u_filterbank.ctx_q.enable == u_filterbank.loaded_cfg_q.enable)
              && (u_filterbank.ctx_q.channel_log2 == u_filterbank.loaded_cfg_q.channel_log2)
              && (u_filterbank.ctx_q.time_sum_m1 == time_sum_m1));
      channels_clamped : assert (u_filterbank.loaded_cfg_q.channel_log2 <= 3'd6);
      nothing_loaded :
      assert (u_filterbank.loaded_q
              || ((u_filterbank.ctx_q == '0) && (u_filterbank.loaded_cfg_q == '0)));
      if (u_filterbank.loaded_q) begin
        spectrum_in_record : assert (spectrum_index <= time_sum_m1);
        first_frame : assert (u_filterbank.ctx_q.first == (spectrum_index == '0));
        last_frame : assert (u_filterbank.ctx_q.last == (spectrum_index == time_sum_m1));
        later_frame_after_write : assert (!((spectrum_index != '0) && touches) || record_writes_q);
        first_frame_after_write :
        assert (!(touches && !u_filterbank.ctx_q.last
                  && (frame_done_q || (frame_open_q && (END_W'(beat_q) >= word_end))))
                || record_writes_q);
      end

      // a marked word has its datapath write still to come
      marked_word_written_soon :
      assert (!(search_owns_q && record_writes_q && touches) || (write_pipe_q != '0));

      // a word of the run lies outside the frames of the run, and no write of
      // it is on the way
      run_word_untouched : assert (!run_owns_q || value.restart || !touches);
      run_word_no_write : assert (!run_owns_q || (write_pipe_q == '0));
      restart_writes_clear :
      assert (touches || value.restart || ((write_pipe_q & since_restart_stages) == '0));
    end
    if (!first_cycle) begin
      search_region_only : assert ((watched_word >= WORD_ADDR_W'(REGION_FIRST)) || !search_owns_q);
    end
  end
`endif

`ifdef OVERLAY_FORMAL_COVER
  // REACHABILITY
  logic search_wrote_q;  // the search has written the watched word

  always_ff @(posedge clk) begin
    if (first_cycle) begin
      search_wrote_q <= 1'b0;
    end else if (search_owns_q) begin
      search_wrote_q <= 1'b1;
    end
  end

  always_comb begin
    if (settled) begin
      cover_write_granted : cover (response.grant && request.write);
      cover_read_returned : cover (response.rdata_valid);
      cover_grant_after_restart : cover (response.grant && (since_restart_q == 4'(RESTART_QUIET)));
      cover_refused_datapath :
      cover (request.valid && datapath_write && twin_open && !twin_run_end && !response.grant);
      cover_refused_run_end : cover (request.valid && twin_open && twin_run_end);
      cover_search_word_overwritten :
      cover (search_owns_q && datapath_write && (datapath_write_word == watched_word));
      cover_search_word_read_back :
      cover (search_wrote_q && datapath_read && (datapath_read_word == watched_word));
      cover_old_write_after_restart :
      cover (datapath_write && (datapath_write_word == watched_word) && twin_open
             && (watched_word >= WORD_ADDR_W'(REGION_FIRST))
             && (since_restart_q == 4'(RESTART_QUIET - 1)));
    end
  end
`endif

endmodule
