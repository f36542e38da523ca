// Unit testbench for the delay curve table and the admission of the search.
module tb_curve;
  import kfs_pkg::*;

  parameter int unsigned LOG2_POINTS = 12;

  localparam int unsigned ENTRIES = (1 << LOG2_POINTS) / 32;
  localparam int unsigned CURVE_ADDR_W = LOG2_POINTS - 6;
  localparam int unsigned INDEX_W = LOG2_POINTS - 5;
  localparam int unsigned WORD_ADDR_W = LOG2_POINTS - 4;
  localparam int unsigned MAX_CASES = 512;
  localparam int unsigned ANSWER_BOUND = 8;
  localparam int unsigned READ_ANSWER = 5;
  localparam int unsigned WRITE_ANSWER = 6;
  localparam int unsigned TABLE_TIMEOUT = 64;
  localparam int unsigned FOREIGN_WAIT = 16;
  localparam int unsigned BUSY_WINDOW = 32;  // filterbank accesses, at most 2 in any window
  localparam int unsigned ABANDON_TAIL = 300;
  localparam int unsigned WALK_PHASE = 600;

  // Case line, most significant first, as curve_model.py writes it
  typedef struct packed {
    logic        fb_enable;
    logic [2:0]  channel_log2;
    logic [7:0]  time_sum_m1;
    logic [12:0] curve_count;
    logic        diode_enable;
    logic [15:0] diode_period;
    logic [15:0] diode_on;
    logic [4:0]  groups;
    logic [3:0]  widths;
    logic [23:0] k0;
    logic [15:0] dk;
    logic [15:0] abandon_at;
    logic        walk_reads;
    logic        load;
  } case_t;

  typedef enum int unsigned {
    ANSWER_REFUSED,
    ANSWER_READ,
    ANSWER_WRITE,
    ANSWER_KINDS
  } answer_kind_e;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DEVICE UNDER TEST
  kfs_table_req_t                          table_req;
  kfs_table_rsp_t                          table_rsp;
  logic                                    stopped;
  logic                                    walk_curve_read;
  logic               [  CURVE_ADDR_W-1:0] walk_curve_word;
  logic                                    curve_walk_valid;
  logic               [              31:0] curve_word;
  logic                                    admit_start;
  logic                                    admit_abandon;
  case_t                                   settings;
  logic               [              12:0] channels;
  logic               [   WORD_ADDR_W-1:0] store_words;
  logic               [   WORD_ADDR_W-1:0] state_first;
  logic                                    decreasing;
  logic                                    verdict;
  kfs_search_reason_e                      verdict_reason;
  logic                                    state_write;
  logic               [   WORD_ADDR_W-1:0] state_address;
  logic               [OVERLAY_DATA_W-1:0] state_wdata;
  logic                                    state_grant;
  logic                                    state_ready;
  logic                                    withhold;

  assign state_grant = state_write & ~withhold;

  kfs_dedisp_curve #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .table_req       (table_req),
      .table_rsp       (table_rsp),
      .stopped         (stopped),
      .walk_curve_read (walk_curve_read),
      .walk_curve_word (walk_curve_word),
      .curve_walk_valid(curve_walk_valid),
      .curve_walk_data (curve_word),
      .admit_start     (admit_start),
      .admit_abandon   (admit_abandon),
      .fb_enable       (settings.fb_enable),
      .channel_log2    (settings.channel_log2),
      .time_sum_m1     (settings.time_sum_m1),
      .curve_count     (settings.curve_count),
      .diode_enable    (settings.diode_enable),
      .diode_period    (settings.diode_period),
      .diode_on        (settings.diode_on),
      .groups          (settings.groups),
      .widths          (settings.widths),
      .k0              (settings.k0),
      .dk              (settings.dk),
      .channels        (channels),
      .store_words     (store_words),
      .state_first     (state_first),
      .decreasing      (decreasing),
      .verdict         (verdict),
      .verdict_reason  (verdict_reason),
      .state_write     (state_write),
      .state_address   (state_address),
      .state_wdata     (state_wdata),
      .state_grant     (state_grant),
      .state_ready     (state_ready)
  );

  logic answer_at_bound;

  kfs_table_answer_checker #(
      .TABLE_ID    (TABLE_SEARCH_CURVE),
      .ANSWER_BOUND(ANSWER_BOUND)
  ) u_answer_checker (
      .clk            (clk),
      .rst_n          (rst_n),
      .table_req      (table_req),
      .table_rsp      (table_rsp),
      .answer_at_bound(answer_at_bound)
  );

  // The search side reads the curve RAM on alternate cycles at most
  logic search_read_q;

  always_ff @(posedge clk) begin
    search_read_q <= u_dut.search_read;
  end

  a_search_alternate :
  assert property (@(posedge clk) disable iff (!rst_n) !(u_dut.search_read && search_read_q));

  a_scan_apart_from_walk :
  assert property (@(posedge clk) disable iff (!rst_n) !(u_dut.scan_read && walk_curve_read));

  // CURVE SHADOW AND WALK READS
  // A table write is in the RAM for every read issued from its done cycle on.
  logic [15:0] shadow[ENTRIES];
  logic known[ENTRIES];  // entry written since the start
  logic [31:0] walk_expected[$];
  int unsigned walk_due[$];
  logic walk_known[$];
  int unsigned cycle;
  int unsigned walk_checks;
  int unsigned walk_errors;
  logic walk_enable;
  logic walk_read_q;
  int unsigned answer_count[ANSWER_KINDS][ANSWER_BOUND+1];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && table_rsp.done && !table_rsp.error && table_req.write) begin
      shadow[INDEX_W'(table_req.index)] = table_req.wdata[15:0];
      known[INDEX_W'(table_req.index)]  = 1'b1;
    end
    if (rst_n && walk_curve_read) begin
      walk_expected.push_back({shadow[2*walk_curve_word+1], shadow[2*walk_curve_word]});
      walk_known.push_back(known[2*walk_curve_word+1] && known[2*walk_curve_word]);
      walk_due.push_back(cycle + RAM_READ_LATENCY);
    end
    if (rst_n && curve_walk_valid != (walk_due.size() != 0 && walk_due[0] == cycle)) begin
      $display("FAIL: curve_walk_valid %0d in cycle %0d", curve_walk_valid, cycle);
      walk_errors++;
    end
    if (walk_due.size() != 0 && walk_due[0] == cycle) begin
      walk_checks++;
      if (walk_known[0] && curve_word !== walk_expected[0]) begin
        $display("FAIL: walk read returned %x, expected %x", curve_word, walk_expected[0]);
        walk_errors++;
      end
      void'(walk_due.pop_front());
      void'(walk_expected.pop_front());
      void'(walk_known.pop_front());
    end
  end

  always @(negedge clk) begin
    walk_read_q = walk_curve_read;
    walk_curve_read = walk_enable && !walk_read_q && ($urandom_range(2) != 0);
    walk_curve_word = CURVE_ADDR_W'($urandom());
  end

  // GRANTS
  // Filterbank accesses withhold up to 2 grants in every 32 cycles, and a
  // value-store write now and then takes the port first.
  int unsigned busy_cycles[$];

  always @(negedge clk) begin
    logic busy;
    while (busy_cycles.size() != 0 && busy_cycles[0] + BUSY_WINDOW <= cycle) begin
      void'(busy_cycles.pop_front());
    end
    busy = busy_cycles.size() < 2 && $urandom_range(15) == 0;
    if (busy) busy_cycles.push_back(cycle);
    withhold = busy || $urandom_range(99) == 0;
  end

  // TABLE ACCESSES
  int unsigned table_errors;
  logic        table_busy;

  task automatic table_access(input logic write, input kfs_table_id_e table_id,
                              input logic [TABLE_INDEX_W-1:0] index, input logic [31:0] wdata);
    int unsigned         age;
    logic                refuse;
    logic                foreign;
    answer_kind_e        kind;
    logic         [31:0] expected;

    wait (!table_busy);
    table_busy = 1'b1;
    foreign = table_id != TABLE_SEARCH_CURVE;
    refuse = 32'(index) >= ENTRIES || (write && !stopped);
    expected = 32'(index) < ENTRIES ? {16'b0, shadow[INDEX_W'(index)]} : '0;
    if (32'(index) < ENTRIES && !known[INDEX_W'(index)]) expected = 'x;
    table_req.valid = 1'b1;
    table_req.write = write;
    table_req.table_id = table_id;
    table_req.tag = table_req.tag + 1'b1;
    table_req.index = index;
    table_req.wdata = wdata;
    age = 0;
    forever begin
      @(posedge clk);
      #1;
      if (table_rsp.done) begin
        if (foreign) begin
          $display("FAIL: answer to a request of table %0d", table_id);
          table_errors++;
        end
        if (table_rsp.tag !== table_req.tag || table_rsp.error !== refuse) begin
          $display("FAIL: table answer tag %0d error %0d, expected %0d %0d", table_rsp.tag,
                   table_rsp.error, table_req.tag, refuse);
          table_errors++;
        end
        if (!refuse && !write && known[INDEX_W'(index)] && table_rsp.rdata !== expected) begin
          $display("FAIL: table read of %0d returned %x, expected %x", index, table_rsp.rdata,
                   expected);
          table_errors++;
        end
        kind = refuse ? ANSWER_REFUSED : write ? ANSWER_WRITE : ANSWER_READ;
        if ((kind == ANSWER_REFUSED && age != 0)
            || (kind == ANSWER_READ && (age + 1 < READ_ANSWER || age + 1 > READ_ANSWER + 1))
            || (kind == ANSWER_WRITE && (age + 1 < WRITE_ANSWER || age + 1 > ANSWER_BOUND))) begin
          $display("FAIL: table %s answered in r+%0d", kind.name(), age + 1);
          table_errors++;
        end else begin
          answer_count[kind][age+1]++;
        end
        // Control drops valid in the cycle after done
        @(negedge clk);
        @(negedge clk);
        table_req.valid = 1'b0;
        break;
      end
      age++;
      if (foreign && age == FOREIGN_WAIT) begin
        @(negedge clk);
        table_req.valid = 1'b0;
        break;
      end
      if (age > TABLE_TIMEOUT) $fatal(1, "table request not answered");
    end
    // Control leaves a cycle or more between requests
    @(negedge clk);
    if ($urandom_range(1) != 0) @(negedge clk);
    table_busy = 1'b0;
  endtask

  // Random reads, refused writes and foreign requests while a run is admitted
  logic background;

  // The check runs just after the edge, so that it never meets the main
  // sequence in one time step.
  initial begin
    forever begin
      @(negedge clk);
      #1;
      if (background && $urandom_range(3) == 0) begin
        case ($urandom_range(
            9
        ))
          0:
          table_access(1'b1, TABLE_SEARCH_CURVE, TABLE_INDEX_W'($urandom_range(ENTRIES - 1)),
                       $urandom());
          1:
          table_access(1'b0, TABLE_SEARCH_CURVE, TABLE_INDEX_W'(ENTRIES + $urandom_range(3)), '0);
          2: table_access(1'b0, TABLE_FB_GAIN, TABLE_INDEX_W'($urandom_range(ENTRIES - 1)), '0);
          default:
          table_access(1'b0, TABLE_SEARCH_CURVE, TABLE_INDEX_W'($urandom_range(ENTRIES - 1)), '0);
        endcase
      end
    end
  end

  // RESULT MONITOR
  int          output_file;
  int          case_index;
  int unsigned start_cycle;
  logic        ready_q;
  logic        verdict_seen;
  logic        admitted;

  always @(posedge clk) begin
    if (rst_n && case_index >= 0) begin
      if (verdict) begin
        $fwrite(output_file, "V %0d %0d %0d %0d %0d %0d %0d\n", case_index, verdict_reason,
                cycle - start_cycle, channels, store_words, state_first, decreasing);
        verdict_seen = 1'b1;
        admitted = verdict_reason == SEARCH_ADMITTED;
      end
      if (state_write && state_grant) begin
        $fwrite(output_file, "W %0d %0d %x %0d\n", case_index, state_address, state_wdata,
                cycle - start_cycle);
      end
      if (state_ready && !ready_q) begin
        $fwrite(output_file, "R %0d %0d\n", case_index, cycle - start_cycle);
      end
    end
    ready_q <= state_ready;
  end

  // STIMULUS
  case_t              cases       [        MAX_CASES];
  logic        [15:0] curves      [MAX_CASES*ENTRIES];
  int unsigned        case_count;
  string              case_path;
  string              curve_path;
  string              output_path;

  initial begin
    int unsigned wait_cycles;
    int unsigned bound;

    if (!$value$plusargs("cases=%s", case_path)) $fatal(1, "no +cases");
    if (!$value$plusargs("curves=%s", curve_path)) $fatal(1, "no +curves");
    if (!$value$plusargs("count=%d", case_count)) $fatal(1, "no +count");
    if (!$value$plusargs("out=%s", output_path)) $fatal(1, "no +out");
    if (case_count > MAX_CASES) $fatal(1, "too many cases");
    $readmemh(case_path, cases, 0, case_count - 1);
    $readmemh(curve_path, curves, 0, case_count * ENTRIES - 1);
    output_file = $fopen(output_path, "w");

    table_req = '0;
    stopped = 1'b1;
    walk_enable = 1'b0;
    walk_curve_read = 1'b0;
    admit_start = 1'b0;
    admit_abandon = 1'b0;
    background = 1'b0;
    table_busy = 1'b0;
    case_index = -1;
    cycle = 0;
    walk_checks = 0;
    walk_errors = 0;
    table_errors = 0;
    answer_count = '{default: '{default: 0}};
    for (int i = 0; i < $bits(case_t); i++) begin
      settings[i] = 1'($urandom());
    end
    for (int i = 0; i < ENTRIES; i++) begin
      known[i] = 1'b0;
    end
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int index = 0; index < case_count; index++) begin
      // Load the curve while stopped, with walk reads and read-backs between the writes
      if (cases[index].load) begin
        stopped = 1'b1;
        walk_enable = 1'b1;
        for (int o = 0; o < ENTRIES; o++) begin
          table_access(1'b1, TABLE_SEARCH_CURVE, TABLE_INDEX_W'(o), {
                       16'($urandom()), curves[index*ENTRIES+o]});
          if ($urandom_range(7) == 0) begin
            table_access(1'b0, TABLE_SEARCH_CURVE, TABLE_INDEX_W'($urandom_range(o)), '0);
          end
        end
        table_access(1'b1, TABLE_SEARCH_CURVE, TABLE_INDEX_W'(ENTRIES), $urandom());
        walk_enable = 1'b0;
        repeat (RAM_READ_LATENCY + 1) @(negedge clk);
      end

      // Admission, with refused writes and reads on the table port
      stopped = 1'b0;
      table_access(1'b1, TABLE_SEARCH_CURVE, TABLE_INDEX_W'($urandom_range(ENTRIES - 1)),
                   $urandom());
      wait (!table_busy);
      @(negedge clk);
      settings = cases[index];
      case_index = index;
      verdict_seen = 1'b0;
      admitted = 1'b0;
      $fwrite(output_file, "S %0d %0d %0d\n", index, settings.channel_log2, settings.groups);
      admit_start = 1'b1;
      start_cycle = cycle;
      background  = 1'b1;
      @(negedge clk);
      admit_start = 1'b0;
      bound = 8 * ENTRIES + 4 * 16 * 32'(settings.groups) + 400;
      wait_cycles = 0;
      while (wait_cycles < bound) begin
        if (settings.abandon_at != 0 && cycle - start_cycle == 32'(settings.abandon_at)) begin
          admit_abandon = 1'b1;
        end else begin
          admit_abandon = 1'b0;
        end
        @(negedge clk);
        wait_cycles++;
        if (settings.abandon_at != 0) begin
          if (wait_cycles > 32'(settings.abandon_at) + ABANDON_TAIL) break;
        end else if (verdict_seen && (!admitted || state_ready)) begin
          break;
        end
      end
      admit_abandon = 1'b0;
      repeat (8) @(negedge clk);
      background = 1'b0;
      repeat (2) @(negedge clk);
      wait (!table_busy);
      $fwrite(output_file, "X %0d\n", index);

      // Walk reads alone and against table reads
      if (settings.walk_reads) begin
        walk_enable = 1'b1;
        background  = 1'b1;
        repeat (WALK_PHASE) @(negedge clk);
        walk_enable = 1'b0;
        background  = 1'b0;
        repeat (2) @(negedge clk);
        wait (!table_busy);
        repeat (RAM_READ_LATENCY + 1) @(negedge clk);
      end
      case_index = -1;
    end
    $fclose(output_file);

    // ANSWER AGES
    for (int kind = 0; kind < ANSWER_KINDS; kind++) begin
      $write("table answers %-14s", answer_kind_e'(kind));
      for (int age = 1; age <= ANSWER_BOUND; age++) begin
        $write(" r+%0d:%0d", age, answer_count[kind][age]);
      end
      $write("\n");
    end
    $display("walk reads checked: %0d", walk_checks);
    if (answer_count[ANSWER_READ][READ_ANSWER+1] == 0) begin
      $display("FAIL: no read answered in r+%0d", READ_ANSWER + 1);
      table_errors++;
    end
    for (int age = WRITE_ANSWER + 1; age <= ANSWER_BOUND; age++) begin
      if (answer_count[ANSWER_WRITE][age] == 0) begin
        $display("FAIL: no write answered in r+%0d", age);
        table_errors++;
      end
    end
    if (walk_checks == 0) begin
      $display("FAIL: no walk read checked");
      walk_errors++;
    end
    if (table_errors != 0 || walk_errors != 0) begin
      $fatal(1, "%0d table errors, %0d walk read errors", table_errors, walk_errors);
    end
    $finish;
  end

endmodule
