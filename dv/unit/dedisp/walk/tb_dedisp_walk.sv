// Unit testbench for the dedispersion walk and the overlay port of the search.
module tb_dedisp_walk;
  import kfs_pkg::*;

  parameter int unsigned LOG2_POINTS = 12;

  localparam int unsigned POINTS = 1 << LOG2_POINTS;
  localparam int unsigned WORDS = POINTS / 16;
  localparam int unsigned REGION_START = POINTS / 256;
  localparam int unsigned CHANNELS_MAX = POINTS / 32;
  localparam int unsigned FRAME_CYCLES = POINTS / 8;
  localparam int unsigned CURVE_WORD_W = LOG2_POINTS - 6;
  localparam int unsigned CURVE_LATENCY = 4;  // RAM read latency and an output register
  localparam int unsigned TRIALS_MAX = 256;
  localparam int unsigned RUNS_MAX = 2;
  localparam int unsigned RECORDS_MAX = 256;
  localparam int unsigned FIXED_STEP = 14;  // walk start after c_t
  localparam int unsigned RMW_ENTRIES = 6;

  typedef logic [OVERLAY_DATA_W-1:0] word_t;

  typedef struct {
    logic  write;
    int    address;
    word_t data;
  } operation_t;

  // SETTINGS
  int channel_log2;
  int time_sum;
  int decreasing;
  int k0;
  int dk;
  int groups;
  int widths;
  int runs;
  int records[RUNS_MAX];
  int records_max;
  int commit_record;
  int commit_offset;
  int restart_gap;
  int reset_break;  // the first run ends by a reset instead of a run end mark
  int value_words;
  int state_start;
  int region_end;
  int channels;
  int trials;
  int fb_percent;
  string dump_path;

  logic [15:0] curve_mem[CHANNELS_MAX];
  logic [7:0] values_mem[RUNS_MAX * (RECORDS_MAX + 1) * CHANNELS_MAX];
  word_t ram_init[WORDS];
  word_t state_init[TRIALS_MAX];

  function automatic int setting(string name);
    int value;
    if (!$value$plusargs({name, "=%d"}, value)) begin
      $fatal(1, "tb_dedisp_walk: +%s missing", name);
    end
    return value;
  endfunction

  initial begin
    string path;
    channel_log2 = setting("channel_log2");
    time_sum = setting("time_sum");
    decreasing = setting("decreasing");
    k0 = setting("k0");
    dk = setting("dk");
    groups = setting("groups");
    widths = setting("widths");
    runs = setting("runs");
    records[0] = setting("records0");
    records[1] = setting("records1");
    records_max = setting("records_max");
    commit_record = setting("commit_record");
    commit_offset = setting("commit_offset");
    restart_gap = setting("restart_gap");
    reset_break = setting("reset_break");
    value_words = setting("value_words");
    state_start = setting("state_start");
    region_end = setting("region_end");
    if (!$value$plusargs("dir=%s", path) || !$value$plusargs("dump=%s", dump_path)) begin
      $fatal(1, "tb_dedisp_walk: +dir or +dump missing");
    end
    if (!$value$plusargs("fb_percent=%d", fb_percent)) begin
      fb_percent = 8;
    end
    channels = POINTS >> (channel_log2 + 1);
    trials   = 16 * groups;
    $readmemh({path, "/curve.hex"}, curve_mem);
    $readmemh({path, "/values.hex"}, values_mem);
    $readmemh({path, "/ram.hex"}, ram_init);
    $readmemh({path, "/state.hex"}, state_init);
  end

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DEVICES UNDER TEST
  kfs_fb_value_t                       value;
  logic                                store_enable;
  logic                                store_pending;
  kfs_overlay_req_t                    admission_request;
  logic                                admission_grant;
  kfs_overlay_req_t                    walk_request;
  logic                                walk_grant;
  logic                                walk_rdata_valid;
  kfs_overlay_req_t                    boxcar_request;
  logic                                boxcar_grant;
  logic                                boxcar_rdata_valid;
  word_t                               port_rdata;
  kfs_overlay_req_t                    overlay_request;
  kfs_overlay_rsp_t                    overlay_response;
  logic                                walk_start;
  logic             [             3:0] walk_group;
  logic             [            11:0] walk_time;
  logic                                walk_slot;
  logic                                walk_busy;
  logic                                walk_done;
  logic                                curve_read;
  logic             [CURVE_WORD_W-1:0] curve_word;
  logic                                curve_valid;
  logic             [            31:0] curve_data;
  logic                                channel_step;

  kfs_dedisp_port #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_port (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .filterbank_dedisp_value  (value),
      .store_enable             (store_enable),
      .port_walk_store_pending  (store_pending),
      .admission_port_request   (admission_request),
      .port_admission_grant     (admission_grant),
      .walk_port_request        (walk_request),
      .port_walk_grant          (walk_grant),
      .port_walk_rdata_valid    (walk_rdata_valid),
      .boxcar_port_request      (boxcar_request),
      .port_boxcar_grant        (boxcar_grant),
      .port_boxcar_rdata_valid  (boxcar_rdata_valid),
      .port_rdata               (port_rdata),
      .dedisp_filterbank_overlay(overlay_request),
      .filterbank_dedisp_overlay(overlay_response)
  );

  kfs_dedisp_walk #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_walk (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .channel_log2           (3'(channel_log2)),
      .decreasing             (decreasing[0]),
      .search_k0              (24'(k0)),
      .search_dk              (16'(dk)),
      .run_end                (value.run_end),
      .start                  (walk_start),
      .start_group            (walk_group),
      .start_time             (walk_time),
      .start_slot             (walk_slot),
      .busy                   (walk_busy),
      .done                   (walk_done),
      .walk_curve_read        (curve_read),
      .walk_curve_word        (curve_word),
      .curve_walk_valid       (curve_valid),
      .curve_walk_data        (curve_data),
      .walk_port_request      (walk_request),
      .port_walk_grant        (walk_grant),
      .port_walk_rdata_valid  (walk_rdata_valid),
      .port_rdata             (port_rdata),
      .port_walk_store_pending(store_pending),
      .channel_step           (channel_step)
  );

  // CURVE RAM MODEL
  logic [CURVE_LATENCY-1:0] curve_pipe_valid;
  logic [31:0] curve_pipe_data[CURVE_LATENCY];

  always @(posedge clk) begin
    curve_pipe_valid   <= {curve_pipe_valid[CURVE_LATENCY-2:0], curve_read};
    curve_pipe_data[0] <= {curve_mem[2*int'(curve_word)+1], curve_mem[2*int'(curve_word)]};
    for (int stage = 1; stage < CURVE_LATENCY; stage++) begin
      curve_pipe_data[stage] <= curve_pipe_data[stage-1];
    end
  end

  assign curve_valid = curve_pipe_valid[CURVE_LATENCY-1];
  assign curve_data  = curve_pipe_data[CURVE_LATENCY-1];

  // OVERLAY RAM MODEL
  // The filterbank datapath takes the RAM on at most two cycles in any 32,
  // and the port refuses the run end cycle E.
  word_t ram[WORDS];
  logic fb_access;
  logic [30:0] fb_history;
  logic refuse_cycle;
  logic [RAM_READ_LATENCY-1:0] read_pipe_valid;
  word_t read_pipe_data[RAM_READ_LATENCY];
  int fb_withheld;

  always_comb begin
    overlay_response.grant = overlay_request.valid && !fb_access && !refuse_cycle;
    overlay_response.rdata_valid = read_pipe_valid[RAM_READ_LATENCY-1];
    overlay_response.rdata = read_pipe_data[RAM_READ_LATENCY-1];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fb_access <= 1'b0;
      fb_history <= '0;
      read_pipe_valid <= '0;
    end else begin
      fb_history <= {fb_history[29:0], fb_access};
      fb_access <= ($countones(
          {fb_history[29:0], fb_access}
      ) < 2) && ($urandom_range(
          99
      ) < fb_percent);
      read_pipe_valid <= {
        read_pipe_valid[RAM_READ_LATENCY-2:0], overlay_response.grant && !overlay_request.write
      };
      read_pipe_data[0] <= ram[overlay_request.address];
      for (int stage = 1; stage < RAM_READ_LATENCY; stage++) begin
        read_pipe_data[stage] <= read_pipe_data[stage-1];
      end
      if (overlay_response.grant && overlay_request.write) begin
        ram[overlay_request.address] <= overlay_request.wdata;
      end
      if (fb_access && overlay_request.valid) begin
        fb_withheld <= fb_withheld + 1;
      end
    end
  end

  // RUN SCHEDULE
  // E_r is the restart frame_start at the filterbank input, c_t the frame_end
  // of record t's last spectrum and E the run end.
  longint cycle;
  longint restart_cycle[RUNS_MAX];
  longint end_cycle[RUNS_MAX];
  int walks[RUNS_MAX];

  function automatic longint close_cycle(int run, int t);
    return restart_cycle[run] + longint'(t + 1) * time_sum * FRAME_CYCLES - 1;
  endfunction

  function automatic bit record_driven(int run, int t);
    return t <= ((run == runs - 1) ? records[run] : records_max - 1) &&
        close_cycle(run, t) < end_cycle[run];
  endfunction

  // Value beat of a run in a cycle, if any: pairs of beats every 2C cycles,
  // the last pair ending at c_t + 13.
  function automatic bit beat_at(input int run, input longint at, output int t, output int group);
    longint span;
    longint since;
    longint delta;
    int pairs;
    span  = longint'(time_sum) * FRAME_CYCLES;
    since = at - restart_cycle[run] - 12;
    if (since <= 0) return 0;
    t = int'((since + span - 1) / span) - 1;
    delta = restart_cycle[run] + 12 + longint'(t + 1) * span - at;
    pairs = channels / 8;
    if (delta % (2 << channel_log2) > 1 || delta / (2 << channel_log2) > pairs - 1) return 0;
    if (!record_driven(run, t)) return 0;
    group = 2 * (pairs - 1 - int'(delta / (2 << channel_log2))) + ((delta % (2 << channel_log2) == 0) ? 1 : 0);
    return 1;
  endfunction

  // STIMULUS
  int fd;
  int boxcar_time;
  operation_t admission_queue[$];
  operation_t boxcar_queue[$];
  int walk_run_q;
  int walk_t_q;
  int walk_issued_q;
  int walk_finished_q;
  bit sample_active_q;
  bit last_group_done_q;
  bit dump_pending_q;
  longint sample_start_q;
  int uncounted_q;
  longint stall_cycles;
  longint wraps;
  bit failed;

  function automatic word_t state_a(int d, int t);
    word_t word;
    int ring_words;
    word = state_init[d];
    ring_words = int'(word[22:13]);
    word[35:23] = 13'((t + 1) % (8 * ring_words));
    return word;
  endfunction

  // Boxcar stand-in: per trial, reads of words A and B and of the W bins of
  // a completed sample, then writes of A with the pointer advanced and of B.
  task automatic queue_boxcar(int group, int t);
    for (int lane = 0; lane < 16; lane++) begin
      int d;
      int base;
      int ring;
      int most;
      int least;
      word_t word;
      d = 16 * group + lane;
      word = state_init[d];
      base = int'(word[12:0]);
      ring = 8 * int'(word[22:13]);
      most = int'(word[47:36]);
      least = int'(word[59:48]);
      boxcar_queue.push_back('{1'b0, state_start + 2 * d, '0});
      boxcar_queue.push_back('{1'b0, state_start + 2 * d + 1, '0});
      if (t >= most - least) begin
        for (int k = 0; k < widths; k++) begin
          int output_time;
          int bin;
          output_time = t - most - ((k == 0) ? 0 : (1 << k));
          bin = ((output_time + least) % ring + ring) % ring;
          boxcar_queue.push_back('{1'b0, base + bin / 8, '0});
        end
      end
      boxcar_queue.push_back('{1'b1, state_start + 2 * d, state_a(d, t)});
      boxcar_queue.push_back('{1'b1, state_start + 2 * d + 1, word_t'(d << 16 | t)});
    end
  endtask

  function automatic kfs_overlay_req_t request_of(operation_t operation);
    kfs_overlay_req_t request;
    request = '0;
    request.valid = 1'b1;
    request.write = operation.write;
    request.address = OVERLAY_ADDR_W'(operation.address);
    request.wdata = operation.data;
    return request;
  endfunction

  always_comb begin
    walk_start = sample_active_q && !walk_busy && walk_issued_q < groups
               && walk_issued_q == walk_finished_q + int'(walk_done);
    walk_group = 4'(walk_issued_q);
    walk_time = (walk_t_q > 4095) ? 12'd4095 : 12'(walk_t_q);
    walk_slot = walk_t_q[0];
  end

  task automatic dump(string tag, int run, int t);
    if (tag == "B") begin
      $fdisplay(fd, "B %0d %0d", run, WORDS);
    end else begin
      $fdisplay(fd, "D %0d %0d %0d", run, t, WORDS);
    end
    for (int address = 0; address < WORDS; address++) begin
      $fdisplay(fd, "%050x", ram[address]);
    end
  endtask

  initial begin
    fd = $fopen(dump_path, "w");
    rst_n = 1'b0;
    value = '0;
    store_enable = 1'b0;
    refuse_cycle = 1'b0;
    admission_request = '0;
    boxcar_request = '0;
    cycle = 0;
    fb_withheld = 0;
    stall_cycles = 0;
    wraps = 0;
    reads_in_flight_max = 0;
    sample_active_q = 0;
    dump_pending_q = 0;
    walk_issued_q = 0;
    walk_finished_q = 0;
    walk_t_q = 0;
    walk_run_q = 0;
    failed = 0;
    #1;
    for (int address = 0; address < WORDS; address++) begin
      ram[address] = ram_init[address];
    end
    restart_cycle[0] = 40;
    end_cycle[0] = (runs > 1) ? close_cycle(0, commit_record) + 1 + commit_offset :
        close_cycle(0, records[0]) + 1;
    walks[0] = (runs > 1) ? commit_record + 1 : records[0];
    if (runs > 1) begin
      restart_cycle[1] = end_cycle[0] + restart_gap;
      end_cycle[1] = close_cycle(1, records[1]) + 1;
      walks[1] = records[1];
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    if (reset_break != 0) begin
      @(posedge clk iff cycle == end_cycle[0] - 1);
      rst_n <= 1'b0;
      repeat (4) @(posedge clk);
      rst_n <= 1'b1;
    end
    wait (cycle > end_cycle[runs-1] + 200);
    @(posedge clk);
    $fclose(fd);
    $display(
        "tb_dedisp_walk: %0d cycles, %0d grants withheld, %0d stall cycles, %0d ring wraps, %0d reads in flight at most",
        cycle, fb_withheld, stall_cycles, wraps, reads_in_flight_max);
    if (failed) begin
      $fatal(1, "tb_dedisp_walk: FAILED");
    end
    $finish;
  end

  // Per-cycle control in the order of the note: marks, beats, admission,
  // group starts, boxcar stand-in and measurement.
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (sample_active_q) begin
        $display("tb_dedisp_walk: reset abandons time sample %0d in group %0d", walk_t_q,
                 walk_issued_q - 1);
      end
      value <= '0;
      store_enable <= 1'b0;
      refuse_cycle <= 1'b0;
      sample_active_q <= 0;
      dump_pending_q <= 0;
      boxcar_queue.delete();
      admission_queue.delete();
      // A client request in the first cycle after a reset must wait for the
      // next restart mark.
      if (cycle + 1 == end_cycle[0] + 4) begin
        admission_queue.push_back('{1'b1, state_start, state_init[0]});
      end
    end else begin
      kfs_fb_value_t next;
      int t;
      int group;
      next = value;
      next.valid = 1'b0;
      next.record_start = 1'b0;
      next.record_end = 1'b0;
      next.close = 1'b0;
      next.restart = 1'b0;
      next.run_end = 1'b0;
      for (int run = 0; run < runs; run++) begin
        if (cycle + 1 == restart_cycle[run] + 1) begin
          next.restart = 1'b1;
          next.enable = 1'b1;
          next.channel_log2 = 3'(channel_log2);
          next.time_sum_m1 = 8'(time_sum - 1);
          next.bits = 2'd0;
        end
        if (cycle + 1 == end_cycle[run] + 1 && !(run == 0 && reset_break != 0)) begin
          next.run_end = 1'b1;
        end
        if (beat_at(run, cycle + 1, t, group)) begin
          next.valid = 1'b1;
          next.group = SEARCH_GROUP_W'(group);
          next.record_start = group == 0;
          next.record_end = group == channels / 4 - 1;
          next.first_spectrum = SPECTRUM_W'(t * time_sum);
          for (int i = 0; i < 4; i++) begin
            next.value[i] = values_mem[(run*records_max+t)*channels+4*group+i];
          end
        end
        if (cycle + 1 > restart_cycle[run]
            && (cycle + 1 - restart_cycle[run]) % (longint'(time_sum) * FRAME_CYCLES) == 0) begin
          t = int'((cycle + 1 - restart_cycle[run]) / (longint'(time_sum) * FRAME_CYCLES)) - 1;
          if (record_driven(run, t)) next.close = 1'b1;
        end
      end
      value <= next;
      refuse_cycle <= 1'b0;
      for (int run = 0; run < runs; run++) begin
        if (cycle + 1 == end_cycle[run] && !(run == 0 && reset_break != 0)) refuse_cycle <= 1'b1;
        // The run control holds store_enable low for the 11 cycles after the
        // restart mark in which the old run's last beats arrive.
        if (cycle + 1 == restart_cycle[run] + 13) store_enable <= 1'b1;
        if (cycle + 1 == end_cycle[run] + 1) store_enable <= 1'b0;
      end

      // Run marks seen by the units this cycle
      if (value.restart && cycle != restart_cycle[0] + 1) begin
        dump("B", 1, 0);
      end
      if (value.run_end) begin
        if (sample_active_q) begin
          $display(
              "tb_dedisp_walk: run end abandons time sample %0d in group %0d after %0d steps, %0d reads in flight",
              walk_t_q, walk_issued_q - 1, u_walk.u_frame.steps_q, reads_in_flight);
        end
        sample_active_q <= 0;
        boxcar_queue.delete();
        admission_queue.delete();
        dump_pending_q <= 0;
      end

      // Admission stand-in: word A of every trial after the restart mark
      if (value.restart) begin
        for (int d = 0; d < trials; d++) begin
          admission_queue.push_back('{1'b1, state_start + 2 * d, state_init[d]});
        end
      end
      if (admission_grant) void'(admission_queue.pop_front());
      if (boxcar_grant) void'(boxcar_queue.pop_front());

      // Walk of record t from c_t + 14, groups back to back
      if (!value.run_end) begin
        for (int run = 0; run < runs; run++) begin
          for (int r = 0; r < walks[run]; r++) begin
            if (cycle + 1 == close_cycle(run, r) + FIXED_STEP && cycle + 1 < end_cycle[run]) begin
              if (sample_active_q) begin
                $error("time sample %0d of run %0d starts before the last one ended", r, run);
                failed <= 1;
              end
              sample_active_q <= 1;
              last_group_done_q <= 0;
              walk_issued_q <= 0;
              walk_finished_q <= 0;
              walk_t_q <= r;
              walk_run_q <= run;
              sample_start_q <= cycle + 1;
              uncounted_q <= 0;
            end
          end
        end
        if (walk_start) begin
          walk_issued_q <= walk_issued_q + 1;
        end
        if (walk_done) begin
          queue_boxcar(walk_finished_q, walk_t_q);
          walk_finished_q <= walk_finished_q + 1;
          if (walk_finished_q == groups - 1) last_group_done_q <= 1;
        end
      end

      // Measurement: every cycle of a time sample is a channel step, a
      // grant, a filterbank access or a fixed cycle.
      if (sample_active_q && !value.run_end) begin
        bit counted;
        counted = channel_step || overlay_response.grant || fb_access;
        if (!counted) uncounted_q <= uncounted_q + 1;
        if (!u_walk.advance) stall_cycles <= stall_cycles + 1;
        if ((last_group_done_q || (walk_done && walk_finished_q == groups - 1))
            && boxcar_queue.size() == 0) begin
          longint deadline;
          deadline = close_cycle(walk_run_q, walk_t_q + 1) + 1;
          $fdisplay(fd, "S %0d %0d %0d %0d %0d", walk_run_q, walk_t_q, cycle - sample_start_q + 1,
                    uncounted_q + (counted ? 0 : 1), (cycle >= deadline) ? 1 : 0);
          sample_active_q <= 0;
          dump_pending_q  <= 1;
        end
      end
      if (dump_pending_q) begin
        dump("D", walk_run_q, walk_t_q);
        dump_pending_q <= 0;
      end
    end

    // Stand-in requests of the next cycle
    // They are registered because this block pops the queues at the same edge
    // at which the RAM model samples the request. A request read straight from
    // a queue would then depend on the order in which the simulator runs the
    // two blocks, and a granted write could land with the next entry.
    admission_request <= '0;
    if (admission_queue.size() != 0) admission_request <= request_of(admission_queue[0]);
    boxcar_request <= '0;
    if (boxcar_queue.size() != 0) boxcar_request <= request_of(boxcar_queue[0]);
  end

  // CHECKS
  // Writes of the walk per time sample, to catch a word written twice
  bit walk_written[int];
  int reads_in_flight;
  int reads_in_flight_max;
  int last_walk_address[16];

  always @(posedge clk) begin
    if (!rst_n || value.restart) begin
      walk_written.delete();
    end else begin
      if (walk_start && walk_issued_q == 0) begin
        walk_written.delete();
      end
      if (walk_grant && walk_request.write) begin
        if (walk_written.exists(int'(walk_request.address))) begin
          $error("walk writes word %0d twice in one time sample", walk_request.address);
          failed <= 1;
        end
        walk_written[int'(walk_request.address)] = 1;
      end
    end
  end

  // Ring wraps: a lane hands over a word above the one it handed over before
  logic [15:0] lane_handover;
  int lane_address[16];

  for (genvar lane = 0; lane < 16; lane++) begin : g_lane_view
    assign lane_handover[lane] = u_walk.g_lane[lane].u_lane.handover;
    assign lane_address[lane]  = int'(u_walk.g_lane[lane].u_lane.cur_q.address);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < 16; lane++) begin
        if (lane_handover[lane]) begin
          if (lane_address[lane] > last_walk_address[lane] && last_walk_address[lane] >= 0) begin
            wraps <= wraps + 1;
          end
          last_walk_address[lane] <= lane_address[lane];
        end
        if (walk_start) last_walk_address[lane] <= -1;
      end
    end
  end

  // The checker samples the asynchronous reset as a disable condition.
  /* verilator lint_off SYNCASYNCNET */
  logic run_closed_q;

  always @(posedge clk) begin
    if (!rst_n) run_closed_q <= 1'b1;
    else if (value.restart) run_closed_q <= 1'b0;
    else if (value.run_end) run_closed_q <= 1'b1;
  end

  a_no_request_after_run_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      (value.run_end || (run_closed_q && !value.restart)) |-> !overlay_request.valid);

  a_request_in_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      overlay_request.valid |-> (int'(overlay_request.address) >= REGION_START
                                 && int'(overlay_request.address) < WORDS));

  a_curve_alternate :
  assert property (@(posedge clk) disable iff (!rst_n) curve_read |=> !curve_read);

  a_admission_writes_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      admission_request.valid |-> admission_request.write);

  a_store_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (u_port.store_push && u_port.queue_count_q == 2'd2) |-> u_port.store_grant);

  a_store_no_beat_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_port.flush_q |-> !(value.valid && u_port.store_on
                           && (value.record_start || u_port.record_open_q)));

  a_rmw_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) u_walk.u_frame.rmw_count_q <= 3'(RMW_ENTRIES));

  a_curve_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_walk.u_frame.curve_push |-> (u_walk.u_frame.curve_count_q < 3'd4 || u_walk.u_frame.curve_pop));

  a_kind_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) (reads_in_flight <= 8));

  a_done_with_group :
  assert property (@(posedge clk) disable iff (!rst_n) walk_done |-> sample_active_q);

  // Each walk read returns four cycles after its grant unless a run end drops it
  logic [4:1] walk_return_q;

  always @(posedge clk) begin
    if (!rst_n || value.run_end) begin
      walk_return_q <= '0;
    end else begin
      walk_return_q <= {walk_return_q[3:1], walk_grant && !walk_request.write};
      if (walk_rdata_valid != walk_return_q[4]) begin
        $error("walk read data valid %0b, expected %0b", walk_rdata_valid, walk_return_q[4]);
        failed <= 1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || value.run_end) begin
      reads_in_flight <= 0;
    end else begin
      if (reads_in_flight > reads_in_flight_max) reads_in_flight_max <= reads_in_flight;
      reads_in_flight <= reads_in_flight + ((walk_grant && !walk_request.write) ? 1 : 0)
                       - (walk_rdata_valid ? 1 : 0);
    end
  end

endmodule
