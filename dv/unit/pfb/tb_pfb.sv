// PFB unit testbench against vectors from the Python model.
module tb_pfb;
  import kfs_pkg::*;

  parameter int unsigned LOG2_POINTS = 10;

  localparam int unsigned POINTS = 1 << LOG2_POINTS;
  localparam int unsigned FRAME_CYCLES = POINTS / LANES;
  localparam int unsigned RUNS = 4;
  localparam int unsigned WATCHDOG_CYCLES = 400 * POINTS;

  logic               clk;
  logic               rst_n;

  kfs_frame_t         ingress_pfb_frame;
  kfs_sample_lanes_t  ingress_pfb_x;
  kfs_sample_lanes_t  ingress_pfb_y;
  kfs_table_req_t     table_req;
  kfs_table_rsp_t     table_rsp;
  kfs_frame_t         pfb_fft_frame;
  kfs_complex_lanes_t pfb_fft_data;

  kfs_pfb #(
      .LOG2_POINTS(LOG2_POINTS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ingress_pfb_frame(ingress_pfb_frame),
      .ingress_pfb_x    (ingress_pfb_x),
      .ingress_pfb_y    (ingress_pfb_y),
      .table_req        (table_req),
      .table_rsp        (table_rsp),
      .pfb_fft_frame    (pfb_fft_frame),
      .pfb_fft_data     (pfb_fft_data)
  );

  bind kfs_pfb kfs_pfb_checker #(.LOG2_POINTS(LOG2_POINTS)) u_checker (.*);

  // CLOCK AND WATCHDOG
  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycle_count = 0;
  int unsigned errors = 0;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle_count);
      $finish(1);
    end
  end

  task automatic fail(input string message);
    errors++;
    if (errors < 20) $display("ERROR at cycle %0d: %s", cycle_count, message);
  endtask

  // VECTORS
  // Vector fields are read whole, and only some of their bits are checked.
  /* verilator lint_off UNUSEDSIGNAL */
  string        vec_dir;
  int           run_frames  [    RUNS];
  logic  [17:0] coef        [2*POINTS];
  logic  [17:0] coef_default[2*POINTS];
  logic  [63:0] in_x        [       $];
  logic  [63:0] in_y        [       $];
  logic         frame_zero  [    RUNS] [$];
  logic         frame_diode [    RUNS] [$];

  typedef struct {
    logic [8*36-1:0] data;
    int              run;
    int              spectrum;
    logic            zero_filled;
    logic            diode_transition;
  } expected_t;

  expected_t expected[$];

  function automatic kfs_tag_t make_tag(int run, int frame);
    kfs_tag_t tag;
    tag.spectrum      = SPECTRUM_W'(frame);
    tag.pps_count     = 32'h0100_0000 * (run + 1) + 32'(frame * 3);
    tag.sample_offset = 32'(frame * POINTS + run * 17);
    tag.config_count  = 16'(run + 5);
    tag.diode_on      = frame[0];
    return tag;
  endfunction

  task automatic load_vectors();
    int               fd;
    int               code;
    logic      [63:0] x;
    logic      [63:0] y;
    expected_t        e;
    int               run;
    int               frame;
    int               zero;
    int               diode;
    if (!$value$plusargs("vec=%s", vec_dir)) vec_dir = ".";
    $readmemh({vec_dir, "/coef.hex"}, coef);
    $readmemh({vec_dir, "/coef_default.hex"}, coef_default);
    fd = $fopen({vec_dir, "/sizes.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL: no vectors in %s", vec_dir);
    code = $fscanf(fd, "%d %d %d %d", run_frames[0], run_frames[1], run_frames[2], run_frames[3]);
    $fclose(fd);
    fd = $fopen({vec_dir, "/input.hex"}, "r");
    while ($fscanf(
        fd, "%h %h", x, y
    ) == 2) begin
      in_x.push_back(x);
      in_y.push_back(y);
    end
    $fclose(fd);
    fd = $fopen({vec_dir, "/frames.hex"}, "r");
    while ($fscanf(
        fd, "%h %h %h %h", run, frame, zero, diode
    ) == 4) begin
      frame_zero[run].push_back(zero[0]);
      frame_diode[run].push_back(diode[0]);
    end
    $fclose(fd);
    fd = $fopen({vec_dir, "/expected.hex"}, "r");
    while ($fscanf(
        fd, "%h %h %h %h %h", e.data, e.run, e.spectrum, zero, diode
    ) == 5) begin
      e.zero_filled = zero[0];
      e.diode_transition = diode[0];
      expected.push_back(e);
    end
    $fclose(fd);
    if (code != 4) $fatal(1, "FAIL: bad sizes.txt");
    $display("vectors: %0d input beats, %0d expected beats", in_x.size(), expected.size());
  endtask

  // TABLE ACCESS
  task automatic table_access(input logic write, input kfs_table_id_e id, input int index,
                              input logic [31:0] wdata, output logic error,
                              output logic [31:0] rdata);
    int wait_cycles = 0;
    @(negedge clk);
    table_req.valid    = 1'b1;
    table_req.write    = write;
    table_req.table_id = id;
    table_req.tag      = table_req.tag + 1'b1;
    table_req.index    = TABLE_INDEX_W'(index);
    table_req.wdata    = wdata;
    do begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 20) begin
        fail($sformatf("no table answer for index %0d", index));
        break;
      end
    end while (!table_rsp.done);
    error = table_rsp.error;
    rdata = table_rsp.rdata;
    if (table_rsp.done && table_rsp.tag !== table_req.tag) begin
      fail($sformatf("answer tag %0d for request tag %0d", table_rsp.tag, table_req.tag));
    end
    @(negedge clk);
    table_req.valid = 1'b0;
    table_req.wdata = $urandom;
  endtask

  task automatic expect_no_answer(input kfs_table_id_e id);
    @(negedge clk);
    table_req.valid    = 1'b1;
    table_req.write    = 1'b0;
    table_req.table_id = id;
    table_req.index    = 0;
    repeat (10) begin
      @(posedge clk);
      if (table_rsp.done) fail("answered a request for another table");
    end
    @(negedge clk);
    table_req.valid = 1'b0;
  endtask

  task automatic load_coefficients();
    logic        error;
    logic [31:0] rdata;
    for (int row = 0; row < int'(FRAME_CYCLES); row++) begin
      for (int tap = 0; tap < 2; tap++) begin
        for (int lane = 0; lane < int'(LANES); lane++) begin
          int index = tap * POINTS + row * LANES + lane;
          table_access(1'b1, TABLE_PFB_COEF, index, {14'($urandom), coef[index]}, error, rdata);
          if (error) fail($sformatf("coefficient write %0d refused", index));
        end
      end
    end
  endtask

  task automatic check_coefficients();
    logic        error;
    logic [31:0] rdata;
    for (int index = 0; index < int'(2 * POINTS); index++) begin
      table_access(1'b0, TABLE_PFB_COEF, index, 0, error, rdata);
      if (error) fail($sformatf("coefficient read %0d refused", index));
      if (rdata !== {{14{coef[index][17]}}, coef[index]}) begin
        fail($sformatf("coefficient %0d read %h, expected %h", index, rdata, coef[index]));
      end
    end
  endtask

  /* verilator lint_on UNUSEDSIGNAL */

  // FRAME DRIVER
  int beat_index = 0;

  task automatic idle_beat();
    @(negedge clk);
    ingress_pfb_frame     = '0;
    ingress_pfb_frame.tag = kfs_tag_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    ingress_pfb_x         = {$urandom, $urandom};
    ingress_pfb_y         = {$urandom, $urandom};
  endtask

  task automatic drive_run(input int run);
    for (int frame = 0; frame < run_frames[run]; frame++) begin
      for (int cycle = 0; cycle < int'(FRAME_CYCLES); cycle++) begin
        @(negedge clk);
        ingress_pfb_frame.valid       = 1'b1;
        ingress_pfb_frame.frame_start = (cycle == 0);
        ingress_pfb_frame.frame_end   = (cycle == int'(FRAME_CYCLES) - 1);
        if (cycle == 0) begin
          ingress_pfb_frame.tag = make_tag(run, frame);
        end else begin
          ingress_pfb_frame.tag = kfs_tag_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
        end
        ingress_pfb_frame.status = kfs_status_t'($urandom);
        if (cycle == int'(FRAME_CYCLES) - 1) begin
          ingress_pfb_frame.status.zero_filled      = frame_zero[run][frame];
          ingress_pfb_frame.status.diode_transition = frame_diode[run][frame];
          ingress_pfb_frame.status.fft_overflow     = 1'b0;
          ingress_pfb_frame.status.saturation_count = 16'(frame);
        end
        ingress_pfb_x = in_x[beat_index];
        ingress_pfb_y = in_y[beat_index];
        beat_index++;
      end
    end
  endtask

  function automatic int beat_index_of_run(int run);
    int beats = 0;
    for (int r = 0; r < run; r++) beats += run_frames[r] * int'(FRAME_CYCLES);
    return beats;
  endfunction

  function automatic int beats_after_run(int run);
    int beats = 0;
    for (int r = run + 1; r < int'(RUNS); r++) beats += (run_frames[r] - 3) * int'(FRAME_CYCLES);
    return beats;
  endfunction

  // OUTPUT MONITOR
  int partial_frames = 0;

  int out_beats = 0;
  int out_cycle = 0;
  int frames_seen = 0;

  always @(negedge rst_n) begin
    if (out_cycle != 0) partial_frames++;
    out_cycle = 0;
  end

  always @(posedge clk) begin
    if (rst_n && pfb_fft_frame.valid) begin
      if (expected.size() == 0) begin
        fail("output beat beyond the expected frames");
      end else begin
        expected_t e;
        e = expected.pop_front();
        if (pfb_fft_data !== e.data) begin
          fail($sformatf(
               "run %0d spectrum %0d cycle %0d data mismatch", e.run, e.spectrum, out_cycle));
        end
        if (pfb_fft_frame.frame_start !== (out_cycle == 0)) fail("frame_start misplaced");
        if (pfb_fft_frame.frame_end !== (out_cycle == int'(FRAME_CYCLES) - 1)) begin
          fail("frame_end misplaced");
        end
        if (out_cycle == 0 && pfb_fft_frame.tag !== make_tag(e.run, e.spectrum)) begin
          fail($sformatf(
               "tag mismatch at run %0d spectrum %0d (got spectrum %0d)",
               e.run,
               e.spectrum,
               pfb_fft_frame.tag.spectrum
               ));
        end
        if (out_cycle == int'(FRAME_CYCLES) - 1) begin
          if (pfb_fft_frame.status.zero_filled !== e.zero_filled
              || pfb_fft_frame.status.diode_transition !== e.diode_transition
              || pfb_fft_frame.status.saturation_count !== 16'(e.spectrum)) begin
            fail($sformatf("status mismatch at run %0d spectrum %0d", e.run, e.spectrum));
          end
          frames_seen++;
        end
        out_cycle = (out_cycle + 1) % int'(FRAME_CYCLES);
      end
      out_beats++;
    end
  end

  // SEQUENCE
  logic        error;
  logic [31:0] rdata;

  initial begin
    load_vectors();
    table_req = '0;
    rst_n = 1'b0;
    idle_beat();
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) idle_beat();

    // Table path while stopped
    expect_no_answer(TABLE_FB_GAIN);
    load_coefficients();
    check_coefficients();
    table_access(1'b0, TABLE_PFB_COEF, 2 * POINTS, 0, error, rdata);
    if (!error) fail("read beyond the table not refused");
    table_access(1'b1, TABLE_PFB_COEF, 2 * POINTS + 7, 0, error, rdata);
    if (!error) fail("write beyond the table not refused");

    // Run 0 with table accesses refused while running
    fork
      drive_run(0);
      begin
        repeat (4 * FRAME_CYCLES + 10) @(posedge clk);
        table_access(1'b1, TABLE_PFB_COEF, POINTS + 7, 32'h1_5555, error, rdata);
        if (!error) fail("write while running not refused");
        table_access(1'b0, TABLE_PFB_COEF, 3, 0, error, rdata);
        if (!error) fail("read while running not refused");
      end
    join

    // An access right after the last beat is refused until the pipeline drains
    fork
      idle_beat();
      begin
        table_access(1'b0, TABLE_PFB_COEF, 3, 0, error, rdata);
        if (!error) fail("read with beats in flight not refused");
      end
    join
    repeat (12) idle_beat();
    if (expected.size() != beats_after_run(0)) begin
      fail($sformatf("run 0 left %0d expected beats", expected.size()));
    end
    table_access(1'b0, TABLE_PFB_COEF, POINTS + 7, 0, error, rdata);
    if (error || rdata !== {{14{coef[POINTS+7][17]}}, coef[POINTS+7]}) begin
      fail("refused write changed the table");
    end

    // Run 1 after a restart
    drive_run(1);
    repeat (20) idle_beat();
    if (expected.size() != beats_after_run(1)) begin
      fail($sformatf("run 1 left %0d expected beats", expected.size()));
    end

    // Run 2 cut by a reset in its fifth frame, then an access in the first
    // cycle after the reset and run 3 from a fresh warm-up
    fork
      drive_run(2);
      begin
        repeat (4 * FRAME_CYCLES + 20) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    beat_index = beat_index_of_run(3);
    idle_beat();
    @(negedge clk);
    rst_n = 1'b1;
    while (expected.size() != 0 && expected[0].run == 2) void'(expected.pop_front());
    table_access(1'b0, TABLE_PFB_COEF, POINTS + 8, 0, error, rdata);
    if (error || rdata !== {{14{coef[POINTS+8][17]}}, coef[POINTS+8]}) begin
      fail("read in the first cycle after reset");
    end

    // Run 3 uses the default prototype
    coef = coef_default;
    load_coefficients();
    check_coefficients();

    // A request seen with the first input beat is refused
    fork
      drive_run(3);
      begin
        table_access(1'b0, TABLE_PFB_COEF, 9, 0, error, rdata);
        if (!error) fail("read with the first input beat not refused");
      end
    join
    repeat (20) idle_beat();

    if (expected.size() != 0) fail($sformatf("%0d expected beats never came", expected.size()));
    // Run 2 emits spectrum 3 whole before the reset cuts spectrum 4
    if (partial_frames != 1) fail("reset did not land inside an output frame");
    if (frames_seen != run_frames[0] + run_frames[1] + run_frames[3] - 9 + 1) begin
      fail($sformatf("wrong number of output frames %0d", frames_seen));
    end
    if (errors == 0) begin
      $display("PASS: tb_pfb LOG2_POINTS=%0d, %0d output beats, %0d frames", LOG2_POINTS,
               out_beats, frames_seen);
      $finish(0);
    end else begin
      $display("FAIL: tb_pfb LOG2_POINTS=%0d, %0d errors", LOG2_POINTS, errors);
      $finish(1);
    end
  end

endmodule
