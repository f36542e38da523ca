// One half of the reorder buffer, its 32 banks and the read words of its four lanes.
module kfs_separate_half
  import kfs_pkg::*;
#(
    parameter  int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT,
    parameter  int unsigned HALF        = 0,                         // 1 for bins N/2 to N-1
    localparam int unsigned PHASE_W     = LOG2_POINTS - LOG2_LANES,
    localparam int unsigned HALF_LANES  = LANES / 2
) (
    input  logic                          clk,
    input  kfs_complex_t [HALF_LANES-1:0] data_s0,          // FFT lanes 2j+HALF
    /* verilator lint_off UNUSEDSIGNAL */  // the forward register is in the high half only
    input  logic                          write_s1,
    input  logic                          write_end_s1,
    input  logic                          start_s1,
    input  logic                          returned_start,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          write_s2,
    input  logic                          read_s1,
    input  logic                          write_parity_s1,
    input  logic                          read_parity_s1,
    input  logic         [   PHASE_W-1:0] phase_s1,
    output kfs_complex_t [HALF_LANES-1:0] lane_data
);

  // SIZES
  localparam int unsigned HALF_ADDR_W = LOG2_POINTS - 1;
  localparam int unsigned BANK_SELECT_W = 5;
  localparam int unsigned BANKS = 1 << BANK_SELECT_W;
  localparam int unsigned BANK_ADDR_W = HALF_ADDR_W - BANK_SELECT_W;
  localparam int unsigned BANK_DEPTH = 1 << BANK_ADDR_W;
  localparam int unsigned WORD_W = 2 * DATA_W;
  localparam int unsigned READ_LATENCY = RAM_READ_LATENCY;

  if (HALF > 1) begin : g_half_check
    $error("kfs_separate_half: HALF %0d is not 0 or 1", HALF);
  end

  typedef logic [HALF_ADDR_W-1:0] half_addr_t;
  typedef logic [BANK_SELECT_W-1:0] bank_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;

  typedef struct packed {
    bank_t      bank;
    bank_addr_t row;
  } slot_t;

  function automatic half_addr_t reverse_half(half_addr_t value);
    half_addr_t result;
    for (int i = 0; i < HALF_ADDR_W; i++) begin
      result[i] = value[HALF_ADDR_W-1-i];
    end
    return result;
  endfunction

  // Address bits 0, 1, 2, K-2 and K-1 each drive one bank bit, and bit K-3
  // is folded into bank bit 0. This keeps the four reads and four writes of a
  // half on eight different banks in every cycle of both mappings, frame
  // boundaries included, which single-port banks need.
  function automatic slot_t slot_of(half_addr_t address);
    slot_t slot;
    slot.bank = {
      address[2],
      address[HALF_ADDR_W-1],
      address[HALF_ADDR_W-2],
      address[1],
      address[0] ^ address[HALF_ADDR_W-3]
    };
    slot.row = address[HALF_ADDR_W-3:3];
    return slot;
  endfunction

  // STAGE 1 REGISTERS
  kfs_complex_t [HALF_LANES-1:0] data_s1;

  always_ff @(posedge clk) begin
    data_s1 <= data_s0;
  end

  // SLOTS OF THIS BEAT
  // Lanes 2j and 2j+1 carry bins rev(8t+2j) and rev(8t+2j+1), whose addresses
  // within their halves are both the reversal of read position 4t+j. The high
  // half is read in descending bin order, so its identity mapping is
  // complemented.
  half_addr_t [HALF_LANES-1:0] read_address;
  half_addr_t [HALF_LANES-1:0] write_address;
  slot_t      [HALF_LANES-1:0] read_slot;
  slot_t      [HALF_LANES-1:0] write_slot;
  logic       [HALF_LANES-1:0] lane_read_s1;

  always_comb begin
    for (int j = 0; j < HALF_LANES; j++) begin
      half_addr_t position;
      half_addr_t bin;
      half_addr_t linear;

      position = {phase_s1, 2'(j)};
      bin = reverse_half(position);
      linear = (HALF == 1) ? ~position : position;
      read_address[j] = read_parity_s1 ? bin : linear;
      write_address[j] = write_parity_s1 ? linear : bin;
      read_slot[j] = slot_of(read_address[j]);
      write_slot[j] = slot_of(write_address[j]);
    end

    // The first high-half read of a frame is bin N-1, which is written in the
    // same cycle, so it is skipped and the word is forwarded instead.
    lane_read_s1 = {HALF_LANES{read_s1}};
    if (HALF == 1) begin
      lane_read_s1[0] = read_s1 & ~start_s1;
    end
  end

  // READS, LANES TO BANKS
  logic       [BANKS-1:0] bank_read;
  bank_addr_t [BANKS-1:0] bank_read_row;

  always_comb begin
    bank_read = '0;
    bank_read_row = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int j = 0; j < HALF_LANES; j++) begin
        if (lane_read_s1[j] && read_slot[j].bank == bank_t'(b)) begin
          bank_read[b] = 1'b1;
        end
        bank_read_row[b] |= read_slot[j].row & {BANK_ADDR_W{read_slot[j].bank == bank_t'(b)}};
      end
    end
  end

  // STAGE 2, WRITES
  // A slot is written one cycle after it was read. The bank function never puts
  // that write on a bank that reads in the same cycle.
  slot_t        [HALF_LANES-1:0] write_slot_s2;
  kfs_complex_t [HALF_LANES-1:0] data_s2;

  always_ff @(posedge clk) begin
    write_slot_s2 <= write_slot;
    data_s2       <= data_s1;
  end

  logic       [BANKS-1:0]             bank_write;
  bank_addr_t [BANKS-1:0]             bank_write_row;
  logic       [BANKS-1:0][WORD_W-1:0] bank_write_data;

  always_comb begin
    bank_write = '0;
    bank_write_row = '0;
    bank_write_data = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int j = 0; j < HALF_LANES; j++) begin
        if (write_s2 && write_slot_s2[j].bank == bank_t'(b)) begin
          bank_write[b] = 1'b1;
        end
        bank_write_row[b] |= write_slot_s2[j].row
            & {BANK_ADDR_W{write_slot_s2[j].bank == bank_t'(b)}};
        bank_write_data[b] |= data_s2[j] & {WORD_W{write_slot_s2[j].bank == bank_t'(b)}};
      end
    end
  end

  // BANKS
  // A bank takes one macro where a shape holds it whole. At full size that is
  // the same shape as by least capacity, and at 2^13 it keeps the banks at one
  // macro each rather than four, which the router's memory needs.
  logic [BANKS-1:0][WORD_W-1:0] bank_read_data;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    kfs_ram_sp #(
        .WIDTH        (WORD_W),
        .DEPTH        (BANK_DEPTH),
        .READ_LATENCY (READ_LATENCY),
        .FEWEST_MACROS(1'b1)
    ) u_bank (
        .clk  (clk),
        .en   (bank_read[b] | bank_write[b]),
        .we   (bank_write[b]),
        .addr (bank_write[b] ? bank_write_row[b] : bank_read_row[b]),
        .wdata(bank_write_data[b]),
        .rdata(bank_read_data[b])
    );
  end

  // READS IN FLIGHT
  bank_t [READ_LATENCY-1:0][HALF_LANES-1:0] issued_bank_q;
  bank_t [  HALF_LANES-1:0]                 returned_bank;

  always_ff @(posedge clk) begin
    for (int j = 0; j < HALF_LANES; j++) begin
      issued_bank_q[0][j] <= read_slot[j].bank;
    end
    for (int i = 1; i < READ_LATENCY; i++) begin
      issued_bank_q[i] <= issued_bank_q[i-1];
    end
  end

  assign returned_bank = issued_bank_q[READ_LATENCY-1];

  // BANKS BACK TO LANES
  kfs_complex_t [HALF_LANES-1:0] lane_q;
  kfs_complex_t                  forward_word;

  always_ff @(posedge clk) begin
    for (int j = 0; j < HALF_LANES; j++) begin
      lane_q[j] <= bank_read_data[returned_bank[j]];
    end
    if (HALF == 1 && returned_start) begin
      lane_q[0] <= forward_word;
    end
  end

  assign lane_data = lane_q;

  // LAST WORD OF A FRAME
  // Bin N-1 is lane 7 of the last beat, held here until the skipped read of
  // the next frame returns.
  if (HALF == 1) begin : g_forward
    kfs_complex_t last_word_q;

    always_ff @(posedge clk) begin
      if (write_s1 && write_end_s1) begin
        last_word_q <= data_s1[HALF_LANES-1];
      end
    end

    assign forward_word = last_word_q;
  end else begin : g_no_forward
    assign forward_word = '0;
  end

endmodule
