// Bit-reversed to natural order and dual-real separation of X and Y.
module kfs_separate
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT
) (
    input  logic               clk,
    input  logic               rst_n,
    input  kfs_frame_t         fft_separate_frame,
    input  kfs_complex_lanes_t fft_separate_data,
    output kfs_frame_t         separate_stokes_frame,
    output kfs_channels_t      separate_stokes_x,
    output kfs_channels_t      separate_stokes_y
);

  // SIZES
  localparam int unsigned HALF_ADDR_W = LOG2_POINTS - 1;
  localparam int unsigned PHASE_W = LOG2_POINTS - LOG2_LANES;
  localparam int unsigned BANK_ADDR_W = HALF_ADDR_W - 2;
  localparam int unsigned BANK_DEPTH = 1 << BANK_ADDR_W;
  localparam int unsigned BANKS = 4;
  localparam int unsigned HALVES = 2;
  localparam int unsigned WORD_W = 2 * DATA_W;
  localparam int unsigned SUM_W = DATA_W + 2;
  localparam logic [PHASE_W-1:0] LAST_PHASE = '1;
  localparam logic signed [DATA_W-1:0] DATA_MAX = (1 <<< (DATA_W - 1)) - 1;

  typedef logic [HALF_ADDR_W-1:0] half_addr_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;
  typedef logic [1:0] bank_t;

  function automatic half_addr_t reverse_half(half_addr_t value);
    half_addr_t result;
    for (int i = 0; i < HALF_ADDR_W; i++) begin
      result[i] = value[HALF_ADDR_W-1-i];
    end
    return result;
  endfunction

  function automatic bank_t bank_of(logic [1:0] low_bits, logic [1:0] high_bits);
    return low_bits ^ high_bits;
  endfunction

  function automatic logic signed [DATA_W-1:0] halve(logic signed [SUM_W-1:0] sum);
    logic signed [SUM_W-1:0] floor_half;
    logic signed [SUM_W-1:0] rounded;
    floor_half = sum >>> 1;
    rounded = floor_half + SUM_W'(sum[0] & floor_half[0]);
    if (rounded > SUM_W'(DATA_MAX)) begin
      return DATA_MAX;
    end else if (rounded < -SUM_W'(DATA_MAX)) begin
      return -DATA_MAX;
    end
    return rounded[DATA_W-1:0];
  endfunction

  // INPUT SIDE CONTROL
  kfs_frame_t                in_frame;
  logic                      in_start;
  logic                      in_end;
  logic        [PHASE_W-1:0] phase_q;
  logic        [PHASE_W-1:0] phase_s0;
  logic                      read_run_q;
  logic                      write_parity_q;
  logic                      read_parity_q;
  kfs_tag_t                  write_tag_q;
  kfs_tag_t                  read_tag_q;
  kfs_status_t               read_status_q;

  assign in_frame = fft_separate_frame;
  assign in_start = in_frame.valid & in_frame.frame_start;
  assign in_end   = in_frame.valid & in_frame.frame_end;
  assign phase_s0 = in_start ? '0 : phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q        <= '0;
      read_run_q     <= 1'b0;
      write_parity_q <= 1'b0;
      read_parity_q  <= 1'b0;
    end else begin
      if (in_frame.valid || read_run_q) begin
        phase_q <= phase_s0 + 1'b1;
      end

      if (in_end) begin
        read_run_q <= 1'b1;
      end else if (phase_s0 == LAST_PHASE) begin
        read_run_q <= 1'b0;
      end

      if (in_end) begin
        write_parity_q <= ~write_parity_q;
        read_parity_q  <= write_parity_q;
      end
    end
  end

  // TAG QUEUE
  // One frame is written while the previous one is read, so a tag and a
  // status register per side are enough.
  always_ff @(posedge clk) begin
    if (in_start) begin
      write_tag_q <= in_frame.tag;
    end
    if (in_end) begin
      read_tag_q    <= write_tag_q;
      read_status_q <= in_frame.status;
    end
  end

  // STAGE 1 REGISTERS
  logic                             s1_write;
  logic                             s1_write_end;
  logic                             s1_read;
  logic                             s1_start;
  logic                             s1_end;
  logic                             s1_write_parity;
  logic                             s1_read_parity;
  logic               [PHASE_W-1:0] s1_phase;
  kfs_complex_lanes_t               s1_data;
  kfs_tag_t                         s1_tag;
  kfs_status_t                      s1_status;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_write <= 1'b0;
      s1_write_end <= 1'b0;
      s1_read <= 1'b0;
      s1_start <= 1'b0;
      s1_end <= 1'b0;
    end else begin
      s1_write <= in_frame.valid;
      s1_write_end <= in_end;
      s1_read <= read_run_q;
      s1_start <= read_run_q & (phase_s0 == '0);
      s1_end <= read_run_q & (phase_s0 == LAST_PHASE);
    end
  end

  always_ff @(posedge clk) begin
    s1_write_parity <= write_parity_q;
    s1_read_parity  <= read_parity_q;
    s1_phase        <= phase_s0;
    s1_data         <= fft_separate_data;
    s1_tag          <= read_tag_q;
    s1_status       <= read_status_q;
  end

  // ADDRESS MAPPING
  half_addr_t [HALVES-1:0][BANKS-1:0]             read_address;
  half_addr_t [HALVES-1:0][BANKS-1:0]             write_address;
  bank_t      [HALVES-1:0][BANKS-1:0]             read_bank;
  bank_t      [HALVES-1:0][BANKS-1:0]             write_bank;
  bank_addr_t [HALVES-1:0][BANKS-1:0]             bank_read_addr;
  bank_addr_t [HALVES-1:0][BANKS-1:0]             bank_write_addr;
  logic       [HALVES-1:0][BANKS-1:0][WORD_W-1:0] bank_write_data;

  always_comb begin
    for (int j = 0; j < BANKS; j++) begin
      half_addr_t position;
      half_addr_t bin;

      // reads, low ascending and high descending
      position = {s1_phase, 2'(j)};
      read_address[0][j] = s1_read_parity ? reverse_half(position) : position;
      read_address[1][j] = s1_read_parity ? reverse_half(position) : ~position;

      // Lanes 2j and 2j+1 carry bins rev(8t+2j) and rev(8t+2j+1), whose
      // addresses within their halves are both the reversal of the position.
      bin = reverse_half(position);
      write_address[0][j] = s1_write_parity ? position : bin;
      write_address[1][j] = s1_write_parity ? ~position : bin;
    end

    for (int h = 0; h < HALVES; h++) begin
      for (int j = 0; j < BANKS; j++) begin
        read_bank[h][j] = bank_of(read_address[h][j][1:0], read_address[h][j][HALF_ADDR_W-1-:2]);
        write_bank[h][j] = bank_of(write_address[h][j][1:0], write_address[h][j][HALF_ADDR_W-1-:2]);
      end
    end

    // bank crossbar
    bank_read_addr  = '0;
    bank_write_addr = '0;
    bank_write_data = '0;
    for (int h = 0; h < HALVES; h++) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int j = 0; j < BANKS; j++) begin
          if (read_bank[h][j] == bank_t'(b)) begin
            bank_read_addr[h][b] = read_address[h][j][HALF_ADDR_W-1:2];
          end
          if (write_bank[h][j] == bank_t'(b)) begin
            bank_write_addr[h][b] = write_address[h][j][HALF_ADDR_W-1:2];
            bank_write_data[h][b] = s1_data[2*j+h];
          end
        end
      end
    end
  end

  // LAST WORD OF A FRAME
  kfs_complex_t last_word_q;

  always_ff @(posedge clk) begin
    if (s1_write && s1_write_end) begin
      last_word_q <= s1_data[LANES-1];
    end
  end

  // STAGE 2, WRITE
  // The banks are read from the stage 1 addresses and written from stage 2,
  // so that the read word arrives at stage 4 after the RAM read latency. A
  // slot is written one cycle after it was read, so no bank ever reads and
  // writes one word in the same cycle.
  logic                                            s2_write;
  logic                                            s2_read;
  logic                                            s2_start;
  logic                                            s2_end;
  bank_t       [HALVES-1:0][BANKS-1:0]             s2_read_bank;
  bank_addr_t  [HALVES-1:0][BANKS-1:0]             s2_write_addr;
  logic        [HALVES-1:0][BANKS-1:0][WORD_W-1:0] s2_write_data;
  kfs_tag_t                                        s2_tag;
  kfs_status_t                                     s2_status;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_write <= 1'b0;
      s2_read  <= 1'b0;
      s2_start <= 1'b0;
      s2_end   <= 1'b0;
    end else begin
      s2_write <= s1_write;
      s2_read  <= s1_read;
      s2_start <= s1_start;
      s2_end   <= s1_end;
    end
  end

  always_ff @(posedge clk) begin
    s2_read_bank  <= read_bank;
    s2_write_addr <= bank_write_addr;
    s2_write_data <= bank_write_data;
    s2_tag        <= s1_tag;
    s2_status     <= s1_status;
  end

  // STAGE 3
  logic                                s3_read;
  logic                                s3_start;
  logic                                s3_end;
  bank_t       [HALVES-1:0][BANKS-1:0] s3_read_bank;
  kfs_tag_t                            s3_tag;
  kfs_status_t                         s3_status;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_read  <= 1'b0;
      s3_start <= 1'b0;
      s3_end   <= 1'b0;
    end else begin
      s3_read  <= s2_read;
      s3_start <= s2_start;
      s3_end   <= s2_end;
    end
  end

  always_ff @(posedge clk) begin
    s3_read_bank <= s2_read_bank;
    s3_tag       <= s2_tag;
    s3_status    <= s2_status;
  end

  // BANKS
  // The last write of a frame (bin N-1, high bank 0) lands in the cycle that
  // reads it first, so that read is dropped and the word is forwarded below.
  logic [HALVES-1:0][BANKS-1:0][WORD_W-1:0] bank_read_data;
  logic [HALVES-1:0][BANKS-1:0]             bank_read_en;

  always_comb begin
    bank_read_en       = {(HALVES * BANKS) {s1_read}};
    bank_read_en[1][0] = s1_read & ~s1_start;
  end

  if (RAM_READ_LATENCY != 3) begin : g_latency_check
    $error("kfs_separate: the bank read stage is placed for a read latency of 3");
  end

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      kfs_ram_1r1w #(
          .WIDTH(WORD_W),
          .DEPTH(BANK_DEPTH)
      ) u_bank (
          .clk    (clk),
          .rd_en  (bank_read_en[h][b]),
          .rd_addr(bank_read_addr[h][b]),
          .rd_data(bank_read_data[h][b]),
          .wr_en  (s2_write),
          .wr_addr(s2_write_addr[h][b]),
          .wr_data(s2_write_data[h][b])
      );
    end
  end

  // STAGE 4, RAM OUTPUT
  logic                                s4_read;
  logic                                s4_start;
  logic                                s4_end;
  bank_t       [HALVES-1:0][BANKS-1:0] s4_read_bank;
  kfs_tag_t                            s4_tag;
  kfs_status_t                         s4_status;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_read  <= 1'b0;
      s4_start <= 1'b0;
      s4_end   <= 1'b0;
    end else begin
      s4_read  <= s3_read;
      s4_start <= s3_start;
      s4_end   <= s3_end;
    end
  end

  always_ff @(posedge clk) begin
    s4_read_bank <= s3_read_bank;
    s4_tag       <= s3_tag;
    s4_status    <= s3_status;
  end

  // STAGE 5, BANKS BACK TO READ ORDER
  logic                     s5_read;
  logic                     s5_start;
  logic                     s5_end;
  kfs_complex_t [BANKS-1:0] s5_low;
  kfs_complex_t [BANKS-1:0] s5_high;
  kfs_tag_t                 s5_tag;
  kfs_status_t              s5_status;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_read  <= 1'b0;
      s5_start <= 1'b0;
      s5_end   <= 1'b0;
    end else begin
      s5_read  <= s4_read;
      s5_start <= s4_start;
      s5_end   <= s4_end;
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < BANKS; j++) begin
      s5_low[j]  <= bank_read_data[0][s4_read_bank[0][j]];
      s5_high[j] <= bank_read_data[1][s4_read_bank[1][j]];
    end
    if (s4_start) begin
      s5_high[0] <= last_word_q;
    end
    s5_tag    <= s4_tag;
    s5_status <= s4_status;
  end

  // PAIRING AND SEPARATION
  // Channel 4c pairs with the last high-half word of the previous cycle, and
  // channel 0 with itself.
  kfs_complex_t              high_hold_q;
  kfs_complex_t  [BANKS-1:0] partner;
  kfs_channels_t             separate_x;
  kfs_channels_t             separate_y;

  always_ff @(posedge clk) begin
    if (s5_read) begin
      high_hold_q <= s5_high[BANKS-1];
    end
  end

  always_comb begin
    partner[0] = s5_start ? s5_low[0] : high_hold_q;
    for (int j = 1; j < BANKS; j++) begin
      partner[j] = s5_high[j-1];
    end

    for (int j = 0; j < BANKS; j++) begin
      separate_x[j].re = halve(SUM_W'(s5_low[j].re) + SUM_W'(partner[j].re));
      separate_x[j].im = halve(SUM_W'(s5_low[j].im) - SUM_W'(partner[j].im));
      separate_y[j].re = halve(SUM_W'(s5_low[j].im) + SUM_W'(partner[j].im));
      separate_y[j].im = halve(SUM_W'(partner[j].re) - SUM_W'(s5_low[j].re));
    end
  end

  // OUTPUT
  logic        out_valid_q;
  logic        out_start_q;
  logic        out_end_q;
  kfs_tag_t    out_tag_q;
  kfs_status_t out_status_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_start_q <= 1'b0;
      out_end_q   <= 1'b0;
    end else begin
      out_valid_q <= s5_read;
      out_start_q <= s5_read & s5_start;
      out_end_q   <= s5_read & s5_end;
    end
  end

  always_ff @(posedge clk) begin
    out_tag_q         <= s5_tag;
    out_status_q      <= s5_status;
    separate_stokes_x <= separate_x;
    separate_stokes_y <= separate_y;
  end

  assign separate_stokes_frame.valid       = out_valid_q;
  assign separate_stokes_frame.frame_start = out_start_q;
  assign separate_stokes_frame.frame_end   = out_end_q;
  assign separate_stokes_frame.tag         = out_tag_q;
  assign separate_stokes_frame.status      = out_status_q;

endmodule
