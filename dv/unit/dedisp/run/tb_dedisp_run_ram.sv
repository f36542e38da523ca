// Accumulator stand-in behind the search overlay port, with the filterbank's grant rule.
module tb_dedisp_run_ram
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = 11
) (
    input logic clk,
    input logic rst_n,
    input kfs_overlay_req_t request,
    output kfs_overlay_rsp_t response,
    input logic loaded_enable,  // loaded fb_enable
    input logic [2:0] loaded_c,
    input logic run_end_cycle,  // the cycle is a run end E
    input int unsigned access_percent,  // chance of a datapath access when one is allowed
    input logic hold_request,  // the bench withholds this request
    input logic scramble  // overwrite the search region with noise
);

  localparam int unsigned WORDS = (1 << LOG2_POINTS) / 16;
  localparam int unsigned REGION_FIRST = (1 << LOG2_POINTS) / 256;
  localparam int unsigned WINDOW = 32;

  typedef logic [OVERLAY_DATA_W-1:0] word_t;

  word_t ram[WORDS];

  // DATAPATH ACCESSES
  // The checker reads acc_read and acc_write by these names. At most one read
  // and one write fall in any 32 consecutive cycles, as with C >= 16, and a
  // withheld request is shown as a datapath access too.
  logic acc_read;
  logic acc_write;
  logic random_read;
  logic random_write;
  logic [WINDOW-2:0] read_history;
  logic [WINDOW-2:0] write_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      random_read   <= 1'b0;
      random_write  <= 1'b0;
      read_history  <= '0;
      write_history <= '0;
    end else begin
      read_history <= {read_history[WINDOW-3:0], random_read};
      write_history <= {write_history[WINDOW-3:0], random_write};
      random_read <= ({read_history[WINDOW-3:0], random_read} == '0) && ($urandom_range(
          99
      ) < access_percent);
      random_write <= ({write_history[WINDOW-3:0], random_write} == '0) && ($urandom_range(
          99
      ) < access_percent);
    end
  end

  assign acc_read  = random_read || (hold_request && request.valid && !request.write);
  assign acc_write = random_write || (hold_request && request.valid && request.write);

  // GRANT AND READ DATA
  logic [RAM_READ_LATENCY-1:0] read_valid_q;
  word_t read_data_q[RAM_READ_LATENCY];
  logic granted;

  assign granted = request.valid && !acc_read && !acc_write && loaded_enable
      && loaded_c >= 3'd4 && !run_end_cycle;

  always_comb begin
    response.grant = granted;
    response.rdata_valid = read_valid_q[RAM_READ_LATENCY-1];
    // Data outside rdata_valid is noise, so the unit cannot lean on it
    response.rdata = read_valid_q[RAM_READ_LATENCY-1] ? read_data_q[RAM_READ_LATENCY-1] : noise_q;
  end

  word_t noise_q;

  function automatic word_t noise();
    word_t value;
    for (int part = 0; part < (OVERLAY_DATA_W + 31) / 32; part++) begin
      value = {value[OVERLAY_DATA_W-33:0], 32'($urandom)};
    end
    return value;
  endfunction

  always @(posedge clk) begin
    noise_q <= {noise_q[OVERLAY_DATA_W-33:0], noise_q[OVERLAY_DATA_W-1-:32] ^ 32'($urandom)};
    if (!rst_n) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q   <= {read_valid_q[RAM_READ_LATENCY-2:0], granted && !request.write};
      read_data_q[0] <= ram[int'(request.address)%WORDS];
      for (int stage = 1; stage < RAM_READ_LATENCY; stage++) begin
        read_data_q[stage] <= read_data_q[stage-1];
      end
      if (granted && request.write) begin
        ram[int'(request.address)%WORDS] <= request.wdata;
      end
    end
    if (scramble) begin
      for (int address = REGION_FIRST; address < WORDS; address++) begin
        ram[address] <= noise();
      end
    end
  end

  initial begin
    noise_q = noise();
    for (int address = 0; address < WORDS; address++) begin
      ram[address] = noise();
    end
  end

endmodule
