// Read side of the RAM wrappers: tile row multiplexer, read register and extra read stages.
module kfs_ram_read_mux #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned ADDR_W = 8,
    parameter int unsigned TILE_ADDR_W = 8,  // address bits inside one tile row
    parameter int unsigned TILE_ROWS = 1,
    parameter int unsigned SLICE_WIDTH = 32,  // read bits served by one copy of the row select
    parameter int unsigned READ_LATENCY = kfs_pkg::RAM_READ_LATENCY
) (
    input  logic                            clk,
    input  logic                            read_en,     // read issued at the wrapper port
    /* verilator lint_off UNUSEDSIGNAL */  // unused with a single tile row
    input  logic [   ADDR_W-1:0]            read_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [TILE_ROWS-1:0][WIDTH-1:0] tile_rdata,  // array words, two cycles after the read
    output logic [    WIDTH-1:0]            rdata        // holds the last read word
);

  // Port register, array and read register take one cycle each
  localparam int unsigned MinReadLatency = 3;
  localparam int unsigned ExtraStages = (READ_LATENCY > MinReadLatency) ? READ_LATENCY - MinReadLatency : 0;
  localparam int unsigned RowSelectW = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
  localparam int unsigned Slices = (WIDTH + SLICE_WIDTH - 1) / SLICE_WIDTH;

  if (READ_LATENCY < MinReadLatency) begin : g_latency_check
    $error(
        "kfs_ram_read_mux: READ_LATENCY %0d is below the %0d cycles of the tiling",
        READ_LATENCY,
        MinReadLatency
    );
  end

  function automatic logic [RowSelectW-1:0] row_of(logic [ADDR_W-1:0] address);
    if (TILE_ROWS > 1) begin
      return RowSelectW'(address >> TILE_ADDR_W);
    end
    return '0;
  endfunction

  logic [ WIDTH-1:0] read_word_q;
  logic [Slices-1:0] slice_read_q;
  logic [Slices-1:0] slice_load_q;

  // ROW MULTIPLEXER
  for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
    localparam int unsigned SliceLow = slice * SLICE_WIDTH;
    localparam int unsigned SliceBits = (WIDTH - SliceLow < SLICE_WIDTH) ? WIDTH - SliceLow : SLICE_WIDTH;

    logic [SliceBits-1:0] slice_word;

    always_ff @(posedge clk) begin
      slice_read_q[slice] <= read_en;
      slice_load_q[slice] <= slice_read_q[slice];
    end

    if (TILE_ROWS > 1) begin : g_select
      logic [RowSelectW-1:0] slice_row_q;
      logic [ TILE_ROWS-1:0] slice_select_q;

      always_ff @(posedge clk) begin
        slice_row_q <= row_of(read_addr);
        for (int row = 0; row < TILE_ROWS; row++) begin
          slice_select_q[row] <= (slice_row_q == RowSelectW'(row));
        end
      end

      always_comb begin
        slice_word = '0;
        for (int row = 0; row < TILE_ROWS; row++) begin
          slice_word |= tile_rdata[row][SliceLow+:SliceBits] & {SliceBits{slice_select_q[row]}};
        end
      end
    end else begin : g_single_row
      assign slice_word = tile_rdata[0][SliceLow+:SliceBits];
    end

    always_ff @(posedge clk) begin
      if (slice_load_q[slice]) begin
        read_word_q[SliceLow+:SliceBits] <= slice_word;
      end
    end
  end

  // EXTRA READ STAGES
  if (ExtraStages == 0) begin : g_no_extra
    assign rdata = read_word_q;
  end else begin : g_extra
    logic [READ_LATENCY-2:0] read_issued_q;  // bit i: a read was issued i + 1 cycles ago
    logic [ExtraStages-1:0][WIDTH-1:0] extra_word_q;

    always_ff @(posedge clk) begin
      read_issued_q <= {read_issued_q[READ_LATENCY-3:0], read_en};
      if (read_issued_q[MinReadLatency-1]) begin
        extra_word_q[0] <= read_word_q;
      end
      for (int stage = 1; stage < ExtraStages; stage++) begin
        if (read_issued_q[MinReadLatency-1+stage]) begin
          extra_word_q[stage] <= extra_word_q[stage-1];
        end
      end
    end

    assign rdata = extra_word_q[ExtraStages-1];
  end

endmodule
