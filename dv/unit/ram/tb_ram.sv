// RAM wrapper test against a reference array, for several shapes and read latencies.
module tb_ram;

  localparam int unsigned Steps = 20000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  int errors = 0;
  int checks = 0;

  function automatic logic [575:0] random_word();
    logic [575:0] word;
    for (int part = 0; part < 18; part++) begin
      word[part*32+:32] = $urandom();
    end
    return word;
  endfunction

  // SINGLE PORT CASES
  // Shapes cover flops, one macro row, many rows with partial groups, more
  // than 32 rows, and read latencies above the default.
  localparam int SpCases = 6;
  localparam int unsigned SpWidth[SpCases] = '{100, 576, 36, 576, 32, 70};
  localparam int unsigned SpDepth[SpCases] = '{3000, 512, 64, 4095, 16384, 200};
  localparam int unsigned SpLatency[SpCases] = '{
      kfs_pkg::RAM_READ_LATENCY,
      kfs_pkg::RAM_READ_LATENCY,
      kfs_pkg::RAM_READ_LATENCY,
      kfs_pkg::RAM_READ_LATENCY,
      kfs_pkg::RAM_READ_LATENCY + 1,
      kfs_pkg::RAM_READ_LATENCY + 2
  };

  for (genvar index = 0; index < SpCases; index++) begin : g_sp
    localparam int unsigned Width = SpWidth[index];
    localparam int unsigned Depth = SpDepth[index];
    localparam int unsigned Latency = SpLatency[index];
    localparam int unsigned AddrW = $clog2(Depth);

    logic en;
    logic we;
    logic [AddrW-1:0] addr;
    logic [AddrW-1:0] last_write_addr;
    logic [Width-1:0] wdata;
    logic [Width-1:0] rdata;
    logic [Width-1:0] reference[Depth];
    logic [Depth-1:0] written = '0;

    // Word due on rdata at each step, with whether it is known
    logic [Width-1:0] due_word[Steps+Latency+1];
    logic due_arrives[Steps+Latency+1];
    logic due_known[Steps+Latency+1];
    logic [Width-1:0] expected;
    logic expected_known = 1'b0;

    kfs_ram_sp #(
        .WIDTH(Width),
        .DEPTH(Depth),
        .READ_LATENCY(Latency)
    ) u_ram (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    initial begin
      for (int step = 0; step < Steps + Latency + 1; step++) begin
        due_arrives[step] = 1'b0;
      end
      en = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
      last_write_addr = '0;
      for (int step = 0; step < Steps; step++) begin
        @(negedge clk);

        // Check the word on rdata, which must hold until the next read arrives
        if (due_arrives[step]) begin
          expected = due_word[step];
          expected_known = due_known[step];
        end
        if (expected_known) begin
          checks++;
          if (rdata != expected) begin
            $display("FAIL sp %0d step %0d: read %h expected %h", index, step, rdata, expected);
            errors++;
          end
        end

        // Next access, with reads right after writes to the same word
        en   = ($urandom_range(0, 3) != 0);
        we   = ($urandom_range(0, 1) == 0) || step < 2 * Depth;
        addr = AddrW'($urandom_range(0, Depth - 1));
        if (step < 2 * Depth) addr = AddrW'(step % Depth);
        else if ($urandom_range(0, 3) == 0) addr = last_write_addr;
        wdata = Width'(random_word());
        if (en && we) begin
          reference[addr] = wdata;
          written[addr]   = 1'b1;
          last_write_addr = addr;
        end else if (en) begin
          due_arrives[step+Latency] = 1'b1;
          due_word[step+Latency] = reference[addr];
          due_known[step+Latency] = written[addr];
        end
      end
    end
  end

  // TWO PORT CASES
  localparam int RfCases = 4;
  localparam int unsigned RfWidth[RfCases] = '{36, 150, 36, 64};
  localparam int unsigned RfDepth[RfCases] = '{512, 1024, 16384, 100};
  localparam int unsigned RfLatency[RfCases] = '{
      kfs_pkg::RAM_READ_LATENCY,
      kfs_pkg::RAM_READ_LATENCY,
      kfs_pkg::RAM_READ_LATENCY,
      kfs_pkg::RAM_READ_LATENCY + 2
  };

  for (genvar index = 0; index < RfCases; index++) begin : g_rf
    localparam int unsigned Width = RfWidth[index];
    localparam int unsigned Depth = RfDepth[index];
    localparam int unsigned Latency = RfLatency[index];
    localparam int unsigned AddrW = $clog2(Depth);

    logic rd_en;
    logic wr_en;
    logic [AddrW-1:0] rd_addr;
    logic [AddrW-1:0] wr_addr;
    logic [AddrW-1:0] last_write_addr;
    logic [AddrW-1:0] last_read_addr;
    logic [Width-1:0] wr_data;
    logic [Width-1:0] rd_data;
    logic [Width-1:0] reference[Depth];
    logic [Depth-1:0] written = '0;

    logic [Width-1:0] due_word[Steps+Latency+1];
    logic due_arrives[Steps+Latency+1];
    logic due_known[Steps+Latency+1];
    logic [Width-1:0] expected;
    logic expected_known = 1'b0;

    kfs_ram_1r1w #(
        .WIDTH(Width),
        .DEPTH(Depth),
        .READ_LATENCY(Latency)
    ) u_ram (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );

    initial begin
      for (int step = 0; step < Steps + Latency + 1; step++) begin
        due_arrives[step] = 1'b0;
      end
      rd_en = 1'b0;
      wr_en = 1'b0;
      rd_addr = '0;
      wr_addr = '0;
      wr_data = '0;
      last_write_addr = '0;
      last_read_addr = '0;
      for (int step = 0; step < Steps; step++) begin
        @(negedge clk);

        if (due_arrives[step]) begin
          expected = due_word[step];
          expected_known = due_known[step];
        end
        if (expected_known) begin
          checks++;
          if (rd_data != expected) begin
            $display("FAIL rf %0d step %0d: read %h expected %h", index, step, rd_data, expected);
            errors++;
          end
        end

        // Reads follow writes to the same word, and writes follow reads of it
        wr_en   = ($urandom_range(0, 2) != 0) || step < Depth;
        wr_addr = (step < Depth) ? AddrW'(step) : AddrW'($urandom_range(0, Depth - 1));
        if (step >= Depth && $urandom_range(0, 3) == 0) wr_addr = last_read_addr;
        wr_data = Width'(random_word());
        rd_en   = ($urandom_range(0, 3) != 0) && step >= Depth;
        rd_addr = AddrW'($urandom_range(0, Depth - 1));
        if ($urandom_range(0, 3) == 0) rd_addr = last_write_addr;
        if (wr_en && rd_addr == wr_addr) rd_addr = AddrW'((rd_addr + 1) % Depth);
        if (rd_en) begin
          due_arrives[step+Latency] = 1'b1;
          due_word[step+Latency] = reference[rd_addr];
          due_known[step+Latency] = written[rd_addr];
          last_read_addr = rd_addr;
        end
        if (wr_en) begin
          reference[wr_addr] = wr_data;
          written[wr_addr] = 1'b1;
          last_write_addr = wr_addr;
        end
      end
    end
  end

  initial begin
    repeat (Steps + 2) @(negedge clk);
    if (errors == 0 && checks > Steps) $display("PASS ram wrappers, %0d checks", checks);
    else $display("FAIL ram wrappers: %0d errors in %0d checks", errors, checks);
    $finish(errors != 0);
  end

endmodule
