// Unit testbench of the whole transient search with the run marks driven directly.
module tb_dedisp_run;
  import kfs_pkg::*;

  parameter int unsigned LOG2_POINTS = 11;

  localparam int POINTS = 1 << LOG2_POINTS;
  localparam int FRAME = POINTS / 8;
  localparam int WORDS = POINTS / 16;
  localparam int REGION_FIRST = POINTS / 256;
  localparam int CURVE_ENTRIES = POINTS / 32;
  localparam int RUNS_MAX = 4096;
  localparam int CURVE_SETS_MAX = 8;
  localparam int VALUES_MAX = 1 << 21;
  localparam int TRIALS_MAX = 256;
  localparam longint NEVER = 64'h3fff_ffff_ffff_ffff;
  localparam int WALK_START = 14;  // walk of record t from c_t + 14
  localparam int ABORT_DELAY = 24;  // record_abort after a broken frame
  localparam int ANSWER_TIMEOUT = 20;

  typedef logic [OVERLAY_DATA_W-1:0] word_t;

  // Run ends
  localparam int END_STOP = 0;
  localparam int END_BROKEN = 1;
  localparam int END_COMMIT = 2;
  localparam int END_RESET = 3;

  // End decisions
  localparam int MODE_FIXED = 0;
  localparam int MODE_READ_COMMIT = 1;  // commit at the first frame boundary with a read in flight
  localparam int MODE_READ_BROKEN = 2;  // broken frame in the first cycle with a read in flight
  localparam int MODE_READ_RESET = 3;  // reset in the first cycle with a read in flight

  // Walk stalls
  localparam int STALL_DEADLINE = 1;

  typedef struct {
    int     gap;
    int     end_kind;
    int     end_mode;
    int     end_offset;
    int     reset_length;
    int     fb_enable;
    int     c;
    int     time_sum;
    int     bits;
    int     search_enable;
    int     groups;
    int     widths;
    int     shift;
    int     hold;
    int     k0;
    int     dk;
    int     threshold;
    int     diode_enable;
    int     diode_period;
    int     diode_on;
    int     curve_count;
    int     curve_set;
    longint first_spectrum;
    int     values_base;
    int     records_max;
    int     access_percent;
    int     stall_mode;
    int     stall_param;
    int     refused_write;
    int     pop_percent;
  } run_t;

  // Beat source: the current run and the one before it, whose last beats
  // may follow the restart mark
  typedef struct {
    bit     active;
    int     run;
    longint restart;
    longint run_end;
    int     c;
    int     time_sum;
    int     channels;
    int     enable;
    int     values_base;
    int     records_max;
    longint first_spectrum;
    int     end_kind;
  } source_t;

  typedef struct {
    bit write;
    int index;
    int data;
    bit refuse;
  } table_op_t;

  // CASE FILES
  run_t runs[RUNS_MAX];
  int run_count;
  logic [7:0] values_mem[VALUES_MAX];
  logic [15:0] curve_sets[CURVE_SETS_MAX*CURVE_ENTRIES];
  int trial_base[int];  // keyed by run * TRIALS_MAX + d
  int trial_ring[int];
  int trial_largest[int];
  int trial_smallest[int];
  string dir;
  int dump;
  int errors;

  function automatic int key(int run, int d);
    return run * TRIALS_MAX + d;
  endfunction

  task automatic read_case();
    int fd;
    int count;
    int run;
    int d;
    int base;
    int ring;
    int largest;
    int smallest;
    longint spectrum;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "tb_dedisp_run: +dir missing");
    fd = $fopen({dir, "/runs.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_dedisp_run: no %s/runs.txt", dir);
    run_count = 0;
    forever begin
      run_t r;
      count = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
          r.gap,
          r.end_kind,
          r.end_mode,
          r.end_offset,
          r.reset_length,
          r.fb_enable,
          r.c,
          r.time_sum,
          r.bits,
          r.search_enable,
          r.groups,
          r.widths,
          r.shift,
          r.hold,
          r.k0,
          r.dk,
          r.threshold,
          r.diode_enable,
          r.diode_period,
          r.diode_on,
          r.curve_count,
          r.curve_set,
          spectrum,
          r.values_base,
          r.records_max,
          r.access_percent,
          r.stall_mode,
          r.stall_param,
          r.refused_write,
          r.pop_percent
      );
      if (count != 30) break;
      r.first_spectrum = spectrum;
      runs[run_count]  = r;
      run_count++;
    end
    $fclose(fd);
    if (run_count == 0) $fatal(1, "tb_dedisp_run: no runs in %s/runs.txt", dir);
    fd = $fopen({dir, "/trials.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_dedisp_run: no %s/trials.txt", dir);
    while ($fscanf(
        fd, "%d %d %d %d %d %d\n", run, d, base, ring, largest, smallest
    ) == 6) begin
      trial_base[key(run, d)] = base;
      trial_ring[key(run, d)] = ring;
      trial_largest[key(run, d)] = largest;
      trial_smallest[key(run, d)] = smallest;
    end
    $fclose(fd);
    $readmemh({dir, "/values.hex"}, values_mem);
    $readmemh({dir, "/curves.hex"}, curve_sets);
  endtask

  // CLOCK
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DEVICE UNDER TEST
  kfs_cfg_t                  cfg;
  kfs_fb_value_t             value;
  kfs_overlay_req_t          overlay_request;
  kfs_overlay_rsp_t          overlay_response;
  kfs_table_req_t            table_req;
  kfs_table_rsp_t            table_rsp;
  logic                      stopped;
  logic               [12:0] curve_count;
  logic                      pop;
  kfs_search_entry_t         head;
  logic               [ 6:0] level;
  logic                      candidate_event;
  logic                      dropped_event;
  logic                      refused_event;
  logic                      searching;
  kfs_search_reason_e        reason;

  kfs_dedisp #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .cfg                        (cfg),
      .filterbank_dedisp_value    (value),
      .dedisp_filterbank_overlay  (overlay_request),
      .filterbank_dedisp_overlay  (overlay_response),
      .table_req                  (table_req),
      .dedisp_ctrl_table_rsp      (table_rsp),
      .ctrl_dedisp_stopped        (stopped),
      .ctrl_dedisp_curve_count    (curve_count),
      .ctrl_dedisp_pop            (pop),
      .dedisp_ctrl_head           (head),
      .dedisp_ctrl_level          (level),
      .dedisp_ctrl_candidate_event(candidate_event),
      .dedisp_ctrl_dropped_event  (dropped_event),
      .dedisp_ctrl_refused_event  (refused_event),
      .dedisp_ctrl_searching      (searching),
      .dedisp_ctrl_reason         (reason)
  );

  // ACCUMULATOR
  // The bound checker finds the datapath accesses as u_filterbank.acc_read
  // and u_filterbank.acc_write.
  logic run_end_cycle;
  int unsigned access_percent;
  logic hold_request;
  logic scramble;

  tb_dedisp_run_ram #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_filterbank (
      .clk           (clk),
      .rst_n         (rst_n),
      .request       (overlay_request),
      .response      (overlay_response),
      .loaded_enable (value.enable),
      .loaded_c      (value.channel_log2),
      .run_end_cycle (run_end_cycle),
      .access_percent(access_percent),
      .hold_request  (hold_request),
      .scramble      (scramble)
  );

  // The walk end is the checker's, which its deadline assertion uses
  logic sample_active;
  logic [15:0] sample_time;
  assign sample_active = u_dut.u_dedisp_checker.sample_active;
  assign sample_time   = u_dut.u_dedisp_checker.sample_time;

  // SCHEDULE STATE
  longint cycle;
  source_t source[2];  // 0 the current run, 1 the run before it
  int current;  // run index, -1 before the first
  int next_run;
  longint restart_at;  // planned E_r of the next run, NEVER while undecided
  longint earliest_restart;
  bit waiting;  // between runs
  longint reset_at;
  longint release_at;  // first cycle after a reset
  longint idle_from;  // the chain counts as stopped and idle from here
  longint abort_at;
  int loaded_curve;

  // Run state as the unit sees it
  bit run_open;  // from a restart mark to a run_end mark or reset
  longint mark_restart;  // cycle of the restart mark of the current run
  int mark_run;  // run of that restart mark
  longint mark_run_end;
  int store_record;  // latest record of the run whose record_start beat was driven
  bit admitted_seen;
  bit refused_seen;
  bit pending_violation;
  string pending_text;
  int store_words;
  int state_first;

  // Word A bookkeeping of the current run
  bit admission_written[TRIALS_MAX];
  int walk_written[TRIALS_MAX];  // time sample of the last boxcar write of word A
  int admission_count;

  // Stall of the last trial's state writes
  bit stall_armed;
  longint stall_release;
  longint last_state_grant;
  longint latency;  // walk end after the last state write of the last trial
  longint stall_error;
  longint stall_lead;  // release of the held writes, cycles before the deadline

  bit walk_seen_active;
  bit read_granted_now;  // a read was granted in the cycle last observed
  bit searching_rose;

  // Run ends and finish
  int runs_ended;
  int last_end_kind;
  int ended_run;

  // STATUS AND QUEUE OBSERVATION
  logic searching_q;
  kfs_search_reason_e reason_q;
  logic [6:0] level_q;

  // TABLE DRIVER
  table_op_t table_queue[$];
  bit table_busy;
  table_op_t table_op;
  longint table_request_cycle;
  logic [TABLE_TAG_W-1:0] table_tag;
  logic [15:0] curve_shadow[CURVE_ENTRIES];
  longint table_free_at;

  // STALL REQUEST VIEW
  // Registered, so the accumulator model sees them without a race with the
  // bench's own updates at the clock edge
  int last_state_a;
  int last_state_b;
  logic hold_enable;
  logic [OVERLAY_ADDR_W-1:0] hold_address;

  always_comb begin
    hold_request = hold_enable && overlay_request.valid && overlay_request.write
        && overlay_request.address[OVERLAY_ADDR_W-1:1] == hold_address[OVERLAY_ADDR_W-1:1];
  end

  // Reads granted in the last three cycles, whose data is still to come
  logic [2:0] read_history_q;

  always_ff @(posedge clk) begin
    read_history_q <= {
      read_history_q[1:0],
      rst_n && overlay_request.valid && !overlay_request.write && overlay_response.grant
    };
  end

  // HELPERS
  function automatic int channels_of(int c);
    return POINTS >> (c + 1);
  endfunction

  function automatic int value_words_of(int c);
    return (channels_of(c) + 24) / 25;
  endfunction

  function automatic longint span_of(source_t s);
    return longint'(s.time_sum) * FRAME;
  endfunction

  function automatic longint close_of(source_t s, int t);
    return s.restart + longint'(t + 1) * span_of(s) - 1;
  endfunction

  function automatic logic [7:0] value_of(source_t s, int t, int channel);
    if (s.values_base < 0) return 8'd0;
    if (t >= s.records_max) begin
      $fatal(1, "tb_dedisp_run: run %0d needs values of record %0d, only %0d given", s.run, t,
             s.records_max);
    end
    return values_mem[s.values_base+t*s.channels+channel];
  endfunction

  // Beat of a source in cycle x: two beats per word of eight output values,
  // the last at c_t + 13, and only words whose input ended before the run end
  function automatic bit beat_of(source_t s, longint x, output int t, output int group);
    longint since;
    longint delta;
    longint c_t;
    int pairs;
    int word;
    int step;
    t = 0;
    group = 0;
    if (!s.active || s.enable == 0) return 0;
    since = x - s.restart - 12;
    if (since <= 0) return 0;
    t = int'((since + span_of(s) - 1) / span_of(s)) - 1;
    c_t = close_of(s, t);
    delta = c_t + 13 - x;
    step = 2 << s.c;
    pairs = s.channels / 8;
    if (delta % step > 1 || delta / step > pairs - 1) return 0;
    word = pairs - 1 - int'(delta / step);
    if (c_t - FRAME + longint'(step) * (word + 1) >= s.run_end) return 0;
    group = 2 * word + ((delta % step == 0) ? 1 : 0);
    return 1;
  endfunction

  // Value-store word as the Value store section packs it
  function automatic word_t store_word(source_t s, int t, int index);
    word_t word;
    word = '0;
    for (int field = 0; field < 25; field++) begin
      int channel;
      channel = 25 * index + field;
      if (channel < s.channels) word[8*field+:8] = value_of(s, t, channel);
    end
    return word;
  endfunction

  function automatic kfs_cfg_t config_of(run_t r);
    kfs_cfg_t value_cfg;
    value_cfg = '0;
    value_cfg.fb_enable = r.fb_enable[0];
    value_cfg.fb_channel_log2 = 3'(r.c);
    value_cfg.fb_time_sum = 9'(r.time_sum);
    value_cfg.fb_bits = 2'(r.bits);
    value_cfg.diode_enable = r.diode_enable[0];
    value_cfg.diode_period = 16'(r.diode_period);
    value_cfg.diode_on = 16'(r.diode_on);
    value_cfg.search_enable = r.search_enable[0];
    value_cfg.search_widths = 4'(r.widths);
    value_cfg.search_shift = 4'(r.shift);
    value_cfg.search_groups = 5'(r.groups);
    value_cfg.search_hold = 8'(r.hold);
    value_cfg.search_k0 = 24'(r.k0);
    value_cfg.search_dk = 16'(r.dk);
    value_cfg.search_threshold = 16'(r.threshold);
    return value_cfg;
  endfunction

  function automatic int trials_of(run_t r);
    if (r.groups == 0) return 16;
    if (r.groups > 16) return 256;
    return 16 * r.groups;
  endfunction

  function automatic bit search_on(run_t r);
    return r.search_enable != 0 && r.fb_enable != 0 && r.c >= 4;
  endfunction

  function automatic bit admitted_expected(int run);
    return trial_base.exists(key(run, 0));
  endfunction

  task automatic fail(string text);
    $display("ERROR %0d: %s", cycle, text);
    $fdisplay(dump, "ERROR %0d %s", cycle, text);
    errors++;
    if (errors > 40) $fatal(1, "tb_dedisp_run: too many errors");
  endtask

  // Time sample of the walk running in cycle x, -1 outside the walks
  function automatic int walk_of(source_t s, longint x);
    longint since;
    if (!s.active || x < s.restart + longint'(span_of(s)) - 1 + WALK_START) return -1;
    since = x - s.restart - WALK_START + 1;
    return int'(since / span_of(s)) - 1;
  endfunction

  // OBSERVATION, ONE CYCLE
  task automatic observe(longint x);
    int   address;
    bit   request;
    bit   granted;
    run_t r;
    request = rst_n && overlay_request.valid;
    granted = request && overlay_response.grant;
    address = int'(overlay_request.address);
    read_granted_now = granted && !overlay_request.write;
    searching_rose = searching && !searching_q;

    // Status, level, events
    if (searching !== searching_q || reason !== reason_q) begin
      $fdisplay(dump, "S %0d %0d %0d", x, searching, int'(reason));
      if (run_open && current >= 0 && x > mark_restart) begin
        if (searching) admitted_seen = 1;
        if (reason != SEARCH_ADMITTED) refused_seen = 1;
      end
    end
    searching_q = searching;
    reason_q = reason;
    if (level !== level_q) $fdisplay(dump, "L %0d %0d", x, level);
    level_q = level;
    if (candidate_event) $fdisplay(dump, "V %0d C", x);
    if (dropped_event) $fdisplay(dump, "V %0d D", x);
    if (refused_event) $fdisplay(dump, "V %0d X", x);
    if (candidate_event && dropped_event) fail("a push both accepted and dropped in one cycle");
    if (pop) $fdisplay(dump, "P %0d %0d %032x", x, level, head);

    // A non-store request one cycle before the admitting verdict shows is allowed
    if (pending_violation && !searching_rose) fail(pending_text);
    if (pending_violation && searching_rose) $fdisplay(dump, "U %0d", x - 1);
    pending_violation = 0;

    // Requests against Overlay port use and Run end
    if (request) begin
      if (address < REGION_FIRST || address >= WORDS) begin
        fail($sformatf("request to word %0d outside the search region", address));
      end
      // The run of the last restart mark owns the request, also in the cycle E
      // of a commit, when the bench has already begun the next run
      if (!run_open || mark_run < 0) begin
        fail($sformatf("request to word %0d with no run open", address));
      end else begin
        r = runs[mark_run];
        if (x == mark_restart || x == mark_restart + 1) begin
          fail($sformatf("request in cycle %0d of the restart mark %0d", x, mark_restart));
        end
        if (x < mark_restart - 1 + 9) fail("request before E_r + 9");
        if (!search_on(r)) fail("request in a run without the search or with check 1 failed");
        if (refused_seen) fail("request after a refusal");
        if (!admitted_seen) begin
          if (!(overlay_request.write && address >= REGION_FIRST
                && address < REGION_FIRST + 2 * store_words)) begin
            pending_violation = 1;
            pending_text = $sformatf("request to word %0d before an admitting verdict", address);
          end
        end
      end
    end
    if (rst_n && current >= 0 && (x == mark_run_end || x == mark_run_end + 1) && request) begin
      fail($sformatf("request in cycle %0d after the run_end mark %0d", x, mark_run_end));
    end

    // Granted writes
    if (granted && overlay_request.write && run_open && current >= 0 && mark_run == current) begin
      r = runs[current];
      if (address >= REGION_FIRST && address < REGION_FIRST + 2 * store_words) begin
        int slot;
        int index;
        slot  = (address - REGION_FIRST) / store_words;
        index = (address - REGION_FIRST) % store_words;
        if (store_record < 0) begin
          fail($sformatf("value-store write to word %0d before record 0 starts", address));
        end else if (slot != store_record % 2) begin
          fail($sformatf(
               "value-store write to slot %0d while record %0d is stored", slot, store_record));
        end else if (overlay_request.wdata !== store_word(source[0], store_record, index)) begin
          fail($sformatf(
               "value-store word %0d of record %0d: %050x, expected %050x",
               index,
               store_record,
               overlay_request.wdata,
               store_word(
                   source[0], store_record, index
               )
               ));
        end
      end else if (admitted_expected(
              current
          ) && address >= state_first && address < state_first + 2 * trials_of(
              r
          ) && (address - state_first) % 2 == 0) begin
        check_word_a(x, (address - state_first) / 2, overlay_request.wdata);
      end
    end
    if (granted && overlay_request.write && (address == last_state_a || address == last_state_b)) begin
      last_state_grant = x;
    end

    // Walk ends: time sample, cycles from the walk start and to the deadline
    if (!sample_active && walk_seen_active && current >= 0) begin
      int t;
      t = walk_of(source[0], x - 1);
      $fdisplay(dump, "W %0d %0d %0d %0d", current, t, x - 1 - (close_of(source[0], t
                ) + WALK_START), x - 1 - close_of(source[0], t + 1));
    end
    walk_seen_active = sample_active;

    // Table answers
    observe_table(x);
  endtask

  task automatic check_word_a(longint x, int d, word_t data);
    int run;
    int t;
    int base;
    int ring;
    int largest;
    int smallest;
    int expected_count;
    run = current;
    base = trial_base[key(run, d)];
    ring = trial_ring[key(run, d)];
    largest = trial_largest[key(run, d)];
    smallest = trial_smallest[key(run, d)];
    if (int'(data[12:0]) != base || int'(data[22:13]) != ring || int'(data[47:36]) != largest
        || int'(data[59:48]) != smallest || data[199:132] != '0) begin
      fail($sformatf(
           "word A of trial %0d: base %0d, ring words %0d, D %0d, m %0d, expected %0d %0d %0d %0d",
           d,
           data[12:0],
           data[22:13],
           data[47:36],
           data[59:48],
           base,
           ring,
           largest,
           smallest
           ));
    end
    t = walk_of(source[0], x);
    if (t < 0) begin
      // Admission write
      if (admission_written[d]) fail($sformatf("admission writes word A of trial %0d twice", d));
      admission_written[d] = 1;
      admission_count++;
      if (data[35:23] != '0 || data[75:60] != '0 || data[131:76] != '0) begin
        fail($sformatf("admission word A of trial %0d not cleared: %050x", d, data));
      end
    end else begin
      if (!admission_written[d]) fail($sformatf("trial %0d walks before its admission write", d));
      if (walk_written[d] == t)
        fail($sformatf("word A of trial %0d written twice in time sample %0d", d, t));
      if (walk_written[d] != t - 1) begin
        fail($sformatf("word A of trial %0d: time sample %0d follows %0d", d, t, walk_written[d]));
      end
      walk_written[d] = t;
      if (x > close_of(source[0], t + 1)) begin
        fail($sformatf("word A of trial %0d for time sample %0d after its deadline", d, t));
      end
      // count of completed samples and the pointer for the next time sample
      expected_count = t - (largest - smallest) + 1;
      if (expected_count < 0) expected_count = 0;
      if (expected_count > 65535) expected_count = 65535;
      if (int'(data[75:60]) != expected_count) begin
        fail($sformatf(
             "word A of trial %0d in time sample %0d: count %0d, expected %0d",
             d,
             t,
             data[75:60],
             expected_count
             ));
      end
      if (int'(data[35:23]) != (t + 1) % (8 * ring)) begin
        fail($sformatf(
             "word A of trial %0d in time sample %0d: pointer %0d, expected %0d",
             d,
             t,
             data[35:23],
             (t + 1) % (8 * ring)
             ));
      end
    end
  endtask

  task automatic observe_table(longint x);
    if (!rst_n) return;
    if (table_rsp.done && !table_busy) fail("curve answer without a request");
    if (!table_busy) return;
    if (table_rsp.done) begin
      longint latency_seen;
      latency_seen = x - table_request_cycle;
      if (table_rsp.tag != table_tag) fail("curve answer with another tag");
      if (table_op.refuse) begin
        if (!table_rsp.error || latency_seen != 1) begin
          fail($sformatf(
               "curve write while running: error %0b after %0d cycles, expected a refusal at r + 1",
               table_rsp.error,
               latency_seen
               ));
        end
      end else if (table_rsp.error) begin
        fail($sformatf(
             "curve %s of entry %0d refused", table_op.write ? "write" : "read", table_op.index));
      end else if (table_op.write) begin
        if (latency_seen < 6 || latency_seen > 8) begin
          fail($sformatf("curve write answered after %0d cycles", latency_seen));
        end
        curve_shadow[table_op.index] = 16'(table_op.data);
      end else begin
        if (latency_seen < 5 || latency_seen > 6)
          fail($sformatf("curve read answered after %0d cycles", latency_seen));
        if (table_rsp.rdata !== {16'd0, curve_shadow[table_op.index]}) begin
          fail($sformatf(
               "curve entry %0d reads %08x, expected %04x",
               table_op.index,
               table_rsp.rdata,
               curve_shadow[table_op.index]
               ));
        end
      end
      table_busy = 0;
      table_free_at = x + 2;
    end else if (x - table_request_cycle > ANSWER_TIMEOUT) begin
      fail($sformatf("curve request of entry %0d not answered", table_op.index));
      table_busy = 0;
      table_free_at = x + 2;
    end
  endtask

  // DRIVE, ONE CYCLE
  kfs_fb_value_t next_value;

  task automatic start_run(longint x);
    run_t r;
    source[1] = source[0];
    current   = next_run;
    next_run++;
    r = runs[current];
    source[0].active = 1;
    source[0].run = current;
    source[0].restart = x;
    source[0].run_end = (r.end_mode == MODE_FIXED && r.end_kind != END_RESET) ? x + r.end_offset : NEVER;
    source[0].c = r.c;
    source[0].time_sum = r.time_sum;
    source[0].channels = channels_of(r.c);
    source[0].enable = r.fb_enable;
    source[0].values_base = r.values_base;
    source[0].records_max = r.records_max;
    source[0].first_spectrum = r.first_spectrum;
    source[0].end_kind = r.end_kind;
    reset_at = (r.end_kind == END_RESET && r.end_mode == MODE_FIXED) ? x + r.end_offset : NEVER;
    cfg <= config_of(r);
    curve_count <= 13'(r.curve_count);
    access_percent <= r.access_percent;
    waiting = 0;
    restart_at = NEVER;
    stall_armed = 0;
    latency = -1;
    stall_error = 0;
    if (search_on(r)) begin
      last_state_a = REGION_FIRST + 2 * value_words_of(r.c) + 2 * (trials_of(r) - 1);
      last_state_b = last_state_a + 1;
    end else begin
      last_state_a = -1;
      last_state_b = -1;
    end
    $fdisplay(dump, "B %0d %0d", current, x);
  endtask

  task automatic end_run(longint x, bit by_reset);
    run_t r;
    r = runs[current];
    runs_ended++;
    last_end_kind = r.end_kind;
    ended_run = current;
    if (by_reset) begin
      $fdisplay(dump, "E %0d %0d %0d", current, -1, x);
    end else begin
      source[0].run_end = x;
      $fdisplay(dump, "E %0d %0d %0d", current, x, -1);
    end
    if (next_run < run_count) begin
      run_t following;
      following = runs[next_run];
      if (following.gap == 0 && !by_reset) begin
        if (r.end_kind != END_COMMIT)
          $fatal(1, "tb_dedisp_run: run %0d has gap 0 after a stop", next_run);
        restart_at = x;
      end else begin
        waiting = 1;
        earliest_restart = by_reset ? x + r.reset_length + following.gap : x + following.gap;
        if (following.curve_set >= 0 && following.curve_set != loaded_curve) begin
          load_curve(following.curve_set);
        end
      end
    end
  endtask

  task automatic load_curve(int set);
    for (int entry = 0; entry < CURVE_ENTRIES; entry++) begin
      table_queue.push_back('{1'b1, entry, int'(curve_sets[set*CURVE_ENTRIES+entry]), 1'b0});
    end
    for (int entry = 0; entry < CURVE_ENTRIES; entry += 7) begin
      table_queue.push_back('{1'b0, entry, 0, 1'b0});
    end
    loaded_curve = set;
  endtask

  task automatic drive(longint x);
    int   t;
    int   group;
    run_t r;
    next_value = value;
    next_value.valid = 1'b0;
    next_value.record_start = 1'b0;
    next_value.record_end = 1'b0;
    next_value.record_abort = 1'b0;
    next_value.close = 1'b0;
    next_value.restart = 1'b0;
    next_value.run_end = 1'b0;
    run_end_cycle <= 1'b0;
    scramble <= 1'b0;
    pop <= 1'b0;
    cover_search_open <= run_open && current >= 0 && search_on(runs[current]);
    cover_admission_incomplete <= current >= 0 && admission_count < trials_of(runs[current]);
    cover_late_walk <= current >= 0 && walk_of(source[0], x) > 65535;

    // Reset: the marks stop and the loaded fields return to 0
    if (current >= 0 && reset_at == NEVER && source[0].run_end == NEVER
        && runs[current].end_mode == MODE_READ_RESET && x >= source[0].restart + runs[current].end_offset
        && (read_granted_now || read_history_q[0])) begin
      reset_at = x;
    end
    if (x == reset_at) begin
      int index;
      ended_run = current;
      end_state(x, END_RESET, read_granted_now || read_history_q[0]);
      rst_n <= 1'b0;
      release_at = x + runs[current].reset_length;
      table_queue.delete();
      table_busy = 0;
      // A curve write in the first cycle after the reset, its read back and the restore
      index = $urandom_range(CURVE_ENTRIES - 1);
      table_queue.push_back('{1'b1, index, int'(curve_shadow[index] ^ 16'h5a5a), 1'b0});
      table_queue.push_back('{1'b0, index, 0, 1'b0});
      table_queue.push_back('{1'b1, index, int'(curve_shadow[index]), 1'b0});
      table_queue.push_back('{1'b0, index, 0, 1'b0});
      table_free_at = release_at;
      end_run(x, 1);
      source[0].active = 0;
      source[1].active = 0;
      reset_at = NEVER;
      run_open = 0;
      current = -1;
      stall_armed = 0;
      hold_enable <= 1'b0;
      abort_at   = NEVER;
      next_value = '0;
      value <= '0;
      curve_count <= '0;
      stopped <= 1'b1;
      table_req <= '0;
      idle_from = x;
      cover_search_open <= 1'b0;
      cover_admission_incomplete <= 1'b0;
      cover_broken <= 1'b0;
      cover_late_walk <= 1'b0;
      return;
    end
    if (!rst_n && x < release_at) return;
    if (!rst_n) begin
      rst_n <= 1'b1;
      pop   <= 1'b1;  // pop of the empty queue in the first cycle after the reset
      $fdisplay(dump, "Y %0d", x);
    end

    // Run end decisions of this cycle
    if (current >= 0 && source[0].run_end == NEVER && reset_at == NEVER) begin
      bit in_flight;
      r = runs[current];
      in_flight = read_granted_now || read_history_q[0];
      if (r.end_mode == MODE_READ_COMMIT && x >= source[0].restart + r.end_offset
          && (x - source[0].restart) % FRAME == 0 && in_flight) begin
        source[0].run_end = x;
      end
      if (r.end_mode == MODE_READ_BROKEN && x >= source[0].restart + r.end_offset && in_flight) begin
        source[0].run_end = x;
      end
      if (r.end_mode != MODE_FIXED && x >= source[0].restart + longint'(r.records_max) * span_of(
              source[0]
          ) && (x - source[0].restart) % FRAME == 0) begin
        // No read was in flight at a possible end, so the run ends at a frame boundary
        $fdisplay(dump, "F %0d %0d", current, x);
        if (r.end_mode == MODE_READ_RESET) reset_at = x + 1;
        else source[0].run_end = x;
      end
    end
    if (current >= 0 && x == source[0].run_end) begin
      r = runs[current];
      run_end_cycle <= 1'b1;
      if (r.end_kind == END_BROKEN) begin
        // The filterbank aborts the record only when its last spectrum is broken
        // after the record's first word has its input
        longint since;
        longint last_spectrum;
        since = x - source[0].restart;
        last_spectrum = (since / span_of(source[0])) * span_of(source[0]) + span_of(source[0]) -
            FRAME;
        if (since >= last_spectrum && since - last_spectrum > longint'(2 << source[0].c) - 1) begin
          abort_at = x + ABORT_DELAY;
        end
      end
      end_run(x, 0);
      if (r.end_kind != END_COMMIT) idle_from = x + 20;
    end

    // Restart of the next run
    // A stopped chain needs a few cycles between STOP falling and the restart
    if (waiting && next_run < run_count && table_queue.size() == 0 && !table_busy
        && restart_at == NEVER) begin
      longint lead;
      lead = (idle_from != NEVER && x >= idle_from) ? 8 : 1;
      if (x + lead >= earliest_restart) begin
        restart_at = (x + lead > earliest_restart) ? x + lead : earliest_restart;
        stopped <= 1'b0;
        idle_from = NEVER;
      end
    end
    if (x == restart_at) start_run(x);

    // Marks and beats
    for (int which = 0; which < 2; which++) begin
      source_t s;
      s = source[which];
      if (!s.active) continue;
      if (which == 0 && x == s.restart + 1) begin
        next_value.restart = 1'b1;
        next_value.enable = s.enable[0];
        next_value.channel_log2 = 3'(s.c);
        next_value.time_sum_m1 = 8'(s.time_sum - 1);
        next_value.bits = 2'(runs[s.run].bits);
      end
      if (x == s.run_end + 1 && s.end_kind != END_RESET) next_value.run_end = 1'b1;
      if (x > s.restart && (x - s.restart) % span_of(s) == 0 && x - 1 < s.run_end) begin
        next_value.close = 1'b1;
      end
      if (beat_of(s, x, t, group)) begin
        if (next_value.valid) $fatal(1, "tb_dedisp_run: two runs send a beat in cycle %0d", x);
        next_value.valid = 1'b1;
        next_value.group = SEARCH_GROUP_W'(group);
        next_value.record_start = group == 0;
        next_value.record_end = group == s.channels / 4 - 1;
        next_value.first_spectrum = SPECTRUM_W'(s.first_spectrum + longint'(t) * s.time_sum);
        for (int i = 0; i < 4; i++) next_value.value[i] = value_of(s, t, 4 * group + i);
        if (which == 0 && group == 0 && x >= s.restart + 13) begin
          store_record = t;
        end
        if (which == 1 && source[0].active && x >= source[0].restart + 1 && x <= source[0].restart + 12) begin
          $fdisplay(dump, "O %0d %0d %0d", x, x - source[0].restart, group);
        end
      end
    end
    if (x == abort_at) begin
      next_value.record_abort = 1'b1;
      abort_at = NEVER;
      $fdisplay(dump, "A %0d", x);
    end
    value <= next_value;

    cover_broken <= next_value.run_end && last_end_kind == END_BROKEN;
    if (next_value.run_end)
      end_state(x - 1, last_end_kind, read_granted_now || read_history_q[1:0] != '0);

    // Unit view of the marks
    if (next_value.run_end) begin
      run_open = 0;
      mark_run_end = x;
      stall_armed = 0;
    end
    if (next_value.restart) begin
      run_open = 1;
      mark_restart = x;
      mark_run = current;
      store_record = -1;
      admitted_seen = 0;
      refused_seen = 0;
      pending_violation = 0;
      admission_count = 0;
      for (int d = 0; d < TRIALS_MAX; d++) begin
        admission_written[d] = 0;
        walk_written[d] = -1;
      end
      store_words = value_words_of(source[0].c);
      state_first = REGION_FIRST + 2 * store_words;
      scramble <= 1'b1;
    end

    // Live settings change after the restart mark, which the unit must not follow
    if (current >= 0 && x == source[0].restart + 3 && next_run < run_count) begin
      cfg <= config_of(runs[next_run]);
    end

    // Chain stopped and idle
    if (idle_from != NEVER && x >= idle_from) stopped <= 1'b1;

    // Deadline checks of the current run
    if (current >= 0 && run_open) begin
      check_deadlines(x);
      drive_stall(x);
    end

    // Table requests
    drive_table(x);

    // Pops, never in consecutive cycles
    if (rst_n && !pop && current >= 0 && x != release_at) begin
      if ((level_q != 0 && $urandom_range(
              99
          ) < runs[current].pop_percent) || $urandom_range(
              999
          ) == 0) begin
        pop <= 1'b1;
      end
    end
  endtask

  // State at a run end E or a reset: walk active, read in flight, status and
  // admission writes in the cycle before
  task automatic end_state(longint x, int kind, bit in_flight);
    $fdisplay(dump, "M %0d %0d %0d %0d %0d %0d %0d %0d", ended_run, x, sample_active, in_flight,
              searching, int'(reason), admission_count, kind);
  endtask

  task automatic check_deadlines(longint x);
    run_t   r;
    longint bound;
    r = runs[current];
    if (!admitted_expected(current)) return;
    // Word A writes of the admission
    bound = source[0].restart + channels_of(r.c) + 2 * trials_of(r) + 64;
    if (x == bound + 1 && admitted_seen && admission_count != trials_of(r)) begin
      fail($sformatf(
           "%0d of %0d admission writes of word A by E_r + V + 2N_DM + 64",
           admission_count,
           trials_of(
               r
           )
           ));
    end
    // Every trial's word A of time sample t by the close mark of record t + 1
    if (x > source[0].restart + 1 && (x - source[0].restart) % span_of(
            source[0]
        ) == 0 && x - 1 < source[0].run_end) begin
      int t;
      t = int'((x - source[0].restart) / span_of(source[0])) - 2;
      if (t >= 0 && admitted_seen) begin
        for (int d = 0; d < trials_of(r); d++) begin
          if (walk_written[d] != t) begin
            fail($sformatf("trial %0d has no word A write for time sample %0d by its deadline", d, t
                 ));
          end
        end
      end
    end
  endtask

  // Deadline stall: the last trial's state writes wait so that the walk ends
  // stall_param cycles before its deadline, set from the latency seen in the
  // walk before
  logic sample_active_q;

  task automatic drive_stall(longint x);
    run_t r;
    int   t;
    r = runs[current];
    hold_enable  <= stall_armed && x < stall_release;
    hold_address <= OVERLAY_ADDR_W'(last_state_a);
    if (r.stall_mode != STALL_DEADLINE) return;
    if (sample_active_q && !sample_active) begin
      longint walk_end;
      walk_end = x - 2;
      t = walk_of(source[0], walk_end);
      if (stall_armed) begin
        stall_error = walk_end - (close_of(source[0], t + 1) - r.stall_param);
        stall_lead  = stall_lead + stall_error;
        $fdisplay(dump, "K %0d %0d %0d %0d", current, t, walk_end - close_of(source[0], t + 1),
                  stall_error);
      end else if (t >= 0) begin
        latency = walk_end - last_state_grant;
      end
    end
    t = walk_of(source[0], x);
    if (t >= 2 && x == close_of(source[0], t) + WALK_START && latency >= 0) begin
      if (!stall_armed) stall_lead = r.stall_param + latency + 16;
      stall_armed   = 1;
      stall_release = close_of(source[0], t + 1) - stall_lead;
    end
  endtask

  task automatic drive_table(longint x);
    table_req <= table_busy ? table_req : '0;
    if (!rst_n && x < release_at) return;
    // A curve write and a read while a run is active, once per marked run
    if (current >= 0 && run_open && runs[current].refused_write != 0
        && x == source[0].restart + 100) begin
      int index;
      index = $urandom_range(CURVE_ENTRIES - 1);
      table_queue.push_back('{1'b1, index, int'(curve_shadow[index] ^ 16'h0f0f), 1'b1});
      table_queue.push_back('{1'b0, index, 0, 1'b0});
    end
    // A write that must be accepted waits for the chain to be stopped and idle
    if (!table_busy && table_queue.size() != 0 && x >= table_free_at
        && (!table_queue[0].write || table_queue[0].refuse || (idle_from != NEVER && x >= idle_from))) begin
      kfs_table_req_t request;
      table_op = table_queue.pop_front();
      table_tag = table_tag + 1'b1;
      request = '0;
      request.valid = 1'b1;
      request.write = table_op.write;
      request.table_id = TABLE_SEARCH_CURVE;
      request.tag = table_tag;
      request.index = TABLE_INDEX_W'(table_op.index);
      request.wdata = 32'(table_op.data) | 32'hABCD_0000;
      table_req <= request;
      table_busy = 1;
      table_request_cycle = x;
    end
  endtask

  // MAIN LOOP
  initial begin
    read_case();
    dump = $fopen({dir, "/dump.txt"}, "w");
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    cfg = '0;
    value = '0;
    table_req = '0;
    stopped = 1'b1;
    curve_count = '0;
    pop = 1'b0;
    run_end_cycle = 1'b0;
    access_percent = 0;
    scramble = 1'b0;
    current = -1;
    next_run = 0;
    restart_at = NEVER;
    reset_at = NEVER;
    release_at = 5;
    idle_from = 0;
    abort_at = NEVER;
    loaded_curve = -1;
    run_open = 0;
    mark_restart = -10;
    mark_run = -1;
    mark_run_end = -10;
    source[0].active = 0;
    source[1].active = 0;
    table_busy = 0;
    table_tag = '0;
    table_free_at = 6;
    store_record = -1;
    last_state_a = -1;
    last_state_b = -1;
    runs_ended = 0;
    last_end_kind = END_STOP;
    hold_enable = 1'b0;
    hold_address = '0;
    searching_q = 1'b0;
    reason_q = SEARCH_ADMITTED;
    level_q = '0;
    waiting = 1;
    earliest_restart = 40 + runs[0].gap;
    for (int entry = 0; entry < CURVE_ENTRIES; entry++) curve_shadow[entry] = 'x;
    if (runs[0].curve_set >= 0) load_curve(runs[0].curve_set);
  end

  always @(posedge clk) begin
    observe(cycle);
    sample_active_q <= sample_active;
    drive(cycle + 1);
    cycle <= cycle + 1;
    if (runs_ended == run_count && cycle > idle_from + 200) begin
      $fdisplay(dump, "Z %0d", cycle);
      $fclose(dump);
      $display("tb_dedisp_run: %0d runs, %0d cycles, %0d errors", run_count, cycle, errors);
      if (errors != 0) $fatal(1, "tb_dedisp_run: FAILED");
      $finish;
    end
  end

  // COVER POINTS
  // Flags of the bench state for the cycle being driven, set with the marks
  logic cover_search_open;  // a run with the search on was open before this cycle
  logic cover_admission_incomplete;
  logic cover_broken;
  logic cover_late_walk;  // the walk of a record past 65,535

  initial begin
    cover_search_open = 1'b0;
    cover_admission_incomplete = 1'b0;
    cover_broken = 1'b0;
    cover_late_walk = 1'b0;
  end

  tb_dedisp_run_cover u_cover (
      .clk              (clk),
      .rst_n            (rst_n),
      .restart_mark     (value.restart),
      .run_end_mark     (value.run_end),
      .close_mark       (value.close),
      .value_beat       (value.valid),
      .broken_end       (cover_broken),
      .admission_open   (cover_search_open && !searching && reason == SEARCH_ADMITTED),
      .admission_writing(searching && cover_admission_incomplete),
      .read_in_flight   (read_history_q != '0),
      .sample_active    (sample_active),
      .time_held        (sample_active && sample_time == 16'hffff && cover_late_walk)
  );

endmodule
