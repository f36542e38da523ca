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
  localparam int unsigned DRAIN_CYCLES = 5;

  logic            active_q;
  logic      [2:0] drain_q;  // cycles until the last sample is written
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
          drain_q  <= 3'(DRAIN_CYCLES);
        end
      end
    end
  end

  // PIPELINE
  // Reads use even slots and writes odd slots, three cycles after the read. A
  // sample read two cycles after the previous one takes that sample's count
  // from the forwarding register, because the RAM write has not landed yet.
  logic                           slot_q;
  logic                           pending_q;
  bin_pair_t                      pending_bins_q;
  logic                           read_issue;
  logic                           read_valid_q;
  bin_pair_t                      read_bins_q;
  logic      [POLS-1:0]           read_forward_q;
  logic                           data_valid_q;
  bin_pair_t                      data_bins_q;
  logic      [POLS-1:0]           data_forward_q;
  count_t                         data_count_q                                    [POLS];
  logic                           write_valid_q;
  bin_pair_t                      write_bins_q;
  count_t                         write_count_q                                   [POLS];
  count_t                         forward_count_q                                 [POLS];
  logic      [POLS-1:0][BINS-1:0] written_q;  // bin holds a count of this program
  count_t                         ram_rdata                                       [POLS];

  assign read_issue = pending_q && !slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q        <= 1'b0;
      pending_q     <= 1'b0;
      read_valid_q  <= 1'b0;
      data_valid_q  <= 1'b0;
      write_valid_q <= 1'b0;
      written_q     <= '0;
    end else begin
      slot_q <= ~slot_q;
      if (start) begin
        pending_q     <= 1'b0;
        read_valid_q  <= 1'b0;
        data_valid_q  <= 1'b0;
        write_valid_q <= 1'b0;
        written_q     <= '0;
      end else begin
        pending_q     <= take_sample | (pending_q & !read_issue);
        read_valid_q  <= read_issue;
        data_valid_q  <= read_valid_q;
        write_valid_q <= data_valid_q;
        if (write_valid_q) begin
          for (int pol = 0; pol < POLS; pol++) begin
            written_q[pol][write_bins_q[pol]] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_sample) begin
      pending_bins_q <= sample_bins;
    end
    read_bins_q <= pending_bins_q;
    data_bins_q <= read_bins_q;
    write_bins_q <= data_bins_q;
    data_forward_q <= read_forward_q;
    for (int pol = 0; pol < POLS; pol++) begin
      read_forward_q[pol] <= data_valid_q && (data_bins_q[pol] == pending_bins_q[pol]);
      data_count_q[pol]   <= ram_rdata[pol];
      if (write_valid_q) begin
        forward_count_q[pol] <= write_count_q[pol];
      end
    end
  end

  // INCREMENT
  always_ff @(posedge clk) begin
    for (int pol = 0; pol < POLS; pol++) begin
      count_t base;
      if (data_forward_q[pol]) begin
        base = forward_count_q[pol];
      end else if (written_q[pol][data_bins_q[pol]]) begin
        base = data_count_q[pol];
      end else begin
        base = '0;
      end
      write_count_q[pol] <= (base == '1) ? base : base + 1'b1;
    end
  end

  // TABLE ACCESS
  logic                  table_hit;
  logic                  table_answered_q;
  logic                  table_refuse;
  logic                  table_read;
  logic                  response_valid_q;
  logic                  response_error_q;
  logic                  response_pol_q;
  logic [     BIN_W-1:0] response_bin_q;
  logic                  done_q;
  logic                  error_q;
  logic [APB_DATA_W-1:0] rdata_q;

  assign table_hit = table_req.valid && (table_req.table_id == TABLE_HISTOGRAM)
                  && !table_answered_q && !response_valid_q && !done_q;
  assign table_refuse = table_req.write || (table_req.index >= TABLE_INDEX_W'(POLS * BINS))
                     || active_q || (drain_q != '0);
  assign table_read = table_hit && !table_refuse;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_answered_q <= 1'b0;
      response_valid_q <= 1'b0;
      response_error_q <= 1'b0;
      done_q           <= 1'b0;
      error_q          <= 1'b0;
    end else begin
      response_valid_q <= table_hit;
      response_error_q <= table_refuse;
      done_q           <= response_valid_q;
      error_q          <= response_valid_q && response_error_q;
      if (!table_req.valid) begin
        table_answered_q <= 1'b0;
      end else if (done_q) begin
        table_answered_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (table_hit) begin
      response_pol_q <= table_req.index[BIN_W];
      response_bin_q <= table_req.index[BIN_W-1:0];
    end
    if (response_valid_q) begin
      if (response_error_q || !written_q[response_pol_q][response_bin_q]) begin
        rdata_q <= '0;
      end else begin
        rdata_q <= ram_rdata[response_pol_q];
      end
    end
  end

  assign table_rsp.done  = done_q;
  assign table_rsp.error = error_q;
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
      if (write_valid_q) begin
        ram_en   = 1'b1;
        ram_we   = 1'b1;
        ram_addr = write_bins_q[pol];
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
