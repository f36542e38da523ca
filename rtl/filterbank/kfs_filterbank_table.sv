// Host access to the filterbank gain and offset table.
module kfs_filterbank_table
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT,
    localparam int unsigned WORD_ADDR_W = LOG2_POINTS - 4,
    localparam int unsigned SLOTS = 8,
    localparam int unsigned ENTRY_W = 23
) (
    input logic clk,
    input logic rst_n,
    input kfs_table_req_t table_req,
    output kfs_table_rsp_t table_rsp,
    input logic write_allowed,
    input logic port_busy,  // datapath reads this cycle
    output logic ram_en,
    output logic ram_we,
    output logic [WORD_ADDR_W-1:0] ram_addr,
    output logic [SLOTS-1:0][ENTRY_W-1:0] ram_wdata,
    input logic [SLOTS-1:0][ENTRY_W-1:0] ram_rdata
);

  // SIZES
  localparam int unsigned INDEX_W = LOG2_POINTS - 1;
  localparam int unsigned GAIN_W = 15;

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_READ,
    STATE_WAIT,
    STATE_CAPTURE,
    STATE_WRITE
  } state_e;

  localparam int unsigned WAIT_W = $clog2(RAM_READ_LATENCY);

  // REQUEST DECODE
  // The cycle after done is skipped, because control still shows the old
  // request there.
  state_e                                state_q;
  logic                                  done_q;
  logic                                  error_q;
  logic   [TABLE_TAG_W-1:0]              tag_q;
  logic   [ APB_DATA_W-1:0]              rdata_q;
  logic                                  write_q;
  logic   [    INDEX_W-1:0]              index_q;
  logic   [    ENTRY_W-1:0]              entry_q;
  logic   [      SLOTS-1:0][ENTRY_W-1:0] word_q;
  logic                                  request;
  logic                                  in_range;
  logic   [    ENTRY_W-1:0]              request_entry;
  logic   [     WAIT_W-1:0]              wait_q;  // cycles left until the read word arrives

  assign request = table_req.valid & (table_req.table_id == TABLE_FB_GAIN) & ~done_q;
  assign in_range = (table_req.index >> INDEX_W) == '0;
  assign request_entry = {table_req.wdata[23:16], table_req.wdata[GAIN_W-1:0]};

  // ACCESS SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STATE_IDLE;
      wait_q  <= '0;
      done_q  <= 1'b0;
      error_q <= 1'b0;
      tag_q   <= '0;
    end else begin
      done_q  <= 1'b0;
      error_q <= 1'b0;
      case (state_q)
        STATE_IDLE: begin
          if (request) begin
            tag_q <= table_req.tag;
            if (!in_range || (table_req.write && !write_allowed)) begin
              done_q  <= 1'b1;
              error_q <= 1'b1;
            end else begin
              state_q <= STATE_READ;
            end
          end
        end
        STATE_READ: begin
          if (!port_busy) begin
            state_q <= STATE_WAIT;
            wait_q  <= WAIT_W'(RAM_READ_LATENCY - 2);
          end
        end
        STATE_WAIT: begin
          if (wait_q == '0) begin
            state_q <= STATE_CAPTURE;
          end else begin
            wait_q <= wait_q - 1'b1;
          end
        end
        STATE_CAPTURE: begin
          if (write_q) begin
            state_q <= STATE_WRITE;
          end else begin
            state_q <= STATE_IDLE;
            done_q  <= 1'b1;
          end
        end
        STATE_WRITE: begin
          if (!port_busy) begin
            state_q <= STATE_IDLE;
            done_q  <= 1'b1;
          end
        end
        default: state_q <= STATE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == STATE_IDLE && request) begin
      write_q <= table_req.write;
      index_q <= table_req.index[INDEX_W-1:0];
      entry_q <= request_entry;
    end
    if (state_q == STATE_CAPTURE) begin
      word_q <= ram_rdata;
      word_q[index_q[2:0]] <= entry_q;
      rdata_q <= {
        8'b0, ram_rdata[index_q[2:0]][ENTRY_W-1:GAIN_W], 1'b0, ram_rdata[index_q[2:0]][GAIN_W-1:0]
      };
    end
  end

  // RAM PORT
  assign ram_en    = ~port_busy & ((state_q == STATE_READ) | (state_q == STATE_WRITE));
  assign ram_we    = state_q == STATE_WRITE;
  assign ram_addr  = index_q[INDEX_W-1:3];
  assign ram_wdata = word_q;

  // RESPONSE
  assign table_rsp.done  = done_q;
  assign table_rsp.error = error_q;
  assign table_rsp.tag   = tag_q;
  assign table_rsp.rdata = rdata_q;

endmodule
