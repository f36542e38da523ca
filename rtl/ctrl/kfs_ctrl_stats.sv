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

  // COUNTERS
  // A clear keeps the increment of its own cycle, so no event is lost.
  for (genvar i = 0; i < COUNTERS; i++) begin : g_counter
    logic [32:0] sum;

    assign sum = {1'b0, count[i]} + {{(33 - INCREMENT_W) {1'b0}}, increment[i]};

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
