// Saturating 32-bit statistics counters with a common clear.
module kfs_ctrl_stats #(
    parameter int unsigned COUNTERS    = 14,
    parameter int unsigned INCREMENT_W = 5
) (
    input logic clk,
    input logic rst_n,

    input  logic                                 clear,
    input  logic [COUNTERS-1:0][INCREMENT_W-1:0] increment,
    output logic [COUNTERS-1:0][           31:0] count
);

  localparam int unsigned LOW_W = 8;

  // COUNTERS
  // A clear keeps the increment of its own cycle, so no event is lost.
  // The sum is split in carry-select form, so a late event only meets the
  // low byte adder and a select, and the high increment starts at the flops.
  for (genvar i = 0; i < COUNTERS; i++) begin : g_counter
    logic [   LOW_W:0] low_sum;
    logic [31-LOW_W:0] high_next;
    logic [      32:0] sum;

    assign low_sum = {1'b0, count[i][LOW_W-1:0]} + {{(LOW_W + 1 - INCREMENT_W) {1'b0}}, increment[i]};
    assign high_next = count[i][31:LOW_W] + 1'b1;
    assign sum[LOW_W-1:0] = low_sum[LOW_W-1:0];
    assign sum[31:LOW_W] = low_sum[LOW_W] ? high_next : count[i][31:LOW_W];
    assign sum[32] = low_sum[LOW_W] & (&count[i][31:LOW_W]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count[i] <= '0;
      end else if (clear) begin
        count[i] <= {{(32 - INCREMENT_W) {1'b0}}, increment[i]};
      end else if (increment[i] != '0) begin
        count[i] <= sum[32] ? 32'hFFFF_FFFF : sum[31:0];
      end
    end
  end

endmodule
