// Table window access, one request held until the addressed unit answers.
module kfs_ctrl_table
  import kfs_pkg::*;
#(
    parameter int unsigned TIMEOUT_CYCLES = 64  // request cycles before control answers itself
) (
    input logic clk,
    input logic rst_n,

    // From the register decode
    input logic request,  // first access cycle of a window data access
    input logic write,
    input kfs_table_id_e table_id,
    input logic [TABLE_INDEX_W-1:0] index,
    input logic [APB_DATA_W-1:0] wdata,

    // To the APB side
    output logic                  done,   // access completes in this cycle
    output logic                  error,
    output logic [APB_DATA_W-1:0] rdata,

    // Units
    output kfs_table_req_t table_req,
    input  kfs_table_rsp_t ingress_rsp,
    input  kfs_table_rsp_t pfb_rsp,
    input  kfs_table_rsp_t filterbank_rsp,
    input  kfs_table_rsp_t dedisp_rsp
);

  typedef enum logic [1:0] {
    TABLE_IDLE,
    TABLE_WAIT,
    TABLE_DONE
  } table_state_e;

  localparam int unsigned WAIT_W = $clog2(TIMEOUT_CYCLES);

  table_state_e                    state_q;
  kfs_table_req_t                  request_q;
  kfs_table_rsp_t                  response;
  logic                            error_q;
  logic           [APB_DATA_W-1:0] rdata_q;
  logic           [    WAIT_W-1:0] wait_q;
  logic                            expired;
  logic                            answered;

  // RESPONSE SELECT
  always_comb begin
    unique case (request_q.table_id)
      TABLE_PFB_COEF:     response = pfb_rsp;
      TABLE_FB_GAIN:      response = filterbank_rsp;
      TABLE_HISTOGRAM:    response = ingress_rsp;
      TABLE_SEARCH_CURVE: response = dedisp_rsp;
    endcase
  end

  // TAG MATCH
  // Every access carries a new tag, so an answer that arrives after its own
  // access has timed out cannot complete the next one.
  assign answered = response.done & (response.tag == request_q.tag);

  // TIMEOUT
  // A unit that never answers would hold PREADY low for good, so the request
  // is withdrawn after TIMEOUT_CYCLES and the access ends with an error.
  assign expired  = (state_q == TABLE_WAIT) & (wait_q == WAIT_W'(TIMEOUT_CYCLES - 1));

  // REQUEST STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= TABLE_IDLE;
      request_q <= '0;
      error_q   <= 1'b0;
      rdata_q   <= '0;
      wait_q    <= '0;
    end else begin
      unique case (state_q)
        TABLE_IDLE: begin
          if (request) begin
            request_q.valid    <= 1'b1;
            request_q.write    <= write;
            request_q.table_id <= table_id;
            request_q.tag      <= request_q.tag + 1'b1;
            request_q.index    <= index;
            request_q.wdata    <= wdata;
            wait_q             <= '0;
            state_q            <= TABLE_WAIT;
          end
        end
        TABLE_WAIT: begin
          if (answered) begin
            request_q.valid <= 1'b0;
            error_q         <= response.error;
            rdata_q         <= request_q.write ? '0 : response.rdata;
            state_q         <= TABLE_DONE;
          end else if (expired) begin
            request_q.valid <= 1'b0;
            error_q         <= 1'b1;
            rdata_q         <= '0;
            state_q         <= TABLE_DONE;
          end else begin
            wait_q <= wait_q + 1'b1;
          end
        end
        default: begin
          state_q <= TABLE_IDLE;
        end
      endcase
    end
  end

  assign table_req = request_q;
  assign done      = (state_q == TABLE_DONE);
  assign error     = error_q;
  assign rdata     = rdata_q;

endmodule
