// Two-port RAM wrapper, one read and one write port, with registered ports and a registered read multiplexer.
module kfs_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    parameter int unsigned READ_LATENCY = kfs_pkg::RAM_READ_LATENCY,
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
  // register-file macros, so units must never rely on it. Both ports pass the
  // same number of registers, so that rule holds at the wrapper ports as well.
  // The wrapper has no reset. Its pipeline follows the caller's enables within
  // three cycles, so it is flushed while the caller is held in reset.
`ifdef KFS_ASAP7_MACROS
  localparam bit UseMacros = WIDTH * DEPTH > kfs_macro_pkg::FLOP_ARRAY_MAX;

  if (UseMacros) begin : g_macros

    // MACRO TILING
    localparam int unsigned Shape = kfs_macro_pkg::best_rf_shape(WIDTH, DEPTH);
    localparam int unsigned TileDepth = kfs_macro_pkg::rf_depth(Shape);
    localparam int unsigned TileWidth = kfs_macro_pkg::rf_width(Shape);
    localparam int unsigned TileRows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned TileCols = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned RowSelectW = (TileRows > 1) ? $clog2(TileRows) : 1;

    // Each block of at most 32 macros gets its own copy of the port registers.
    // A copy then needs one level of buffers under the fanout limit of 16, and
    // the caller's nets still drive only a few copies.
    localparam int unsigned GroupMacros = kfs_macro_pkg::GROUP_MACROS;
    localparam int unsigned GroupRows = (TileRows < GroupMacros) ? TileRows : GroupMacros;
    localparam int unsigned GroupColsMax = GroupMacros / GroupRows;
    localparam int unsigned GroupCols = (TileCols < GroupColsMax) ? TileCols : GroupColsMax;
    localparam int unsigned RowGroups = (TileRows + GroupRows - 1) / GroupRows;
    localparam int unsigned ColGroups = (TileCols + GroupCols - 1) / GroupCols;
    localparam int unsigned Groups = RowGroups * ColGroups;
    localparam int unsigned GroupWidth = GroupCols * TileWidth;

    logic [ColGroups*GroupWidth-1:0] wr_data_padded;
    logic [Groups-1:0] group_rd_en_q;
    logic [Groups-1:0][ADDR_W-1:0] group_rd_addr_q;
    logic [Groups-1:0] group_wr_en_q;
    logic [Groups-1:0][ADDR_W-1:0] group_wr_addr_q;
    logic [Groups-1:0][GroupWidth-1:0] group_wr_data_q;
    logic [TileRows-1:0][TileCols*TileWidth-1:0] macro_rd_data;
    logic [TileRows-1:0][WIDTH-1:0] tile_rd_data;

    assign wr_data_padded = (ColGroups * GroupWidth)'(wr_data);

    // PORT REGISTERS
    // They load every cycle, because an enable would put the caller's enables
    // on every copy of the addresses and write data.
    for (genvar group = 0; group < Groups; group++) begin : g_group
      localparam int unsigned ColGroup = group % ColGroups;

      always_ff @(posedge clk) begin
        group_rd_en_q[group]   <= rd_en;
        group_rd_addr_q[group] <= rd_addr;
        group_wr_en_q[group]   <= wr_en;
        group_wr_addr_q[group] <= wr_addr;
        group_wr_data_q[group] <= wr_data_padded[ColGroup*GroupWidth+:GroupWidth];
      end
    end

    // MACRO ARRAY
    for (genvar row = 0; row < TileRows; row++) begin : g_row
      for (genvar col = 0; col < TileCols; col++) begin : g_col
        localparam int unsigned Group = (row / GroupRows) * ColGroups + col / GroupCols;
        localparam int unsigned GroupCol = col % GroupCols;

        kfs_ram_rf_macro #(
            .SHAPE(Shape)
        ) u_macro (
            .clk(clk),
            .rd_en  (group_rd_en_q[Group] && (RowSelectW'(group_rd_addr_q[Group] >> TileAddrW) == RowSelectW'(row))),
            .rd_addr(TileAddrW'(group_rd_addr_q[Group])),
            .rd_data(macro_rd_data[row][col*TileWidth+:TileWidth]),
            .wr_en  (group_wr_en_q[Group] && (RowSelectW'(group_wr_addr_q[Group] >> TileAddrW) == RowSelectW'(row))),
            .wr_addr(TileAddrW'(group_wr_addr_q[Group])),
            .wr_data(group_wr_data_q[Group][GroupCol*TileWidth+:TileWidth])
        );
      end
    end

    // READ MULTIPLEXER
    for (genvar row = 0; row < TileRows; row++) begin : g_tile_rd_data
      assign tile_rd_data[row] = macro_rd_data[row][WIDTH-1:0];
    end

    kfs_ram_read_mux #(
        .WIDTH       (WIDTH),
        .ADDR_W      (ADDR_W),
        .TILE_ADDR_W (TileAddrW),
        .TILE_ROWS   (TileRows),
        .SLICE_WIDTH (kfs_macro_pkg::READ_SLICE_WIDTH),
        .READ_LATENCY(READ_LATENCY)
    ) u_read_mux (
        .clk       (clk),
        .read_en   (rd_en),
        .read_addr (rd_addr),
        .tile_rdata(tile_rd_data),
        .rdata     (rd_data)
    );

  end
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem[DEPTH];
    logic rd_en_q;
    logic [ADDR_W-1:0] rd_addr_q;
    logic wr_en_q;
    logic [ADDR_W-1:0] wr_addr_q;
    logic [WIDTH-1:0] wr_data_q;
    logic [WIDTH-1:0] array_word_q;

    always_ff @(posedge clk) begin
      rd_en_q   <= rd_en;
      rd_addr_q <= rd_addr;
      wr_en_q   <= wr_en;
      wr_addr_q <= wr_addr;
      wr_data_q <= wr_data;
    end

    always_ff @(posedge clk) begin
      if (wr_en_q) begin
        mem[wr_addr_q] <= wr_data_q;
      end
      if (rd_en_q) begin
        array_word_q <= mem[rd_addr_q];
      end
    end

    // The array word stands in for a single tile row
    kfs_ram_read_mux #(
        .WIDTH       (WIDTH),
        .ADDR_W      (ADDR_W),
        .TILE_ADDR_W (ADDR_W),
        .TILE_ROWS   (1),
        .SLICE_WIDTH (WIDTH),
        .READ_LATENCY(READ_LATENCY)
    ) u_read_mux (
        .clk       (clk),
        .read_en   (rd_en),
        .read_addr (rd_addr),
        .tile_rdata(array_word_q),
        .rdata     (rd_data)
    );

  end

endmodule
