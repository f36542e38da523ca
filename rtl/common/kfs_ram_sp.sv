// Single-port RAM wrapper with registered ports and a registered read multiplexer, no write mask.
module kfs_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    parameter int unsigned READ_LATENCY = kfs_pkg::RAM_READ_LATENCY,
    /* verilator lint_off UNUSEDPARAM */  // the shape choice applies to macros only
    parameter bit FEWEST_MACROS = 1'b0,  // macro shape by count rather than capacity
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,     // access this cycle
    input  logic              we,     // write when en, else read
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata   // holds the last read word
);

  // The wrapper has no reset. Its pipeline follows the caller's en within three
  // cycles, so it is flushed while the caller is held in reset.
`ifdef KFS_ASAP7_MACROS
  localparam bit UseMacros = WIDTH * DEPTH > kfs_macro_pkg::FLOP_ARRAY_MAX;

  if (UseMacros) begin : g_macros

    // MACRO TILING
    localparam int unsigned CapacityShape = kfs_macro_pkg::best_sp_shape(WIDTH, DEPTH);
    localparam int unsigned CountShape = kfs_macro_pkg::fewest_sp_shape(WIDTH, DEPTH);
    localparam int unsigned Shape = FEWEST_MACROS ? CountShape : CapacityShape;
    localparam int unsigned TileDepth = kfs_macro_pkg::sp_depth(Shape);
    localparam int unsigned TileWidth = kfs_macro_pkg::sp_width(Shape);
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

    logic [ColGroups*GroupWidth-1:0] wdata_padded;
    logic [Groups-1:0] group_en_q;
    logic [Groups-1:0] group_we_q;
    logic [Groups-1:0][ADDR_W-1:0] group_addr_q;
    logic [Groups-1:0][GroupWidth-1:0] group_wdata_q;
    logic [TileRows-1:0][TileCols*TileWidth-1:0] macro_rdata;
    logic [TileRows-1:0][WIDTH-1:0] tile_rdata;

    assign wdata_padded = (ColGroups * GroupWidth)'(wdata);

    // PORT REGISTERS
    // They load every cycle, because an enable would put the caller's en on
    // every copy of the address and write data.
    for (genvar group = 0; group < Groups; group++) begin : g_group
      localparam int unsigned ColGroup = group % ColGroups;

      always_ff @(posedge clk) begin
        group_en_q[group] <= en;
        group_we_q[group] <= we;
        group_addr_q[group] <= addr;
        group_wdata_q[group] <= wdata_padded[ColGroup*GroupWidth+:GroupWidth];
      end
    end

    // MACRO ARRAY
    for (genvar row = 0; row < TileRows; row++) begin : g_row
      for (genvar col = 0; col < TileCols; col++) begin : g_col
        localparam int unsigned Group = (row / GroupRows) * ColGroups + col / GroupCols;
        localparam int unsigned GroupCol = col % GroupCols;

        kfs_ram_sp_macro #(
            .SHAPE(Shape)
        ) u_macro (
            .clk(clk),
            .ce   (group_en_q[Group] && (RowSelectW'(group_addr_q[Group] >> TileAddrW) == RowSelectW'(row))),
            .we(group_we_q[Group]),
            .addr(TileAddrW'(group_addr_q[Group])),
            .wdata(group_wdata_q[Group][GroupCol*TileWidth+:TileWidth]),
            .rdata(macro_rdata[row][col*TileWidth+:TileWidth])
        );
      end
    end

    // READ MULTIPLEXER
    for (genvar row = 0; row < TileRows; row++) begin : g_tile_rdata
      assign tile_rdata[row] = macro_rdata[row][WIDTH-1:0];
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
        .read_en   (en && !we),
        .read_addr (addr),
        .tile_rdata(tile_rdata),
        .rdata     (rdata)
    );

  end
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem[DEPTH];
    logic en_q;
    logic we_q;
    logic [ADDR_W-1:0] addr_q;
    logic [WIDTH-1:0] wdata_q;
    logic [WIDTH-1:0] array_word_q;

    always_ff @(posedge clk) begin
      en_q <= en;
      we_q <= we;
      addr_q <= addr;
      wdata_q <= wdata;
    end

    always_ff @(posedge clk) begin
      if (en_q) begin
        if (we_q) begin
          mem[addr_q] <= wdata_q;
        end else begin
          array_word_q <= mem[addr_q];
        end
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
        .read_en   (en && !we),
        .read_addr (addr),
        .tile_rdata(array_word_q),
        .rdata     (rdata)
    );

  end

endmodule
