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

  // A write returns no read data, so rdata keeps its last read value as the
  // macros do. Small arrays stay in flops, and simulation without
  // KFS_ASAP7_MACROS uses the flop array for every size.
`ifdef KFS_ASAP7_MACROS
  if (WIDTH * DEPTH > kfs_macro_pkg::FLOP_ARRAY_MAX) begin : g_macros

    // MACRO TILING
    localparam int unsigned Shape = kfs_macro_pkg::best_sp_shape(WIDTH, DEPTH);
    localparam int unsigned TileDepth = kfs_macro_pkg::sp_depth(Shape);
    localparam int unsigned TileWidth = kfs_macro_pkg::sp_width(Shape);
    localparam int unsigned TileRows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned TileCols = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned RowSelectW = (TileRows > 1) ? $clog2(TileRows) : 1;

    logic [TileCols*TileWidth-1:0] wdata_padded;
    logic [TileRows-1:0][TileCols*TileWidth-1:0] rdata_rows;
    logic [RowSelectW-1:0] row_select;
    logic [RowSelectW-1:0] read_row_q;

    assign wdata_padded = {{(TileCols * TileWidth - WIDTH) {1'b0}}, wdata};

    if (TileRows > 1) begin : g_row_select
      assign row_select = RowSelectW'(addr >> TileAddrW);
    end else begin : g_one_row
      assign row_select = '0;
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row_q <= row_select;
      end
    end

    for (genvar row = 0; row < TileRows; row++) begin : g_row
      for (genvar col = 0; col < TileCols; col++) begin : g_col
        kfs_ram_sp_macro #(
            .SHAPE(Shape)
        ) u_macro (
            .clk  (clk),
            .ce   (en && (row_select == RowSelectW'(row))),
            .we   (we),
            .addr (TileAddrW'(addr)),
            .wdata(wdata_padded[col*TileWidth+:TileWidth]),
            .rdata(rdata_rows[row][col*TileWidth+:TileWidth])
        );
      end
    end

    assign rdata = rdata_rows[read_row_q][WIDTH-1:0];

  end else begin : g_flops
`else
  begin : g_flops
`endif

    // FLOP ARRAY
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

  end

endmodule
