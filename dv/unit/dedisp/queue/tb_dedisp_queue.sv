// Unit testbench for the candidate queue against a reference queue.
module tb_dedisp_queue;
  import kfs_pkg::*;

  localparam int unsigned DEPTH = 64;
  localparam int unsigned CYCLES_PER_PHASE = 6000;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DEVICE UNDER TEST
  logic push;
  kfs_search_entry_t entry;
  logic pop;
  kfs_search_entry_t head;
  logic [6:0] level;
  logic candidate_event;
  logic dropped_event;

  kfs_dedisp_queue u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .select_queue_push          (push),
      .select_queue_entry         (entry),
      .ctrl_dedisp_pop            (pop),
      .dedisp_ctrl_head           (head),
      .dedisp_ctrl_level          (level),
      .dedisp_ctrl_candidate_event(candidate_event),
      .dedisp_ctrl_dropped_event  (dropped_event)
  );

  // The assertions see the asynchronous reset as a disable condition.
  /* verilator lint_off SYNCASYNCNET */
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) level <= 7'(DEPTH));

  a_events_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(candidate_event && dropped_event));

  a_event_needs_push :
  assert property (@(posedge clk) disable iff (!rst_n) (candidate_event || dropped_event) |-> push);
  /* verilator lint_on SYNCASYNCNET */

  // REFERENCE QUEUE
  kfs_search_entry_t model[$];
  int unsigned errors;
  int unsigned checks;
  int unsigned serial;

  // Cover counts
  int unsigned pushes;
  int unsigned drops;
  int unsigned pops;
  int unsigned full_pop_push;
  int unsigned empty_pop_push;
  int unsigned empty_reads;
  int unsigned back_to_back_pops;
  int unsigned deep_pops;  // pops with more entries behind the head than the flops hold
  int unsigned resets_with_entries;
  int unsigned first_cycle_pushes;
  int unsigned last_pop_cycle;
  int unsigned cycle;

  function automatic kfs_search_entry_t make_entry();
    kfs_search_entry_t value;
    value          = '0;
    value.spectrum = {16'($urandom()), 32'($urandom())};
    value.trial    = 8'(serial);
    value.merged   = 8'($urandom());
    value.score    = $urandom();
    value.sigma    = 28'($urandom());
    value.width    = 3'($urandom());
    serial++;
    return value;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // Outputs are checked before the edge against the model's state, then the
  // model takes the cycle's pop and push.
  task automatic check_and_step(logic do_push, logic do_pop);
    kfs_search_entry_t expected_head;
    logic model_pop;
    logic model_accept;

    expected_head = (model.size() != 0) ? model[0] : '0;
    model_pop = do_pop && model.size() != 0;
    model_accept = do_push && (model.size() < DEPTH || model_pop);

    checks++;
    if (level !== 7'(model.size())) fail($sformatf("level %0d, expected %0d", level, model.size()));
    if (head !== expected_head) fail($sformatf("head %h, expected %h", head, expected_head));
    if (candidate_event !== model_accept) fail("candidate event");
    if (dropped_event !== (do_push && !model_accept)) fail("dropped event");

    if (do_pop && model.size() == 0) empty_reads++;
    if (do_push && do_pop && model.size() == DEPTH) full_pop_push++;
    if (do_push && do_pop && model.size() == 0) empty_pop_push++;
    if (model_pop) begin
      pops++;
      if (cycle == last_pop_cycle + 2) back_to_back_pops++;
      if (model.size() > 5) deep_pops++;
      last_pop_cycle = cycle;
    end
    if (model_accept) pushes++;
    if (do_push && !model_accept) drops++;

    if (model_pop) void'(model.pop_front());
    if (model_accept) model.push_back(entry);
  endtask

  // One cycle. Pops come only on APB access cycles, at most every second
  // cycle, as the control unit's APB slave allows.
  logic access_phase;

  task automatic step(int unsigned push_percent, int unsigned pop_percent);
    logic do_push;
    logic do_pop;
    do_push = ($urandom_range(99) < push_percent);
    do_pop = access_phase && ($urandom_range(99) < pop_percent);
    push = do_push;
    entry   = do_push ? make_entry() : kfs_search_entry_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    pop = do_pop;
    #1;
    check_and_step(do_push, do_pop);
    @(posedge clk);
    #1;
    cycle++;
    access_phase = ~access_phase;
  endtask

  task automatic reset_now(int unsigned length);
    if (model.size() != 0) resets_with_entries++;
    rst_n = 1'b0;
    push  = 1'b0;
    pop   = 1'b0;
    repeat (length) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model.delete();
    access_phase = 1'b1;
  endtask

  initial begin
    errors = 0;
    checks = 0;
    serial = 0;
    cycle = 0;
    pushes = 0;
    drops = 0;
    pops = 0;
    full_pop_push = 0;
    empty_pop_push = 0;
    empty_reads = 0;
    back_to_back_pops = 0;
    deep_pops = 0;
    resets_with_entries = 0;
    first_cycle_pushes = 0;
    last_pop_cycle = 0;
    access_phase = 1'b1;
    push = 1'b0;
    pop = 1'b0;
    entry = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Balanced traffic
    repeat (CYCLES_PER_PHASE) step(30, 60);

    // Fill past full without pops, so pushes drop
    repeat (200) step(80, 0);

    // Full with pops and pushes meeting
    repeat (CYCLES_PER_PHASE) step(95, 100);

    // Drain on consecutive accesses
    repeat (300) step(0, 100);

    // Empty with pops and pushes meeting
    repeat (CYCLES_PER_PHASE) step(10, 100);

    // Reset with entries, then traffic from the first cycle after it
    repeat (3) begin
      repeat (150) step(60, 20);
      reset_now(2);
      first_cycle_pushes++;
      step(100, 100);
      repeat (CYCLES_PER_PHASE / 4) step(40, 50);
    end

    // Long random mix of rates
    repeat (20) begin
      int unsigned push_rate;
      int unsigned pop_rate;
      push_rate = $urandom_range(100);
      pop_rate  = $urandom_range(100);
      repeat (CYCLES_PER_PHASE / 4) step(push_rate, pop_rate);
    end

    $display(
        "queue: %0d checks, %0d pushes, %0d drops, %0d pops, %0d back-to-back pops, %0d deep pops",
        checks, pushes, drops, pops, back_to_back_pops, deep_pops);
    $display(
        "queue: %0d pop and push when full, %0d when empty, %0d empty reads, %0d resets with entries",
        full_pop_push, empty_pop_push, empty_reads, resets_with_entries);
    if (drops == 0 || full_pop_push == 0 || empty_pop_push == 0 || empty_reads == 0
        || back_to_back_pops == 0 || deep_pops == 0 || resets_with_entries == 0) begin
      fail("a cover point was not reached");
    end
    if (errors == 0) begin
      $display("PASS tb_dedisp_queue");
    end else begin
      $display("FAIL tb_dedisp_queue: %0d errors", errors);
    end
    $finish;
  end

endmodule
