// Unit testbench for the boxcar step and the candidate selection, with a walk and RAM model.
module tb_dedisp_boxcar;
  import kfs_pkg::*;

  localparam int unsigned WORDS = 512;  // accumulator words at LOG2_POINTS 13
  localparam int unsigned REGION_FIRST = 32;
  localparam int unsigned MAX_PROGRAM = 1 << 12;
  localparam int unsigned MAX_SERIES = 1 << 16;
  localparam int unsigned MAX_TRIALS = 256;
  localparam int unsigned END_AT_CLOSE = 0;
  localparam int unsigned END_IN_WALK = 1;
  localparam int unsigned END_AFTER_WALK = 2;
  localparam int unsigned BIN_W = 25;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DEVICES UNDER TEST
  logic [3:0] widths;
  logic [3:0] shift;
  logic [15:0] threshold;
  logic [OVERLAY_ADDR_W-1:0] state_base;
  logic run_end;
  logic start;
  logic [3:0] start_group;
  logic [15:0] start_time;
  logic ready;
  kfs_overlay_req_t port_req;
  kfs_overlay_rsp_t port_rsp;
  logic result_valid;
  logic result_pass;
  logic [SEARCH_TRIAL_W-1:0] result_trial;
  logic [SEARCH_WIDTH_W-1:0] result_width;
  logic [SEARCH_SCORE_W-1:0] result_score;
  logic [SEARCH_SIGMA_W-1:0] result_sigma;
  logic [11:0] result_delay;
  logic result_ready;
  logic boxcar_busy;
  logic [7:0] hold;
  logic [7:0] time_sum_m1;
  logic record_end;
  logic [SPECTRUM_W-1:0] first_spectrum;
  logic merge;
  logic push;
  kfs_search_entry_t push_entry;
  logic select_busy;

  kfs_dedisp_boxcar u_boxcar (
      .clk                (clk),
      .rst_n              (rst_n),
      .widths             (widths),
      .shift              (shift),
      .threshold          (threshold),
      .state_base         (state_base),
      .run_end            (run_end),
      .walk_boxcar_start  (start),
      .walk_boxcar_group  (start_group),
      .walk_boxcar_time   (start_time),
      .boxcar_walk_ready  (ready),
      .boxcar_port_req    (port_req),
      .port_boxcar_rsp    (port_rsp),
      .boxcar_select_valid(result_valid),
      .boxcar_select_pass (result_pass),
      .boxcar_select_trial(result_trial),
      .boxcar_select_width(result_width),
      .boxcar_select_score(result_score),
      .boxcar_select_sigma(result_sigma),
      .boxcar_select_delay(result_delay),
      .select_boxcar_ready(result_ready),
      .boxcar_busy        (boxcar_busy)
  );

  kfs_dedisp_select u_select (
      .clk                (clk),
      .rst_n              (rst_n),
      .hold               (hold),
      .time_sum_m1        (time_sum_m1),
      .record_end         (record_end),
      .first_spectrum     (first_spectrum),
      .merge              (merge),
      .run_end            (run_end),
      .boxcar_select_valid(result_valid),
      .boxcar_select_pass (result_pass),
      .boxcar_select_trial(result_trial),
      .boxcar_select_width(result_width),
      .boxcar_select_score(result_score),
      .boxcar_select_sigma(result_sigma),
      .boxcar_select_delay(result_delay),
      .select_boxcar_ready(result_ready),
      .select_queue_push  (push),
      .select_queue_entry (push_entry),
      .select_busy        (select_busy)
  );

  // PROGRAM
  logic [31:0] program_words[MAX_PROGRAM];
  logic [19:0] series_values[MAX_SERIES];
  int unsigned program_index;
  int log_file;
  int unsigned errors;

  function automatic int unsigned next_word();
    program_index++;
    return program_words[program_index-1];
  endfunction

  task automatic error(string what);
    errors++;
    $fdisplay(log_file, "E %s", what);
    if (errors <= 20) $display("ERROR %0t: %s", $time, what);
  endtask

  // Settings of the current run
  int unsigned run_number;
  int unsigned run_widths;
  int unsigned run_groups;
  int unsigned run_records;
  int unsigned run_end_mode;
  int unsigned run_end_groups;
  int unsigned run_time_sum;
  logic [SPECTRUM_W-1:0] run_first_spectrum;
  int unsigned trial_base[MAX_TRIALS];
  int unsigned trial_ring_words[MAX_TRIALS];
  int unsigned trial_delay[MAX_TRIALS];
  int unsigned trial_delay_min[MAX_TRIALS];
  int unsigned trial_series[MAX_TRIALS];
  int unsigned current_time;
  logic searching;  // between the run's first start and its run_end mark

  // ACCUMULATOR MODEL
  // Grants are withheld at random, reads return three cycles after their
  // grant, and a granted write lands in its grant cycle.
  logic [OVERLAY_DATA_W-1:0] ram[WORDS];
  logic allow_q;
  int unsigned withhold_percent;
  logic [RAM_READ_LATENCY:1] return_valid_q;
  logic [OVERLAY_DATA_W-1:0] return_data_q[1:RAM_READ_LATENCY];
  int unsigned grants;
  int unsigned busy_cycles;
  int unsigned empty_cycles;  // busy with no request on the port

  assign port_rsp.grant = port_req.valid & allow_q;
  assign port_rsp.rdata_valid = return_valid_q[RAM_READ_LATENCY];
  assign port_rsp.rdata = return_data_q[RAM_READ_LATENCY];

  logic [$clog2(WORDS)-1:0] port_word;

  assign port_word = $clog2(WORDS)'(port_req.address);

  always @(posedge clk) begin
    allow_q <= ($urandom_range(99) >= withhold_percent);
    return_valid_q[1] <= port_rsp.grant & ~port_req.write;
    return_data_q[1] <= ram[port_word];
    for (int stage = 2; stage <= RAM_READ_LATENCY; stage++) begin
      return_valid_q[stage] <= return_valid_q[stage-1];
      return_data_q[stage]  <= return_data_q[stage-1];
    end
    if (port_rsp.grant) begin
      grants <= grants + 1;
      if (port_req.write) begin
        ram[port_word] <= port_req.wdata;
        $fdisplay(log_file, "W %0d %0d %0d %050x", run_number, current_time, port_req.address,
                  port_req.wdata);
      end
    end
    if (boxcar_busy) busy_cycles <= busy_cycles + 1;
    if (boxcar_busy && !port_req.valid) empty_cycles <= empty_cycles + 1;
  end

  // PORT RULES
  int unsigned state_end;
  int unsigned last_merge;
  int unsigned last_run_end;
  int unsigned cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && port_req.valid) begin
      if (!searching || run_end) begin
        error($sformatf("request at cycle %0d outside a run", cycle));
      end
      if (int'(port_req.address) < REGION_FIRST || int'(port_req.address) >= WORDS) begin
        error($sformatf("request to word %0d outside the search region", port_req.address));
      end
      if (port_req.write && (port_req.address < state_base || int'(port_req.address) >= state_end))
      begin
        error($sformatf("write to word %0d, not a state word", port_req.address));
      end
    end
    if (rst_n && merge && (boxcar_busy || select_busy)) begin
      error("merge while the time sample is still being searched");
    end
    if (rst_n && push && cycle != last_merge + 1 && cycle != last_run_end + 1) begin
      error($sformatf("push at cycle %0d, not after a merge or run end", cycle));
    end
    if (merge) last_merge <= cycle;
    if (run_end) last_run_end <= cycle;
  end

  // WATCHDOG
  int unsigned quiet_cycles;

  always @(posedge clk) begin
    quiet_cycles <= (merge || !(boxcar_busy || select_busy)) ? 0 : quiet_cycles + 1;
    if (quiet_cycles == 20000) begin
      error("a time sample did not finish in 20,000 cycles");
      $display("boxcar: active %b pending %b slots %0d head %0d stream %0d tail %0d phase %0d",
               u_boxcar.group_active_q, u_boxcar.pending_valid_q, u_boxcar.slot_count_q,
               u_boxcar.head_q, u_boxcar.stream_q, u_boxcar.tail_q, u_boxcar.head_phase_q);
      $display("boxcar: valid %b decoded %b done %b completes %b tags %0d request %b",
               u_boxcar.slot_valid_q, u_boxcar.slot_decoded_q, u_boxcar.slot_done_q,
               u_boxcar.slot_completes_q, u_boxcar.tag_count_q, u_boxcar.req_valid_q);
      $display("select: in %b phase %0d busy %b", u_select.in_valid_q, u_select.phase_q,
               select_busy);
      $finish;
    end
  end

  // MONITOR
  always @(posedge clk) begin
    if (rst_n && result_valid && result_ready) begin
      $fdisplay(log_file, "R %0d %0d %0d %0d %0d %0d %0d", run_number, current_time, result_trial,
                result_pass, result_width, result_score, result_sigma);
    end
    if (rst_n && push) begin
      $fdisplay(log_file, "Q %0d %0d %0d %0d %0d %0d %0d", run_number, push_entry.spectrum,
                push_entry.trial, push_entry.merged, push_entry.score, push_entry.sigma,
                push_entry.width);
      if (push_entry.reserved !== 1'b0) error("entry bit 127 set");
    end
  end

  // WALK MODEL
  task automatic write_bin(logic [7:0] trial, int unsigned bin, logic [BIN_W-1:0] value);
    logic [$clog2(WORDS)-1:0] word;
    word = $clog2(WORDS)'(trial_base[trial] + bin / 8);
    ram[word][(bin%8)*BIN_W+:BIN_W] = value;
  endtask

  // The walk of t_in leaves x_d[t_in - D] complete and scribbles on the
  // partial bins up to t_in - m, the last of them the opening write.
  task automatic walk_group(int unsigned group, int unsigned sample);
    for (int lane = 0; lane < 16; lane++) begin
      logic [7:0] trial;
      int ring;
      int first;
      trial = 8'(16 * group + lane);
      ring  = 8 * trial_ring_words[trial];
      first = int'(sample) - int'(trial_delay[trial]);
      for (int t = first; t <= int'(sample) - int'(trial_delay_min[trial]); t++) begin
        int n;
        n = t + int'(trial_delay_min[trial]);
        if (n < 0) continue;
        if (t == first) begin
          write_bin(trial, n % ring, BIN_W'(series_values[trial_series[trial]+n]));
        end else begin
          write_bin(trial, n % ring, BIN_W'($urandom()));
        end
      end
    end
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  // ready is a flop output, so its value in the cycle decides the hand-over
  task automatic hand_over();
    logic taken;
    start = 1'b1;
    do begin
      taken = ready;
      wait_cycles(1);
    end while (!taken);
    start = 1'b0;
  endtask

  task automatic pulse_run_end();
    run_end = 1'b1;
    @(posedge clk);
    #1;
    run_end   = 1'b0;
    searching = 1'b0;
    wait_cycles(4);
  endtask

  // Word A of every trial as the admission writes it, word B left as it was
  task automatic admit();
    for (int trial = 0; trial < 16 * int'(run_groups); trial++) begin
      logic [OVERLAY_DATA_W-1:0] word;
      word = '0;
      word[12:0] = 13'(trial_base[trial]);
      word[22:13] = 10'(trial_ring_words[trial]);
      word[47:36] = 12'(trial_delay[trial]);
      word[59:48] = 12'(trial_delay_min[trial]);
      ram[$clog2(WORDS)'(int'(state_base)+2*trial)] = word;
    end
    state_end = int'(state_base) + 32 * run_groups;
  endtask

  task automatic play_run();
    for (int unsigned sample = 0; sample < run_records; sample ++) begin
      logic last;
      last  = sample + 1 == run_records;

      // Close of record t merges time sample t - 1
      merge = 1'b1;
      @(posedge clk);
      #1;
      merge = 1'b0;
      wait_cycles($urandom_range(12, 2));
      current_time = sample;
      record_end = 1'b1;
      first_spectrum = run_first_spectrum + SPECTRUM_W'(sample) * SPECTRUM_W'(run_time_sum);
      @(posedge clk);
      #1;
      record_end = 1'b0;

      if (last && run_end_mode == END_AT_CLOSE) break;

      for (int unsigned group = 0; group < run_groups; group++) begin
        if (last && run_end_mode == END_IN_WALK && group == run_end_groups) break;
        wait_cycles($urandom_range(30));
        walk_group(group, sample);
        start_group = 4'(group);
        start_time  = 16'(sample);
        hand_over();
      end

      if (last && run_end_mode == END_IN_WALK) begin
        wait_cycles($urandom_range(40, 3));
        if (!boxcar_busy) error("the run end meant to fall in a walk found the search idle");
        break;
      end
      while (boxcar_busy || select_busy) wait_cycles(1);
      wait_cycles($urandom_range(6));
    end
    pulse_run_end();
  endtask

  initial begin
    string directory;
    int unsigned program_count;
    int unsigned series_count;
    int unsigned runs;

    if (!$value$plusargs("dir=%s", directory)) $fatal(1, "no +dir");
    if (!$value$plusargs("program_words=%d", program_count)) $fatal(1, "no +program_words");
    if (!$value$plusargs("series_values=%d", series_count)) $fatal(1, "no +series_values");
    $readmemh({directory, "/program.hex"}, program_words, 0, program_count - 1);
    $readmemh({directory, "/series.hex"}, series_values, 0, series_count - 1);
    log_file = $fopen({directory, "/log.txt"}, "w");

    for (int word = 0; word < WORDS; word++) begin
      for (int part = 0; part < OVERLAY_DATA_W; part += 32) begin
        ram[word][part+:32] = $urandom();
      end
    end
    errors = 0;
    grants = 0;
    busy_cycles = 0;
    empty_cycles = 0;
    cycle = 0;
    last_merge = 0;
    last_run_end = 0;
    program_index = 0;
    searching = 1'b0;
    run_end = 1'b0;
    start = 1'b0;
    start_group = '0;
    start_time = '0;
    merge = 1'b0;
    record_end = 1'b0;
    first_spectrum = '0;
    withhold_percent = 0;
    state_base = OVERLAY_ADDR_W'(REGION_FIRST + 2 * 11);
    state_end = 0;
    rst_n = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(2);

    runs = next_word();
    for (run_number = 0; run_number < runs; run_number++) begin
      int unsigned run_grants;
      int unsigned run_busy;
      int unsigned run_empty;
      logic [31:0] spectrum_low;

      run_widths = next_word();
      widths = 4'(run_widths);
      shift = 4'(next_word());
      threshold = 16'(next_word());
      hold = 8'(next_word());
      time_sum_m1 = 8'(next_word());
      run_time_sum = int'(time_sum_m1) + 1;
      spectrum_low = next_word();
      run_first_spectrum = {16'(next_word()), spectrum_low};
      run_groups = next_word();
      run_records = next_word();
      run_end_mode = next_word();
      run_end_groups = next_word();
      for (int trial = 0; trial < 16 * int'(run_groups); trial++) begin
        trial_base[trial] = next_word();
        trial_ring_words[trial] = next_word();
        trial_delay[trial] = next_word();
        trial_delay_min[trial] = next_word();
        trial_series[trial] = next_word();
        void'(next_word());
      end
      if (!$value$plusargs("withhold=%d", withhold_percent)) begin
        withhold_percent = (run_number % 2 == 0) ? 6 : 25;
      end
      admit();
      searching  = 1'b1;
      run_grants = grants;
      run_busy   = busy_cycles;
      run_empty  = empty_cycles;
      play_run();
      $display(
          "run %0d: W %0d, %0d groups, %0d records, %0d grants in %0d busy cycles, %0d without a request",
          run_number, run_widths, run_groups, run_records, grants - run_grants,
          busy_cycles - run_busy, empty_cycles - run_empty);
    end

    // Reset in mid-search, then a search from the first cycle after it
    run_number  = runs;
    searching   = 1'b1;
    start_group = '0;
    start_time  = 16'd4000;
    hand_over();
    wait_cycles(6);
    rst_n = 1'b0;
    searching = 1'b0;
    wait_cycles(2);
    rst_n = 1'b1;
    wait_cycles(1);
    if (boxcar_busy || select_busy || push || port_req.valid) error("state left after reset");
    searching = 1'b1;
    hand_over();
    while (boxcar_busy || select_busy) wait_cycles(1);
    pulse_run_end();

    $fclose(log_file);
    if (errors == 0) begin
      $display("DONE tb_dedisp_boxcar");
    end else begin
      $display("FAIL tb_dedisp_boxcar: %0d testbench errors", errors);
    end
    $finish;
  end

endmodule
