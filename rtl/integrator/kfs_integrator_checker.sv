// Assertions on the integrator's release passes and record stream.
module kfs_integrator_checker
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT
) (
    // A checker watches a few fields of each bus
    /* verilator lint_off UNUSEDSIGNAL */
    input logic             clk,
    // Assertions use the reset in disable iff as well as in their counters
    /* verilator lint_off SYNCASYNCNET */
    input logic             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input kfs_release_t     release_s1,
    input kfs_record_ctrl_t dma_ctrl
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned RECORD_BEATS = CHANNEL_BLOCKS << log2_block_cycles(LOG2_POINTS);

  // COUNT INVARIANT
  // Each integration must take exactly L/M release passes before the next
  // one opens, so every channel integrates L - M.(flagged + blanked) spectra.
  int unsigned passes_q[CHANNEL_BLOCKS];
  logic [CHANNEL_BLOCKS-1:0] counting_q;
  logic pass_first;
  logic [LOG2_CHANNEL_BLOCKS-1:0] block;

  assign pass_first = release_s1.valid & release_s1.pass_start;
  assign block = release_s1.block;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counting_q <= '0;
    end else if (release_s1.restart || release_s1.stop) begin
      counting_q <= '0;
    end else if (pass_first) begin
      if (release_s1.integ_first) begin
        counting_q[block] <= 1'b1;
        passes_q[block]   <= 1;
      end else begin
        passes_q[block] <= passes_q[block] + 1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   pass_first & release_s1.integ_first & counting_q[block]
                   |-> passes_q[block] * 32'(release_s1.sk_m) == 32'(release_s1.integ_length))
  else $error("integration of block %0d closed after %0d SK blocks", block, passes_q[block]);

  assert property (@(posedge clk) disable iff (!rst_n)
                   pass_first & ~release_s1.integ_first |-> counting_q[block])
  else $error("release pass continues no integration");

  assert property (@(posedge clk) disable iff (!rst_n)
                   pass_first & ~release_s1.fresh & release_s1.integ_first |-> counting_q[block])
  else $error("dump of an integration that never started");

  // RECORD STREAM
  logic open_q;
  int unsigned beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= 1'b0;
      beats_q <= 0;
    end else if (dma_ctrl.abort) begin
      open_q <= 1'b0;
    end else if (dma_ctrl.valid) begin
      open_q  <= ~dma_ctrl.record_end;
      beats_q <= dma_ctrl.record_start ? 1 : beats_q + 1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) dma_ctrl.valid |-> open_q | dma_ctrl.record_start)
  else $error("record beat outside a record");

  assert property (@(posedge clk) disable iff (!rst_n) dma_ctrl.valid & dma_ctrl.record_start |-> !open_q)
  else $error("record started while another is open");

  assert property (@(posedge clk) disable iff (!rst_n) dma_ctrl.abort |-> open_q & !dma_ctrl.valid)
  else $error("abort without an open record");

  assert property (@(posedge clk) disable iff (!rst_n)
                   dma_ctrl.valid & dma_ctrl.record_end
                   |-> (dma_ctrl.record_start ? 1 : beats_q + 1) == RECORD_BEATS)
  else $error("record of the wrong length");

endmodule
