// Table port environment and answer properties for one responding unit.
module kfs_table_formal_port
  import kfs_pkg::*;
#(
    parameter kfs_table_id_e TABLE_ID = TABLE_PFB_COEF,
    parameter int unsigned BOUND = 4,  // latest answer, in cycles after the request's first cycle
    parameter int unsigned TIMEOUT = 64,  // request cycles before control withdraws it
    parameter bit WRITABLE = 1'b1  // the unit accepts writes
) (
    input logic clk,
    input logic rst_n,

    input kfs_table_req_t table_req,
    input kfs_table_rsp_t table_rsp
);

  localparam int unsigned AGE_W = $clog2(TIMEOUT + 1);

  // RESET
  // The harness starts in reset and may reset again on any cycle.
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // REQUEST HISTORY
  logic                             valid_q;  // request valid in the cycle before
  kfs_table_req_t                   request_q;
  logic           [      AGE_W-1:0] age_q;
  logic           [      AGE_W-1:0] age;  // 0 in the request's first cycle
  logic                             taken_q;  // control took an answer in the cycle before
  logic                             taken_q2;
  logic                             follows_q;  // this request started two cycles after an answer
  logic           [TABLE_TAG_W-1:0] last_tag_q;
  logic                             own;
  logic                             request_start;
  logic                             taken;

  assign own = table_req.valid && (table_req.table_id == TABLE_ID);
  assign request_start = table_req.valid && !valid_q;
  assign age = request_start ? '0 : age_q + 1'b1;

  // Control selects the answer by table id and takes it only with the tag
  // of the request on the port.
  assign taken = own && table_rsp.done && (table_rsp.tag == table_req.tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q    <= 1'b0;
      age_q      <= '0;
      taken_q    <= 1'b0;
      taken_q2   <= 1'b0;
      follows_q  <= 1'b0;
      last_tag_q <= '0;
    end else begin
      valid_q  <= table_req.valid;
      age_q    <= table_req.valid ? age : '0;
      taken_q  <= taken;
      taken_q2 <= taken_q;
      if (request_start) begin
        last_tag_q <= table_req.tag;
        follows_q  <= taken_q2;
      end
    end
    request_q <= table_req;
  end

  // CONTROL
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (!rst_n) begin
      assume (!table_req.valid);
    end
    if (rst_n && !first_cycle) begin
      // no request past the timeout, and none after an answer is taken
      if (table_req.valid) begin
        assume (age < AGE_W'(TIMEOUT));
      end
      if (taken_q) begin
        assume (!table_req.valid);
      end

      // fields held, and a request of this unit held until answered or timed out
      if (valid_q && table_req.valid && !taken_q) begin
        assume (table_req == request_q);
      end
      if (valid_q && !taken_q && (request_q.table_id == TABLE_ID)
          && (age_q < AGE_W'(TIMEOUT - 1))) begin
        assume (table_req.valid);
      end

      if (request_start) begin
        assume (table_req.tag != last_tag_q);
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n && !first_cycle) begin
      if (table_rsp.done) begin
        answer_only_own_valid : assert (own);
        answer_tag : assert (table_rsp.tag == table_req.tag);
      end
    end
  end

  // ANSWER BOUND
  // The unit checkers instantiate the same module for simulation.
  logic answer_at_bound;

  kfs_table_answer_checker #(
      .TABLE_ID    (TABLE_ID),
      .ANSWER_BOUND(BOUND)
  ) u_answer_checker (
      .clk            (clk),
      .rst_n          (rst_n),
      .table_req      (table_req),
      .table_rsp      (table_rsp),
      .answer_at_bound(answer_at_bound)
  );

`ifdef TABLE_FORMAL_COVER
  // REACHABILITY
  always_comb begin
    if (rst_n && !first_cycle) begin
      cover_answer_at_bound : cover (answer_at_bound);
      cover_read : cover (table_rsp.done && own && !table_req.write && !table_rsp.error);
      if (WRITABLE) begin
        cover_write : cover (table_rsp.done && own && table_req.write && !table_rsp.error);
      end
      cover_refused : cover (table_rsp.done && own && table_rsp.error);
      cover_next_request : cover (taken && !request_start && follows_q);
    end
  end
`endif

endmodule
