// Banked word FIFO with a wide write side and a one-word read side.
module kfs_dma_fifo #(
    parameter int unsigned WORD_W = 128,
    parameter int unsigned BANKS = 8,  // power of two, at least MAX_WRITE
    parameter int unsigned ROWS = 8,
    parameter int unsigned MAX_WRITE = 5,
    localparam int unsigned DEPTH = BANKS * ROWS,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1,
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned NWRITE_W = $clog2(MAX_WRITE + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,  // drop every word, pointers to zero

    // WRITE SIDE
    input  logic                             wr_valid,
    input  logic [ NWRITE_W-1:0]             wr_count,
    input  logic [MAX_WRITE-1:0][WORD_W-1:0] wr_words,
    output logic [  COUNT_W-1:0]             occupancy, // written, not yet read

    // CLAIM SIDE
    input  logic               claim_valid,
    input  logic [        4:0] claim_count,
    output logic [COUNT_W-1:0] unclaimed,    // written, not yet claimed by a burst

    // READ SIDE
    input  logic              rd_en,
    output logic [WORD_W-1:0] rd_data  // valid RAM_READ_LATENCY cycles after rd_en
);

  // POINTERS
  logic [ BANK_W-1:0] wr_bank_q;
  logic [  ROW_W-1:0] wr_row_q;
  logic [ BANK_W-1:0] rd_bank_q;
  logic [  ROW_W-1:0] rd_row_q;
  logic [COUNT_W-1:0] occupancy_q;
  logic [COUNT_W-1:0] unclaimed_q;
  logic [COUNT_W-1:0] write_words;
  logic [COUNT_W-1:0] claim_words;

  assign write_words = wr_valid ? COUNT_W'(wr_count) : '0;
  assign claim_words = claim_valid ? COUNT_W'(claim_count) : '0;
  assign occupancy   = occupancy_q;
  assign unclaimed   = unclaimed_q;

  function automatic logic [ROW_W-1:0] next_row(logic [ROW_W-1:0] row);
    if (32'(row) == ROWS - 1) begin
      return '0;
    end
    return row + 1'b1;
  endfunction

  logic [BANK_W:0] wr_bank_sum;
  assign wr_bank_sum = {1'b0, wr_bank_q} + (BANK_W + 1)'(write_words);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_bank_q   <= '0;
      wr_row_q    <= '0;
      rd_bank_q   <= '0;
      rd_row_q    <= '0;
      occupancy_q <= '0;
      unclaimed_q <= '0;
    end else if (flush) begin
      wr_bank_q   <= '0;
      wr_row_q    <= '0;
      rd_bank_q   <= '0;
      rd_row_q    <= '0;
      occupancy_q <= '0;
      unclaimed_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + write_words - COUNT_W'(rd_en);
      unclaimed_q <= unclaimed_q + write_words - claim_words;

      if (BANKS == 1) begin
        if (wr_valid && wr_count != 0) begin
          wr_row_q <= next_row(wr_row_q);
        end
        if (rd_en) begin
          rd_row_q <= next_row(rd_row_q);
        end
      end else begin
        wr_bank_q <= wr_bank_sum[BANK_W-1:0];
        if (wr_bank_sum[BANK_W]) begin
          wr_row_q <= next_row(wr_row_q);
        end
        if (rd_en) begin
          rd_bank_q <= rd_bank_q + 1'b1;
          if (&rd_bank_q) begin
            rd_row_q <= next_row(rd_row_q);
          end
        end
      end
    end
  end

  // BANKS
  localparam int unsigned READ_LATENCY = kfs_pkg::RAM_READ_LATENCY;

  logic [     BANKS-1:0][WORD_W-1:0] bank_rd_data;
  logic [     BANKS-1:0]             bank_rd_en;
  logic [READ_LATENCY:1][BANK_W-1:0] rd_bank_stage_q;  // index: cycles since the read

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [BANK_W-1:0] offset;
    logic              write;
    logic [ ROW_W-1:0] row;
    logic [WORD_W-1:0] word;

    // Word i of this cycle lands in bank (wr_bank + i) mod BANKS
    assign offset = BANK_W'(b) - wr_bank_q;
    assign write  = wr_valid && (32'(offset) < 32'(wr_count));
    logic [BANK_W:0] bank_sum;

    assign bank_sum = {1'b0, wr_bank_q} + {1'b0, offset};
    assign row      = (BANKS > 1 && bank_sum[BANK_W]) ? next_row(wr_row_q) : wr_row_q;

    always_comb begin
      word = wr_words[0];
      for (int i = 0; i < MAX_WRITE; i++) begin
        if (32'(offset) == i) begin
          word = wr_words[i];
        end
      end
    end

    assign bank_rd_en[b] = rd_en && (BANKS == 1 || rd_bank_q == BANK_W'(b));

    kfs_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(ROWS)
    ) u_ram (
        .clk    (clk),
        .rd_en  (bank_rd_en[b]),
        .rd_addr(rd_row_q),
        .rd_data(bank_rd_data[b]),
        .wr_en  (write),
        .wr_addr(row),
        .wr_data(word)
    );
  end

  // The wrapper registers its read word and holds it, so the bank select
  // follows the read directly.
  always_ff @(posedge clk) begin
    rd_bank_stage_q <= {rd_bank_stage_q[READ_LATENCY-1:1], rd_bank_q};
  end

  assign rd_data = bank_rd_data[rd_bank_stage_q[READ_LATENCY]];

endmodule
