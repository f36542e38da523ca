// Unit testbench for the filterbank, driven from vector files.
module tb_filterbank;
  import kfs_pkg::*;

  parameter int unsigned LOG2_POINTS = 10;

  // Vector line, most significant first: reset, cfg fields, table operation, frame, power
  typedef struct packed {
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
      .filterbank_busy             (filterbank_busy)
  );

  bind kfs_filterbank kfs_filterbank_checker u_checker (.*);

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
    $finish;
  end

endmodule
