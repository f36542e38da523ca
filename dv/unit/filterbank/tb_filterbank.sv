// Unit testbench for the filterbank, driven from vector files.
module tb_filterbank;
  import kfs_pkg::*;

  parameter int unsigned LOG2_POINTS = 10;

  // Vector line, most significant first: narrow, reset, cfg fields, table operation, frame, power
  typedef struct packed {
    logic                     narrow;           // an enabled spectrum at C below 16
    logic                     reset;
    logic                     fb_enable;
    logic [2:0]               fb_channel_log2;
    logic [8:0]               fb_time_sum;
    logic [1:0]               fb_bits;
    logic [4:0]               fb_shift;
    logic                     op_start;
    logic                     op_write;
    logic [1:0]               op_table_id;
    logic [TABLE_INDEX_W-1:0] op_index;
    logic [APB_DATA_W-1:0]    op_wdata;
    kfs_frame_t               frame;
    kfs_power_channels_t      power;
  } vector_t;

  localparam int unsigned MAX_VECTORS = 1 << 19;
  localparam int unsigned DRAIN_CYCLES = 200;
  localparam int unsigned TABLE_TIMEOUT = 64;
  localparam int unsigned FOREIGN_WAIT = 16;
  localparam int unsigned ANSWER_BOUND = 8;  // latest done, in cycles after the first request cycle
  localparam int unsigned READ_ANSWER = 5;
  localparam int unsigned WRITE_ANSWER = 6;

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
  kfs_cfg_t                                 cfg;
  kfs_frame_t                               sk_filterbank_frame;
  kfs_power_channels_t                      sk_filterbank_power;
  kfs_table_req_t                           table_req;
  kfs_table_rsp_t                           table_rsp;
  kfs_record_ctrl_t                         filterbank_dma_ctrl;
  logic                [    AXI_DATA_W-1:0] filterbank_dma_data;
  kfs_header_t                              filterbank_dma_header;
  logic                [CONFIG_COUNT_W-1:0] filterbank_ctrl_config_count;
  logic                                     filterbank_busy;
  kfs_fb_value_t                            filterbank_dedisp_value;
  kfs_overlay_req_t                         dedisp_filterbank_overlay;
  kfs_overlay_rsp_t                         filterbank_dedisp_overlay;

  kfs_filterbank #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_dut (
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
      .filterbank_dedisp_value     (filterbank_dedisp_value),
      .dedisp_filterbank_overlay   (dedisp_filterbank_overlay),
      .filterbank_dedisp_overlay   (filterbank_dedisp_overlay)
  );

  bind kfs_filterbank kfs_filterbank_checker #(.LOG2_POINTS(LOG2_POINTS)) u_checker (.*);

  // SEARCH OVERLAY REQUESTER
  // A fresh random request every cycle, so one that is not granted is never
  // repeated. Granted writes go to a shadow of the search region, and granted
  // reads are compared with it three cycles later. A C below 16 hands the
  // region back to the datapath, so the shadow forgets it until that run's
  // last words have left the pipeline.
  localparam int unsigned WORDS = 1 << (LOG2_POINTS - 4);
  localparam int unsigned REGION_FIRST = 1 << (LOG2_POINTS - 8);
  localparam int unsigned HOT_WORDS = 4;  // drawn half the time, for reads soon after writes
  localparam int unsigned NARROW_TAIL = 48;
  localparam int unsigned WINDOW = 32;
  localparam int unsigned RANDOM_WORDS = (OVERLAY_DATA_W + 31) / 32;

  typedef struct {
    int unsigned               due;
    int unsigned               address;
    logic                      known;
    logic [OVERLAY_DATA_W-1:0] data;
  } read_expect_t;

  logic         [ OVERLAY_DATA_W-1:0] shadow             [WORDS];
  logic                               shadow_known       [WORDS];
  int unsigned                        written_at         [WORDS];
  read_expect_t                       reads_due          [    $];
  read_expect_t                       read_done;
  int unsigned                        tick;
  int unsigned                        narrow_age;
  int unsigned                        request_address;
  logic         [32*RANDOM_WORDS-1:0] random_data;
  int unsigned                        overlay_grants;
  int unsigned                        overlay_writes;
  int unsigned                        reads_checked;
  int unsigned                        reads_unknown;
  int unsigned                        reads_after_write;
  int unsigned                        overlay_errors;
  int unsigned                        grants_at_c        [    8];

  // Datapath use of the accumulator over the last WINDOW cycles
  logic         [         WINDOW-1:0] read_history;
  logic         [         WINDOW-1:0] write_history;
  int unsigned                        wide_run;
  int unsigned                        settled_windows;
  int unsigned                        tail_windows;
  int unsigned                        settled_reads_max;
  int unsigned                        settled_writes_max;
  int unsigned                        tail_reads_max;
  int unsigned                        tail_writes_max;

  initial begin
    dedisp_filterbank_overlay = '0;
    tick = 0;
    narrow_age = NARROW_TAIL;
    overlay_grants = 0;
    overlay_writes = 0;
    reads_checked = 0;
    reads_unknown = 0;
    reads_after_write = 0;
    overlay_errors = 0;
    grants_at_c = '{default: 0};
    read_history = '0;
    write_history = '0;
    wide_run = 0;
    settled_windows = 0;
    tail_windows = 0;
    settled_reads_max = 0;
    settled_writes_max = 0;
    tail_reads_max = 0;
    tail_writes_max = 0;
    for (int w = 0; w < WORDS; w++) begin
      shadow_known[w] = 1'b0;
      written_at[w]   = 0;
    end
  end

  always @(negedge clk) begin
    // request of this cycle
    if ($urandom_range(1, 0) == 1) begin
      request_address = REGION_FIRST + $urandom_range(HOT_WORDS - 1, 0);
    end else begin
      request_address = $urandom_range(WORDS - 1, REGION_FIRST);
    end
    dedisp_filterbank_overlay.valid   = 1'b1;
    dedisp_filterbank_overlay.write   = 1'($urandom());
    dedisp_filterbank_overlay.address = OVERLAY_ADDR_W'(request_address);
    for (int i = 0; i < RANDOM_WORDS; i++) begin
      random_data[32*i+:32] = $urandom();
    end
    dedisp_filterbank_overlay.wdata = random_data[OVERLAY_DATA_W-1:0];

    // the main loop applies its inputs on the same edge
    #2;
    tick++;
    if (!rst_n) begin
      reads_due.delete();
      read_history  = '0;
      write_history = '0;
      wide_run      = 0;
      if (filterbank_dedisp_overlay.grant) begin
        $display("FAIL: overlay grant in reset");
        overlay_errors++;
      end
    end else begin
      if (narrow_age < NARROW_TAIL) begin
        for (int w = 0; w < WORDS; w++) shadow_known[w] = 1'b0;
      end

      // read data
      if (filterbank_dedisp_overlay.rdata_valid) begin
        if (reads_due.size() == 0 || reads_due[0].due != tick) begin
          $display("FAIL: overlay read data at %0d without a read granted 3 cycles before", tick);
          overlay_errors++;
        end else begin
          read_done = reads_due.pop_front();
          if (!read_done.known) begin
            reads_unknown++;
          end else if (filterbank_dedisp_overlay.rdata !== read_done.data) begin
            $display("FAIL: overlay read of word %0d at %0d returned other data",
                     read_done.address, tick);
            overlay_errors++;
          end else begin
            reads_checked++;
          end
        end
      end
      if (reads_due.size() != 0 && reads_due[0].due <= tick) begin
        $display("FAIL: overlay read of word %0d has no data at %0d", reads_due[0].address, tick);
        overlay_errors++;
        void'(reads_due.pop_front());
      end

      // grant
      if (filterbank_dedisp_overlay.grant) begin
        overlay_grants++;
        grants_at_c[filterbank_dedisp_value.channel_log2]++;
        if (dedisp_filterbank_overlay.write) begin
          shadow[request_address]       = dedisp_filterbank_overlay.wdata;
          shadow_known[request_address] = 1'b1;
          written_at[request_address]   = tick;
          overlay_writes++;
        end else begin
          if (shadow_known[request_address] && tick - written_at[request_address] <= 3) begin
            reads_after_write++;
          end
          reads_due.push_back('{tick + RAM_READ_LATENCY, request_address,
                              shadow_known[request_address], shadow[request_address]});
        end
      end

      // datapath accesses in the last WINDOW cycles at C of 16 or more
      read_history  = {read_history[WINDOW-2:0], u_dut.acc_read};
      write_history = {write_history[WINDOW-2:0], u_dut.acc_write};
      if (filterbank_dedisp_value.enable && filterbank_dedisp_value.channel_log2 >= 3'd4) begin
        wide_run++;
      end else begin
        wide_run = 0;
      end
      if (wide_run >= WINDOW) begin
        if (narrow_age >= NARROW_TAIL) begin
          settled_windows++;
          settled_reads_max  = larger(settled_reads_max, $countones(read_history));
          settled_writes_max = larger(settled_writes_max, $countones(write_history));
        end else begin
          tail_windows++;
          tail_reads_max  = larger(tail_reads_max, $countones(read_history));
          tail_writes_max = larger(tail_writes_max, $countones(write_history));
        end
      end
    end
  end

  function automatic int unsigned larger(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  // STIMULUS AND MONITOR
  vector_t                          vectors      [MAX_VECTORS];
  vector_t                          line;
  int unsigned                      vector_count;
  int unsigned                      cycle;
  int unsigned                      op_sequence;
  int unsigned                      op_age;
  logic                             op_active;
  logic                             op_foreign;
  logic                             op_closing;
  logic        [CONFIG_COUNT_W-1:0] last_count;
  logic        [              13:0] last_loaded;
  int                               output_file;
  string                            vector_path;
  string                            output_path;

  // ANSWER AGES
  typedef int unsigned age_count_t[ANSWER_BOUND+1];
  age_count_t   answer_count  [ANSWER_KINDS];
  int unsigned  answer_errors;
  answer_kind_e answer_kind;

  initial begin
    if (!$value$plusargs("vectors=%s", vector_path)) $fatal(1, "no +vectors");
    if (!$value$plusargs("count=%d", vector_count)) $fatal(1, "no +count");
    if (!$value$plusargs("out=%s", output_path)) $fatal(1, "no +out");
    if (vector_count > MAX_VECTORS) $fatal(1, "too many vectors");
    $readmemh(vector_path, vectors, 0, vector_count - 1);
    output_file = $fopen(output_path, "w");

    for (int i = 0; i < $bits(kfs_cfg_t); i++) begin
      cfg[i] = 1'($urandom());
    end
    sk_filterbank_frame = '0;
    sk_filterbank_power = '0;
    table_req = '0;
    op_active = 1'b0;
    op_foreign = 1'b0;
    op_closing = 1'b0;
    op_sequence = 0;
    op_age = 0;
    answer_count = '{default: '{default: 0}};
    answer_errors = 0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    last_count = filterbank_ctrl_config_count;
    $fwrite(output_file, "C 0 %0d\n", last_count);
    last_loaded = loaded_settings();
    $fwrite(output_file, "L 0 %x\n", last_loaded);

    for (cycle = 0; cycle < vector_count + DRAIN_CYCLES; cycle++) begin
      // record stream
      if (filterbank_dma_ctrl.valid || filterbank_dma_ctrl.abort) begin
        $fwrite(output_file, "D %0d %0d %0d %0d %0d %0d %x\n", cycle, filterbank_dma_ctrl.valid,
                filterbank_dma_ctrl.record_start, filterbank_dma_ctrl.record_end,
                filterbank_dma_ctrl.abort, filterbank_dma_ctrl.length, filterbank_dma_data);
      end
      if (filterbank_dma_ctrl.valid && filterbank_dma_ctrl.record_end) begin
        $fwrite(output_file, "H %x\n", filterbank_dma_header);
      end
      if (filterbank_ctrl_config_count != last_count) begin
        last_count = filterbank_ctrl_config_count;
        $fwrite(output_file, "C %0d %0d\n", cycle, last_count);
      end

      // search tap
      if (filterbank_dedisp_value.valid) begin
        $fwrite(output_file, "V %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle,
                filterbank_dedisp_value.group, filterbank_dedisp_value.record_start,
                filterbank_dedisp_value.record_end, filterbank_dedisp_value.first_spectrum,
                filterbank_dedisp_value.value[0], filterbank_dedisp_value.value[1],
                filterbank_dedisp_value.value[2], filterbank_dedisp_value.value[3]);
      end
      if (filterbank_dedisp_value.record_abort) begin
        $fwrite(output_file, "A %0d\n", cycle);
      end
      if (filterbank_dedisp_value.close || filterbank_dedisp_value.restart
          || filterbank_dedisp_value.run_end) begin
        $fwrite(output_file, "K %0d %0d %0d %0d\n", cycle, filterbank_dedisp_value.close,
                filterbank_dedisp_value.restart, filterbank_dedisp_value.run_end);
      end
      if (loaded_settings() != last_loaded) begin
        last_loaded = loaded_settings();
        $fwrite(output_file, "L %0d %x\n", cycle, last_loaded);
      end

      // table responses
      if (table_rsp.done && (!op_active || op_closing)) begin
        $fwrite(output_file, "T unexpected %0d\n", cycle);
      end
      // control drops valid in the cycle after done, as a registered master does
      if (op_closing) begin
        op_closing = 1'b0;
        op_active = 1'b0;
        table_req.valid = 1'b0;
      end else if (op_active) begin
        op_age++;
        if (table_rsp.done) begin
          $fwrite(output_file, "T %0d %0d %x %0d\n", op_sequence, table_rsp.error, table_rsp.rdata,
                  op_age);
          if (table_rsp.tag !== table_req.tag) $fatal(1, "table answer with another tag");

          // answer age by kind
          answer_kind = table_rsp.error ? ANSWER_REFUSED : table_req.write ? ANSWER_WRITE : ANSWER_READ;
          if (op_foreign || op_age > ANSWER_BOUND
              || (answer_kind == ANSWER_REFUSED && op_age != 1)
              || (answer_kind == ANSWER_READ && (op_age < READ_ANSWER || op_age > READ_ANSWER + 1))
              || (answer_kind == ANSWER_WRITE && op_age < WRITE_ANSWER)) begin
            $display("FAIL: table op %0d (%s) answered in r+%0d", op_sequence, answer_kind.name(),
                     op_age);
            answer_errors++;
          end else begin
            answer_count[answer_kind][op_age]++;
          end

          op_closing = 1'b1;
          op_sequence++;
        end else if (op_foreign && op_age == FOREIGN_WAIT) begin
          $fwrite(output_file, "T %0d none 0\n", op_sequence);
          op_active = 1'b0;
          table_req.valid = 1'b0;
          op_sequence++;
        end else if (op_age > TABLE_TIMEOUT) begin
          $fwrite(output_file, "T %0d timeout 0\n", op_sequence);
          $display("FAIL: table request not answered");
          $fatal(1, "table timeout");
        end
      end

      // next inputs
      if (cycle < vector_count) begin
        line                = vectors[cycle];
        rst_n               = ~line.reset;
        cfg.fb_enable       = line.fb_enable;
        cfg.fb_channel_log2 = line.fb_channel_log2;
        cfg.fb_time_sum     = line.fb_time_sum;
        cfg.fb_bits         = line.fb_bits;
        cfg.fb_shift        = line.fb_shift;
        sk_filterbank_frame = line.frame;
        sk_filterbank_power = line.power;
        narrow_age          = line.narrow ? 0 : narrow_age + 1;
        if (line.op_start) begin
          if (op_active) $fatal(1, "table operation overlaps the previous one");
          table_req.valid    = 1'b1;
          table_req.write    = line.op_write;
          table_req.table_id = kfs_table_id_e'(line.op_table_id);
          table_req.tag      = table_req.tag + 1'b1;
          table_req.index    = line.op_index;
          table_req.wdata    = line.op_wdata;
          op_active          = 1'b1;
          op_foreign         = kfs_table_id_e'(line.op_table_id) != TABLE_FB_GAIN;
          op_age             = 0;
        end
      end else begin
        sk_filterbank_frame = '0;
      end
      @(negedge clk);
    end

    $fwrite(output_file, "E %0d %0d\n", filterbank_busy, filterbank_dma_ctrl.valid);
    $fclose(output_file);

    // ANSWER AGES
    for (int kind = 0; kind < ANSWER_KINDS; kind++) begin
      answer_kind = answer_kind_e'(kind);
      $write("table answers %-14s", answer_kind.name());
      for (int age = 1; age <= ANSWER_BOUND; age++) begin
        $write(" r+%0d:%0d", age, answer_count[kind][age]);
      end
      $write("\n");
    end
    // Only a write that waits behind the datapath's gain reads is answered in
    // r+7, so fail when the stimulus no longer reaches it. An answer in r+8 needs
    // a frame that starts a few cycles after a broken one, which the input rule
    // of the unit excludes, so only the formal table job reaches it.
    if (answer_count[ANSWER_WRITE][WRITE_ANSWER+1] == 0) begin
      $display("FAIL: no write answered in r+%0d", WRITE_ANSWER + 1);
      answer_errors++;
    end
    if (answer_errors != 0) $fatal(1, "%0d table answer errors", answer_errors);

    // OVERLAY SUMMARY
    $display("overlay: %0d grants (C=16 %0d, C=32 %0d, C=64 %0d), %0d writes, %0d reads checked",
             overlay_grants, grants_at_c[4], grants_at_c[5], grants_at_c[6], overlay_writes,
             reads_checked);
    $display("overlay: %0d reads of unknown words, %0d reads within 3 cycles of a write",
             reads_unknown, reads_after_write);
    $display(
        "accumulator at C >= 16: at most %0d reads and %0d writes in any %0d cycles (%0d windows)",
        settled_reads_max, settled_writes_max, WINDOW, settled_windows);
    $display(
        "accumulator at C >= 16 within %0d cycles of a C < 16 spectrum: at most %0d reads and %0d writes (%0d windows)",
        NARROW_TAIL, tail_reads_max, tail_writes_max, tail_windows);
    if (settled_reads_max > 1 || settled_writes_max > 1) begin
      $display("FAIL: more than one datapath read or write in %0d cycles at C >= 16", WINDOW);
      overlay_errors++;
    end
    if (settled_windows == 0 || reads_checked == 0 || reads_after_write == 0
        || grants_at_c[4] == 0 || grants_at_c[5] == 0 || grants_at_c[6] == 0) begin
      $display("FAIL: the stimulus no longer reaches the overlay cases");
      overlay_errors++;
    end
    if (overlay_errors != 0) $fatal(1, "%0d overlay errors", overlay_errors);
    $finish;
  end

  function automatic logic [13:0] loaded_settings();
    return {
      filterbank_dedisp_value.enable,
      filterbank_dedisp_value.channel_log2,
      filterbank_dedisp_value.time_sum_m1,
      filterbank_dedisp_value.bits
    };
  endfunction

endmodule
