// Reset synchronizer, asynchronous assertion and synchronous release.
module kfs_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,      // asynchronous, active low
    output logic rst_sync_n  // released STAGES cycles after rst_n rises
);

  // The chain is the one place where the asynchronous reset meets the data
  // input of a flop, which is the purpose of the module.
  /* verilator lint_off SYNCASYNCNET */
  logic [STAGES-1:0] chain_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_q <= '0;
    end else begin
      chain_q <= {chain_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_n = chain_q[STAGES-1];

endmodule
