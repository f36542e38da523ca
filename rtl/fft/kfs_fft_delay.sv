// Fixed delay line for one FFT stage, all lanes in one word.
module kfs_fft_delay #(
    parameter int unsigned WIDTH = 288,
    parameter int unsigned DEPTH = 128,
    parameter int unsigned RAM_MIN_DEPTH = 128
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] data_in,
    output logic [WIDTH-1:0] data_out  // data_in of DEPTH cycles earlier
);

  if (DEPTH >= RAM_MIN_DEPTH) begin : g_ram
    // SINGLE-PORT RAM
    // Two input words are paired into one RAM word. Even cycles read, odd
    // cycles write, and the read word is registered before use. The read
    // latency and the output register add RAM_READ_LATENCY + 1 cycles, so the
    // RAM holds (DEPTH - RAM_READ_LATENCY - 1) / 2 words.
    localparam int unsigned READ_LATENCY = kfs_pkg::RAM_READ_LATENCY;
    localparam int unsigned WORDS = (DEPTH - READ_LATENCY - 1) / 2;
    localparam int unsigned ADDR_W = $clog2(WORDS);

    localparam int unsigned SELECT_COPIES = 8;
    localparam int unsigned SLICE_W = WIDTH / SELECT_COPIES;

    if (WIDTH % SELECT_COPIES != 0) begin : g_width_check
      $error("kfs_fft_delay: WIDTH must be a multiple of %0d", SELECT_COPIES);
    end

    // The read word must leave on the parity it was written on
    if (READ_LATENCY % 2 == 0) begin : g_latency_check
      $error("kfs_fft_delay: an even RAM read latency of %0d is not supported", READ_LATENCY);
    end

    logic                     odd_q;
    logic [SELECT_COPIES-1:0] high_half_q;
    logic [       ADDR_W-1:0] address_q;
    logic [        WIDTH-1:0] hold_q;
    logic [      2*WIDTH-1:0] read_data;
    logic [      2*WIDTH-1:0] read_data_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        odd_q     <= 1'b0;
        address_q <= '0;
      end else begin
        odd_q <= ~odd_q;
        if (odd_q) begin
          address_q <= (address_q == ADDR_W'(WORDS - 1)) ? '0 : address_q + 1'b1;
        end
      end
    end

    // OUTPUT SELECT COPIES
    // The half select drives every bit of the output, so it is held in one
    // copy per slice, equal to odd_q from the second cycle after reset. The
    // keep stops synthesis from merging the copies with odd_q, and they have
    // no reset because the delay line holds no valid data that early.
    (* keep *)
    always_ff @(posedge clk) begin
      high_half_q <= {SELECT_COPIES{~odd_q}};
    end

    // The hold register loads every cycle, because only its even-cycle word
    // is written, and an enable would add the select's fanout again.
    always_ff @(posedge clk) begin
      hold_q      <= data_in;
      read_data_q <= read_data;
    end

    kfs_ram_sp #(
        .WIDTH(2 * WIDTH),
        .DEPTH(WORDS)
    ) u_ram (
        .clk  (clk),
        .en   (1'b1),
        .we   (odd_q),
        .addr (address_q),
        .wdata({data_in, hold_q}),
        .rdata(read_data)
    );

    // The low half was taken in on an even cycle and leaves on an even cycle.
    for (genvar slice = 0; slice < SELECT_COPIES; slice++) begin : g_slice
      assign data_out[slice*SLICE_W+:SLICE_W] = high_half_q[slice]
          ? read_data_q[WIDTH+slice*SLICE_W+:SLICE_W] : read_data_q[slice*SLICE_W+:SLICE_W];
    end

  end else begin : g_flops
    // SHIFT CHAIN
    // Short delay lines are a chain of registers in one packed vector, and
    // every word moves on every cycle. An addressed ring of 16 to 64 words
    // would be an array over 4,096 bits, which synthesis collects as a
    // memory that the flow refuses outside the RAM wrappers.
    logic [DEPTH-1:0][WIDTH-1:0] chain_q;

    always_ff @(posedge clk) begin
      chain_q[0] <= data_in;
      for (int i = 1; i < DEPTH; i++) begin
        chain_q[i] <= chain_q[i-1];
      end
    end

    assign data_out = chain_q[DEPTH-1];

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_reset;  // a chain needs no pointer
    assign unused_reset = rst_n;
    /* verilator lint_on UNUSEDSIGNAL */
  end

endmodule
