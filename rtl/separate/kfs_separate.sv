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
    output kfs_channels_t      separate_stokes_y,
    output logic               separate_busy
);

  // SIZES
  localparam int unsigned HALF_ADDR_W = LOG2_POINTS - 1;
  localparam int unsigned PHASE_W = LOG2_POINTS - LOG2_LANES;
  localparam int unsigned BANK_SELECT_W = 5;
  localparam int unsigned BANKS = 1 << BANK_SELECT_W;  // per half
  localparam int unsigned BANK_ADDR_W = HALF_ADDR_W - BANK_SELECT_W;
  localparam int unsigned BANK_DEPTH = 1 << BANK_ADDR_W;
  localparam int unsigned HALF_LANES = LANES / 2;
  localparam int unsigned HALVES = 2;
  localparam int unsigned WORD_W = 2 * DATA_W;
  localparam int unsigned SUM_W = DATA_W + 2;
  localparam int unsigned READ_LATENCY = RAM_READ_LATENCY;
  localparam logic [PHASE_W-1:0] LAST_PHASE = '1;
  localparam logic signed [DATA_W-1:0] DATA_MAX = (1 <<< (DATA_W - 1)) - 1;

  if (LOG2_POINTS < LOG2_POINTS_MIN || LOG2_POINTS > LOG2_POINTS_MAX) begin : g_size_check
    $error(
        "kfs_separate: LOG2_POINTS %0d is outside %0d to %0d",
        LOG2_POINTS,
        LOG2_POINTS_MIN,
        LOG2_POINTS_MAX
    );
  end

  typedef logic [HALF_ADDR_W-1:0] half_addr_t;
  typedef logic [BANK_SELECT_W-1:0] bank_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;

  typedef struct packed {
    bank_t      bank;
    bank_addr_t row;
  } slot_t;

  typedef struct packed {
    logic read;
    logic start;
    logic last;
  } read_control_t;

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
  kfs_status_t               last_status_q;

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

  // A frame is being read out from its last input beat on
  assign separate_busy = read_run_q;

  // TAG AND STATUS
  // The tag of the frame being read stays in read_tag_q for a whole frame,
  // which covers its output start beat. Its status is copied on the last read
  // beat, because read_status_q takes the next frame's status in that cycle.
  always_ff @(posedge clk) begin
    if (in_start) begin
      write_tag_q <= in_frame.tag;
    end
    if (in_end) begin
      read_tag_q    <= write_tag_q;
      read_status_q <= in_frame.status;
    end
    if (read_run_q && phase_s0 == LAST_PHASE) begin
      last_status_q <= read_status_q;
    end
  end

  // STAGE 1 REGISTERS
  logic                             write_s1;
  logic                             write_end_s1;
  logic                             read_s1;
  logic                             start_s1;
  logic                             end_s1;
  logic                             write_parity_s1;
  logic                             read_parity_s1;
  logic               [PHASE_W-1:0] phase_s1;
  kfs_complex_lanes_t               data_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_s1     <= 1'b0;
      write_end_s1 <= 1'b0;
      read_s1      <= 1'b0;
      start_s1     <= 1'b0;
      end_s1       <= 1'b0;
    end else begin
      write_s1     <= in_frame.valid;
      write_end_s1 <= in_end;
      read_s1      <= read_run_q;
      start_s1     <= read_run_q & (phase_s0 == '0);
      end_s1       <= read_run_q & (phase_s0 == LAST_PHASE);
    end
  end

  always_ff @(posedge clk) begin
    write_parity_s1 <= write_parity_q;
    read_parity_s1  <= read_parity_q;
    phase_s1        <= phase_s0;
    data_s1         <= fft_separate_data;
  end

  // SLOTS OF THIS BEAT
  // Lanes 2j and 2j+1 carry bins rev(8t+2j) and rev(8t+2j+1), whose addresses
  // within their halves are both the reversal of read position 4t+j.
  half_addr_t [HALVES-1:0][HALF_LANES-1:0] read_address;
  half_addr_t [HALVES-1:0][HALF_LANES-1:0] write_address;
  slot_t      [HALVES-1:0][HALF_LANES-1:0] read_slot;
  slot_t      [HALVES-1:0][HALF_LANES-1:0] write_slot;
  logic       [HALVES-1:0][HALF_LANES-1:0] lane_read_s1;

  always_comb begin
    for (int j = 0; j < HALF_LANES; j++) begin
      half_addr_t position;
      half_addr_t bin;

      position = {phase_s1, 2'(j)};
      bin = reverse_half(position);
      read_address[0][j] = read_parity_s1 ? bin : position;
      read_address[1][j] = read_parity_s1 ? bin : ~position;
      write_address[0][j] = write_parity_s1 ? position : bin;
      write_address[1][j] = write_parity_s1 ? ~position : bin;
    end

    for (int h = 0; h < HALVES; h++) begin
      for (int j = 0; j < HALF_LANES; j++) begin
        read_slot[h][j]  = slot_of(read_address[h][j]);
        write_slot[h][j] = slot_of(write_address[h][j]);
      end
    end

    // The first high-half read of a frame is bin N-1, which is written in the
    // same cycle, so it is skipped and the word is forwarded instead.
    lane_read_s1       = {(HALVES * HALF_LANES) {read_s1}};
    lane_read_s1[1][0] = read_s1 & ~start_s1;
  end

  // READS, LANES TO BANKS
  logic       [HALVES-1:0][BANKS-1:0] bank_read;
  bank_addr_t [HALVES-1:0][BANKS-1:0] bank_read_row;

  always_comb begin
    bank_read = '0;
    bank_read_row = '0;
    for (int h = 0; h < HALVES; h++) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int j = 0; j < HALF_LANES; j++) begin
          if (lane_read_s1[h][j] && read_slot[h][j].bank == bank_t'(b)) begin
            bank_read[h][b] = 1'b1;
          end
          bank_read_row[h][b] |= read_slot[h][j].row
              & {BANK_ADDR_W{read_slot[h][j].bank == bank_t'(b)}};
        end
      end
    end
  end

  // STAGE 2, WRITES
  // A slot is written one cycle after it was read. The bank function never puts
  // that write on a bank that reads in the same cycle.
  logic                                            write_s2;
  slot_t              [HALVES-1:0][HALF_LANES-1:0] write_slot_s2;
  kfs_complex_lanes_t                              data_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_s2 <= 1'b0;
    end else begin
      write_s2 <= write_s1;
    end
  end

  always_ff @(posedge clk) begin
    write_slot_s2 <= write_slot;
    data_s2       <= data_s1;
  end

  logic       [HALVES-1:0][BANKS-1:0]             bank_write;
  bank_addr_t [HALVES-1:0][BANKS-1:0]             bank_write_row;
  logic       [HALVES-1:0][BANKS-1:0][WORD_W-1:0] bank_write_data;

  always_comb begin
    bank_write = '0;
    bank_write_row = '0;
    bank_write_data = '0;
    for (int h = 0; h < HALVES; h++) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int j = 0; j < HALF_LANES; j++) begin
          if (write_s2 && write_slot_s2[h][j].bank == bank_t'(b)) begin
            bank_write[h][b] = 1'b1;
          end
          bank_write_row[h][b] |= write_slot_s2[h][j].row
              & {BANK_ADDR_W{write_slot_s2[h][j].bank == bank_t'(b)}};
          bank_write_data[h][b] |= data_s2[2*j+h]
              & {WORD_W{write_slot_s2[h][j].bank == bank_t'(b)}};
        end
      end
    end
  end

  // BANKS
  logic [HALVES-1:0][BANKS-1:0][WORD_W-1:0] bank_read_data;

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      kfs_ram_sp #(
          .WIDTH       (WORD_W),
          .DEPTH       (BANK_DEPTH),
          .READ_LATENCY(READ_LATENCY)
      ) u_bank (
          .clk  (clk),
          .en   (bank_read[h][b] | bank_write[h][b]),
          .we   (bank_write[h][b]),
          .addr (bank_write[h][b] ? bank_write_row[h][b] : bank_read_row[h][b]),
          .wdata(bank_write_data[h][b]),
          .rdata(bank_read_data[h][b])
      );
    end
  end

  // LAST WORD OF A FRAME
  kfs_complex_t last_word_q;

  always_ff @(posedge clk) begin
    if (write_s1 && write_end_s1) begin
      last_word_q <= data_s1[LANES-1];
    end
  end

  // READS IN FLIGHT
  // Entry i describes the reads issued i+1 cycles ago, so the last entry
  // matches the words on the bank outputs.
  read_control_t [READ_LATENCY-1:0]                                 issued_control_q;
  bank_t         [READ_LATENCY-1:0][    HALVES-1:0][HALF_LANES-1:0] issued_bank_q;
  read_control_t                                                    returned_control;
  bank_t         [      HALVES-1:0][HALF_LANES-1:0]                 returned_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_control_q <= '0;
    end else begin
      issued_control_q[0] <= '{read: read_s1, start: start_s1, last: end_s1};
      for (int i = 1; i < READ_LATENCY; i++) begin
        issued_control_q[i] <= issued_control_q[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < HALVES; h++) begin
      for (int j = 0; j < HALF_LANES; j++) begin
        issued_bank_q[0][h][j] <= read_slot[h][j].bank;
      end
    end
    for (int i = 1; i < READ_LATENCY; i++) begin
      issued_bank_q[i] <= issued_bank_q[i-1];
    end
  end

  assign returned_control = issued_control_q[READ_LATENCY-1];
  assign returned_bank    = issued_bank_q[READ_LATENCY-1];

  // BANKS BACK TO LANES
  read_control_t                  lane_control_q;
  kfs_complex_t  [HALF_LANES-1:0] lane_low_q;
  kfs_complex_t  [HALF_LANES-1:0] lane_high_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_control_q <= '0;
    end else begin
      lane_control_q <= returned_control;
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < HALF_LANES; j++) begin
      lane_low_q[j]  <= bank_read_data[0][returned_bank[0][j]];
      lane_high_q[j] <= bank_read_data[1][returned_bank[1][j]];
    end
    if (returned_control.start) begin
      lane_high_q[0] <= last_word_q;
    end
  end

  // PAIRING AND SEPARATION
  // Channel 4c pairs with the last high-half word of the previous cycle, and
  // channel 0 with itself.
  kfs_complex_t                   high_hold_q;
  kfs_complex_t  [HALF_LANES-1:0] partner;
  kfs_channels_t                  separate_x;
  kfs_channels_t                  separate_y;

  always_ff @(posedge clk) begin
    if (lane_control_q.read) begin
      high_hold_q <= lane_high_q[HALF_LANES-1];
    end
  end

  always_comb begin
    partner[0] = lane_control_q.start ? lane_low_q[0] : high_hold_q;
    for (int j = 1; j < HALF_LANES; j++) begin
      partner[j] = lane_high_q[j-1];
    end

    for (int j = 0; j < HALF_LANES; j++) begin
      separate_x[j].re = halve(SUM_W'(lane_low_q[j].re) + SUM_W'(partner[j].re));
      separate_x[j].im = halve(SUM_W'(lane_low_q[j].im) - SUM_W'(partner[j].im));
      separate_y[j].re = halve(SUM_W'(lane_low_q[j].im) + SUM_W'(partner[j].im));
      separate_y[j].im = halve(SUM_W'(partner[j].re) - SUM_W'(lane_low_q[j].re));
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
      out_valid_q <= lane_control_q.read;
      out_start_q <= lane_control_q.read & lane_control_q.start;
      out_end_q   <= lane_control_q.read & lane_control_q.last;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_control_q.start) begin
      out_tag_q <= read_tag_q;
    end
    if (lane_control_q.last) begin
      out_status_q <= last_status_q;
    end
    separate_stokes_x <= separate_x;
    separate_stokes_y <= separate_y;
  end

  assign separate_stokes_frame.valid       = out_valid_q;
  assign separate_stokes_frame.frame_start = out_start_q;
  assign separate_stokes_frame.frame_end   = out_end_q;
  assign separate_stokes_frame.tag         = out_tag_q;
  assign separate_stokes_frame.status      = out_status_q;

endmodule
