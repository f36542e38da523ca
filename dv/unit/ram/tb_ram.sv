// RAM wrapper test against a reference array, for several shapes.
module tb_ram;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  int errors = 0;

  // Random fill of up to 576 bits
  function automatic logic [575:0] random_word();
    logic [575:0] word;
    for (int part = 0; part < 18; part++) begin
      word[part*32+:32] = $urandom();
    end
    return word;
  endfunction

  // SINGLE PORT CASES
  localparam int unsigned SpWidth[3] = '{100, 576, 36};
  localparam int unsigned SpDepth[3] = '{3000, 512, 64};

  for (genvar index = 0; index < 3; index++) begin : g_sp
    localparam int unsigned Width = SpWidth[index];
    localparam int unsigned Depth = SpDepth[index];
    localparam int unsigned AddrW = $clog2(Depth);

    logic en;
    logic we;
    logic [AddrW-1:0] addr;
    logic [Width-1:0] wdata;
    logic [Width-1:0] rdata;
    logic [Width-1:0] expected;
    logic [Width-1:0] reference[Depth];
    logic [Depth-1:0] written = '0;
    logic check = 1'b0;

    kfs_ram_sp #(
        .WIDTH(Width),
        .DEPTH(Depth)
    ) u_ram (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    initial begin
      en = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
      for (int step = 0; step < 20000; step++) begin
        @(negedge clk);
        if (check && rdata != expected) begin
          $display("FAIL sp %0d: read %h expected %h", index, rdata, expected);
          errors++;
        end
        check = 1'b0;
        en = ($urandom_range(0, 3) != 0);
        we = ($urandom_range(0, 1) == 0) || step < 2 * Depth;
        addr = AddrW'($urandom_range(0, Depth - 1));
        if (step < 2 * Depth) addr = AddrW'(step % Depth);
        wdata = Width'(random_word());
        if (en && we) begin
          reference[addr] = wdata;
          written[addr] = 1'b1;
        end else if (en && written[addr]) begin
          expected = reference[addr];
          check = 1'b1;
        end
      end
    end
  end

  // TWO PORT CASES
  localparam int unsigned RfWidth[2] = '{36, 150};
  localparam int unsigned RfDepth[2] = '{512, 1024};

  for (genvar index = 0; index < 2; index++) begin : g_rf
    localparam int unsigned Width = RfWidth[index];
    localparam int unsigned Depth = RfDepth[index];
    localparam int unsigned AddrW = $clog2(Depth);

    logic rd_en;
    logic wr_en;
    logic [AddrW-1:0] rd_addr;
    logic [AddrW-1:0] wr_addr;
    logic [Width-1:0] wr_data;
    logic [Width-1:0] rd_data;
    logic [Width-1:0] expected;
    logic [Width-1:0] reference[Depth];
    logic [Depth-1:0] written = '0;
    logic check = 1'b0;

    kfs_ram_1r1w #(
        .WIDTH(Width),
        .DEPTH(Depth)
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
      rd_en = 1'b0;
      wr_en = 1'b0;
      rd_addr = '0;
      wr_addr = '0;
      wr_data = '0;
      for (int step = 0; step < 20000; step++) begin
        @(negedge clk);
        if (check && rd_data != expected) begin
          $display("FAIL rf %0d: read %h expected %h", index, rd_data, expected);
          errors++;
        end
        check = 1'b0;
        wr_en = ($urandom_range(0, 2) != 0) || step < Depth;
        wr_addr = (step < Depth) ? AddrW'(step) : AddrW'($urandom_range(0, Depth - 1));
        wr_data = Width'(random_word());
        rd_en = ($urandom_range(0, 3) != 0) && step >= Depth;
        rd_addr = AddrW'($urandom_range(0, Depth - 1));
        if (wr_en && rd_addr == wr_addr) rd_addr = rd_addr + 1'b1;
        if (rd_en && written[rd_addr]) begin
          expected = reference[rd_addr];
          check = 1'b1;
        end
        if (wr_en) begin
          reference[wr_addr] = wr_data;
          written[wr_addr] = 1'b1;
        end
      end
    end
  end

  initial begin
    repeat (20010 * 2) @(posedge clk);
    if (errors == 0) $display("PASS ram wrappers");
    else $display("FAIL ram wrappers: %0d errors", errors);
    $finish(errors != 0);
  end

endmodule
