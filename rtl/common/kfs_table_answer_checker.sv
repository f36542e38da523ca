// Answer bound on the table port, shared by the unit checkers and the formal table job.
module kfs_table_answer_checker
  import kfs_pkg::*;
#(
    parameter kfs_table_id_e TABLE_ID = TABLE_PFB_COEF,
    parameter int unsigned ANSWER_BOUND = 4  // latest done, cycles after the first request cycle
) (
    input  logic           clk,
    input  logic           rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the handshake fields are checked
    input  kfs_table_req_t table_req,
    input  kfs_table_rsp_t table_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           answer_at_bound
);

  // The checker samples the asynchronous reset as a disable condition.
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned AGE_W = $clog2(ANSWER_BOUND + 2);

  // REQUEST AGE
  logic             request_q;  // request valid in the cycle before
  logic [AGE_W-1:0] age_q;
  logic [AGE_W-1:0] age;  // 0 in the first request cycle, held at ANSWER_BOUND + 1
  logic             answered_q;  // the request on the port has had its done
  logic             own_request;

  assign own_request = table_req.valid && table_req.table_id == TABLE_ID;
  assign age = !request_q ? '0 : (age_q > AGE_W'(ANSWER_BOUND)) ? age_q : age_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q  <= 1'b0;
      age_q      <= '0;
      answered_q <= 1'b0;
    end else begin
      request_q  <= table_req.valid;
      age_q      <= table_req.valid ? age : '0;
      answered_q <= table_req.valid && (answered_q || table_rsp.done);
    end
  end

  // ANSWER RULES
  // Each rule is a single expression, not an implication, because Yosys reads
  // only that form of a concurrent assertion for the formal table job.
  a_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(table_rsp.done && answered_q));

  a_answer_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(own_request && !answered_q && age >= AGE_W'(ANSWER_BOUND)) || table_rsp.done);

  // Bound case for the cover points
  assign answer_at_bound = table_rsp.done && own_request && age == AGE_W'(ANSWER_BOUND);

  /* verilator lint_on SYNCASYNCNET */

endmodule
