// Single-port RAM wrapper, one-cycle read latency, no write mask.
module kfs_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,     // access this cycle
    input  logic              we,     // write when en, else read
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata   // holds the last read word
);

  // STORAGE
  // The array stands for the macro tiling used in layout. A write returns no
  // read data, so rdata keeps its last read value as the macros do.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
