// Two-port RAM wrapper, one read and one write port, one-cycle read latency.
module kfs_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,  // holds the last read word
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

  // A read of the address written in the same cycle is undefined in the
  // register-file macros, so units must never rely on it. Simulation without
  // KFS_ASAP7_MACROS uses the flop array for every size.
`ifdef KFS_ASAP7_MACROS
  if (WIDTH * DEPTH > kfs_macro_pkg::FLOP_ARRAY_MAX) begin : g_macros

    // MACRO TILING
    localparam int unsigned Shape = kfs_macro_pkg::best_rf_shape(WIDTH, DEPTH);
    localparam int unsigned TileDepth = kfs_macro_pkg::rf_depth(Shape);
    localparam int unsigned TileWidth = kfs_macro_pkg::rf_width(Shape);
    localparam int unsigned TileRows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned TileCols = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned RowSelectW = (TileRows > 1) ? $clog2(TileRows) : 1;

    logic [TileCols*TileWidth-1:0] wr_data_padded;
    logic [TileRows-1:0][TileCols*TileWidth-1:0] rd_data_rows;
    logic [RowSelectW-1:0] rd_row;
    logic [RowSelectW-1:0] wr_row;
    logic [RowSelectW-1:0] rd_row_q;

    assign wr_data_padded = {{(TileCols * TileWidth - WIDTH) {1'b0}}, wr_data};

    if (TileRows > 1) begin : g_row_select
      assign rd_row = RowSelectW'(rd_addr >> TileAddrW);
      assign wr_row = RowSelectW'(wr_addr >> TileAddrW);
    end else begin : g_one_row
      assign rd_row = '0;
      assign wr_row = '0;
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    for (genvar row = 0; row < TileRows; row++) begin : g_row
      for (genvar col = 0; col < TileCols; col++) begin : g_col
        kfs_ram_rf_macro #(
            .SHAPE(Shape)
        ) u_macro (
            .clk    (clk),
            .rd_en  (rd_en && (rd_row == RowSelectW'(row))),
            .rd_addr(TileAddrW'(rd_addr)),
            .rd_data(rd_data_rows[row][col*TileWidth+:TileWidth]),
            .wr_en  (wr_en && (wr_row == RowSelectW'(row))),
            .wr_addr(TileAddrW'(wr_addr)),
            .wr_data(wr_data_padded[col*TileWidth+:TileWidth])
        );
      end
    end

    assign rd_data = rd_data_rows[rd_row_q][WIDTH-1:0];

  end else begin : g_flops
`else
  begin : g_flops
`endif

    // FLOP ARRAY
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end

  end

endmodule
