// Formal harness for the table answers of the search's delay curve.
module kfs_table_formal_curve
  import kfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kfs_table_req_t table_req,
    input logic           stopped,

    // Walk reads, restarts and settings
    input logic                       walk_curve_read,
    input logic [LOG2_POINTS_MIN-7:0] walk_curve_word,
    input logic                       admit_start,
    input logic                       admit_abandon,
    input logic                       fb_enable,
    input logic [                2:0] channel_log2,
    input logic [                7:0] time_sum_m1,
    input logic [               12:0] curve_count,
    input logic                       diode_enable,
    input logic [               15:0] diode_period,
    input logic [               15:0] diode_on,
    input logic [                4:0] groups,
    input logic [                3:0] widths,
    input logic [               23:0] k0,
    input logic [               15:0] dk,
    input logic                       state_grant
);

  localparam int unsigned ANSWER_BOUND = 8;
  localparam int unsigned WORD_ADDR_W = LOG2_POINTS_MIN - 4;

  // DESIGN
  kfs_table_rsp_t                          table_rsp;
  logic                                    curve_walk_valid;
  logic               [              31:0] curve_walk_data;
  logic               [              12:0] channels;
  logic               [   WORD_ADDR_W-1:0] store_words;
  logic               [   WORD_ADDR_W-1:0] state_first;
  logic                                    decreasing;
  logic                                    verdict;
  kfs_search_reason_e                      verdict_reason;
  logic                                    state_write;
  logic               [   WORD_ADDR_W-1:0] state_address;
  logic               [OVERLAY_DATA_W-1:0] state_wdata;
  logic                                    state_ready;

  kfs_dedisp_curve #(
      .LOG2_POINTS(LOG2_POINTS_MIN)
  ) u_curve (
      .clk             (clk),
      .rst_n           (rst_n),
      .table_req       (table_req),
      .table_rsp       (table_rsp),
      .stopped         (stopped),
      .walk_curve_read (walk_curve_read),
      .walk_curve_word (walk_curve_word),
      .curve_walk_valid(curve_walk_valid),
      .curve_walk_data (curve_walk_data),
      .admit_start     (admit_start),
      .admit_abandon   (admit_abandon),
      .fb_enable       (fb_enable),
      .channel_log2    (channel_log2),
      .time_sum_m1     (time_sum_m1),
      .curve_count     (curve_count),
      .diode_enable    (diode_enable),
      .diode_period    (diode_period),
      .diode_on        (diode_on),
      .groups          (groups),
      .widths          (widths),
      .k0              (k0),
      .dk              (dk),
      .channels        (channels),
      .store_words     (store_words),
      .state_first     (state_first),
      .decreasing      (decreasing),
      .verdict         (verdict),
      .verdict_reason  (verdict_reason),
      .state_write     (state_write),
      .state_address   (state_address),
      .state_wdata     (state_wdata),
      .state_grant     (state_grant),
      .state_ready     (state_ready)
  );

  // PORT
  kfs_table_formal_port #(
      .TABLE_ID(TABLE_SEARCH_CURVE),
      .BOUND   (ANSWER_BOUND)
  ) u_port (
      .clk      (clk),
      .rst_n    (rst_n),
      .table_req(table_req),
      .table_rsp(table_rsp)
  );

  // CURVE READS OF THE SEARCH
  // The walk keeps the alternate-cycle rule against its own reads and the
  // scan's, as the Transient search note asks. The scan is the unit's own
  // and must keep the rule by itself.
  logic first_cycle = 1'b1;
  logic scan_read;
  logic search_read;
  logic walk_read_q;
  logic scan_read_q;
  logic search_read_q;

  assign scan_read   = u_curve.scan_read;
  assign search_read = u_curve.search_read;

  always_ff @(posedge clk) begin
    first_cycle   <= 1'b0;
    walk_read_q   <= walk_curve_read;
    scan_read_q   <= scan_read;
    search_read_q <= search_read;
  end

  always_comb begin
    if (!first_cycle) begin
      assume (!(walk_curve_read && search_read_q));
      assume (!(scan_read && walk_read_q));
    end
    assume (!(walk_curve_read && scan_read));
  end

  always_comb begin
    if (rst_n && !first_cycle) begin
      scan_alternate : assert (!(scan_read && scan_read_q));
      search_alternate : assert (!(search_read && search_read_q));
    end
  end

endmodule
