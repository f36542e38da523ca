// Sample histogram, 256 bins per polarization in single-port RAM.
module kfs_ingress_histogram
  import kfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     start,             // clears the bins and starts a program
    input logic              [31:0] cycles,            // program length in beats
    input logic                     beat_valid,
    input logic                     beat_zero_filled,
    input kfs_sample_lanes_t        beat_x,
    input kfs_sample_lanes_t        beat_y,

    /* verilator lint_off UNUSEDSIGNAL */
    // The table is read-only, so write data is never used.
    input  kfs_table_req_t table_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output kfs_table_rsp_t table_rsp
);

  // CONSTANTS
  localparam int unsigned POLS = 2;
  localparam int unsigned BINS = 256;
  localparam int unsigned BIN_W = 8;
  localparam int unsigned COUNT_W = 32;

  typedef logic [POLS-1:0][BIN_W-1:0] bin_pair_t;
  typedef logic [COUNT_W-1:0] count_t;

  // PROGRAM
  localparam int unsigned DRAIN_CYCLES = RAM_READ_LATENCY + 4;

  logic            active_q;
  logic      [3:0] drain_q;  // cycles until the last sample is written
  count_t          beat_count_q;
  count_t          beat_count_next;
  count_t          length_q;
  logic            take_sample;
  bin_pair_t       sample_bins;

  assign take_sample = active_q && beat_valid && !beat_count_q[0] && !beat_zero_filled;

  // Adding 128 to a two's complement byte flips its top bit.
  assign sample_bins[0] = beat_x[beat_count_q[3:1]] ^ 8'h80;
  assign sample_bins[1] = beat_y[beat_count_q[3:1]] ^ 8'h80;

  // The end test compares the next count with the length, so the length is
  // stored as it arrives and no decrement sits behind the input port.
  assign beat_count_next = beat_count_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      drain_q      <= '0;
      beat_count_q <= '0;
      length_q     <= '0;
    end else if (start) begin
      active_q     <= (cycles != '0);
      drain_q      <= '0;
      beat_count_q <= '0;
      length_q     <= cycles;
    end else begin
      if (drain_q != '0) begin
        drain_q <= drain_q - 1'b1;
      end
      if (active_q && beat_valid) begin
        beat_count_q <= beat_count_next;
        if (beat_count_next == length_q) begin
          active_q <= 1'b0;
          drain_q  <= 4'(DRAIN_CYCLES);
        end
      end
    end
  end

  // PIPELINE
  // Reads use even slots and writes odd slots. A sample read in cycle x has
  // its count in cycle x + RAM_READ_LATENCY, is incremented in the next cycle
  // and written in the one after. The samples read in the FORWARD_SAMPLES
  // even slots before it are not yet written when it is read, so a sample on
  // the same bin as one of them takes the newest of their counts instead of
  // the RAM word.
  localparam int unsigned DATA_STAGE = RAM_READ_LATENCY + 1;
  localparam int unsigned WRITE_STAGE = RAM_READ_LATENCY + 2;
  localparam int unsigned FORWARD_SAMPLES = (RAM_READ_LATENCY + 1) / 2;
  localparam int unsigned HISTORY = 2 * FORWARD_SAMPLES - 1;

  if (RAM_READ_LATENCY % 2 == 0) begin : g_latency_check
    $error("kfs_ingress_histogram: RAM_READ_LATENCY must be odd, so that writes land on odd slots");
  end

  typedef logic [FORWARD_SAMPLES-1:0] forward_t;  // bit k: same bin as the sample k + 1 slots back

  logic slot_q;
  logic pending_q;
  bin_pair_t pending_bins_q;
  logic read_issue;
  logic [WRITE_STAGE:1] stage_valid_q;  // index: cycles since the read
  bin_pair_t [WRITE_STAGE:1] stage_bins_q;
  forward_t [DATA_STAGE:1][POLS-1:0] stage_forward_q;
  forward_t [POLS-1:0] read_forward;
  count_t data_count_q[POLS];
  count_t write_count_q[POLS];
  count_t history_count_q[POLS][HISTORY];
  logic [POLS-1:0][BINS-1:0] written_q;  // bin holds a count of this program
  count_t ram_rdata[POLS];

  assign read_issue = pending_q && !slot_q;

  always_comb begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int k = 0; k < FORWARD_SAMPLES; k++) begin
        read_forward[pol][k] = stage_valid_q[2*k+2]
                            && (stage_bins_q[2*k+2][pol] == pending_bins_q[pol]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q        <= 1'b0;
      pending_q     <= 1'b0;
      stage_valid_q <= '0;
      written_q     <= '0;
    end else begin
      slot_q <= ~slot_q;
      if (start) begin
        pending_q     <= 1'b0;
        stage_valid_q <= '0;
        written_q     <= '0;
      end else begin
        pending_q     <= take_sample | (pending_q & !read_issue);
        stage_valid_q <= {stage_valid_q[WRITE_STAGE-1:1], read_issue};
        if (stage_valid_q[WRITE_STAGE]) begin
          for (int pol = 0; pol < POLS; pol++) begin
            written_q[pol][stage_bins_q[WRITE_STAGE][pol]] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_sample) begin
      pending_bins_q <= sample_bins;
    end
    stage_bins_q    <= {stage_bins_q[WRITE_STAGE-1:1], pending_bins_q};
    stage_forward_q <= {stage_forward_q[DATA_STAGE-1:1], read_forward};
    for (int pol = 0; pol < POLS; pol++) begin
      data_count_q[pol]       <= ram_rdata[pol];
      history_count_q[pol][0] <= write_count_q[pol];
      for (int age = 1; age < HISTORY; age++) begin
        history_count_q[pol][age] <= history_count_q[pol][age-1];
      end
    end
  end

  // INCREMENT
  // The sample k + 1 slots back was written 2k + 1 cycles before the data
  // stage, so its count sits in history_count_q[2k].
  always_ff @(posedge clk) begin
    for (int pol = 0; pol < POLS; pol++) begin
      count_t base;
      if (written_q[pol][stage_bins_q[DATA_STAGE][pol]]) begin
        base = data_count_q[pol];
      end else begin
        base = '0;
      end
      for (int k = FORWARD_SAMPLES - 1; k >= 0; k--) begin
        if (stage_forward_q[DATA_STAGE][pol][k]) begin
          base = history_count_q[pol][2*k];
        end
      end
      write_count_q[pol] <= (base == '1) ? base : base + 1'b1;
    end
  end

  // TABLE ACCESS
  logic                        table_hit;
  logic                        table_answered_q;
  logic                        table_refuse;
  logic                        table_read;
  logic [RAM_READ_LATENCY-1:0] response_valid_q;  // bit i: request seen i + 1 cycles ago
  logic                        response_error_q;
  logic                        response_pol_q;
  logic [           BIN_W-1:0] response_bin_q;
  logic                        done_q;
  logic                        error_q;
  logic [     TABLE_TAG_W-1:0] tag_q;
  logic [      APB_DATA_W-1:0] rdata_q;

  assign table_hit = table_req.valid && (table_req.table_id == TABLE_HISTOGRAM)
                  && !table_answered_q && !(|response_valid_q) && !done_q;
  assign table_refuse = table_req.write || (table_req.index >= TABLE_INDEX_W'(POLS * BINS))
                     || active_q || (drain_q != '0);
  assign table_read = table_hit && !table_refuse;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_answered_q <= 1'b0;
      response_valid_q <= '0;
      done_q           <= 1'b0;
      error_q          <= 1'b0;
      tag_q            <= '0;
    end else begin
      response_valid_q <= {response_valid_q[RAM_READ_LATENCY-2:0], table_hit};
      done_q           <= response_valid_q[RAM_READ_LATENCY-1];
      error_q          <= response_valid_q[RAM_READ_LATENCY-1] && response_error_q;
      if (table_hit) begin
        tag_q <= table_req.tag;
      end
      if (!table_req.valid) begin
        table_answered_q <= 1'b0;
      end else if (done_q) begin
        table_answered_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (table_hit) begin
      response_error_q <= table_refuse;
      response_pol_q   <= table_req.index[BIN_W];
      response_bin_q   <= table_req.index[BIN_W-1:0];
    end
    if (response_valid_q[RAM_READ_LATENCY-1]) begin
      if (response_error_q || !written_q[response_pol_q][response_bin_q]) begin
        rdata_q <= '0;
      end else begin
        rdata_q <= ram_rdata[response_pol_q];
      end
    end
  end

  assign table_rsp.done  = done_q;
  assign table_rsp.error = error_q;
  assign table_rsp.tag   = tag_q;
  assign table_rsp.rdata = rdata_q;

  // RAMS
  for (genvar pol = 0; pol < POLS; pol++) begin : g_ram
    logic             ram_en;
    logic             ram_we;
    logic [BIN_W-1:0] ram_addr;

    always_comb begin
      ram_en   = 1'b0;
      ram_we   = 1'b0;
      ram_addr = pending_bins_q[pol];
      if (stage_valid_q[WRITE_STAGE]) begin
        ram_en   = 1'b1;
        ram_we   = 1'b1;
        ram_addr = stage_bins_q[WRITE_STAGE][pol];
      end else if (read_issue) begin
        ram_en = 1'b1;
      end else if (table_read) begin
        ram_en   = 1'b1;
        ram_addr = table_req.index[BIN_W-1:0];
      end
    end

    kfs_ram_sp #(
        .WIDTH(COUNT_W),
        .DEPTH(BINS)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(write_count_q[pol]),
        .rdata(ram_rdata[pol])
    );
  end

endmodule
