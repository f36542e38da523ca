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

  // DUMP SOURCE
  // A dump beat leaves three cycles after its release beat. It must belong to
  // an integration whose first pass was seen in this run, so a fresh
  // integration is never dumped, and record beat n must carry beat n of the
  // blocks 0 to 15 in turn.
  localparam int unsigned PASS_BEAT_W = log2_block_cycles(LOG2_POINTS);
  localparam int unsigned DUMP_DELAY = 3;

  typedef struct packed {
    logic                           dump;
    logic [LOG2_CHANNEL_BLOCKS-1:0] block;
    logic [PASS_BEAT_W-1:0]         beat;
  } dump_source_t;

  logic pass_dump_q;
  logic pass_dump;
  logic [PASS_BEAT_W-1:0] pass_beat_q;
  dump_source_t source;
  dump_source_t source_q[1:DUMP_DELAY];

  assign pass_dump = pass_first ? release_s1.integ_first & counting_q[block] : pass_dump_q;
  assign source = '{
          dump: release_s1.valid & pass_dump,
          block: block,
          beat: release_s1.pass_start ? '0 : pass_beat_q + 1'b1
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_dump_q <= 1'b0;
      pass_beat_q <= '0;
      for (int s = 1; s <= DUMP_DELAY; s++) begin
        source_q[s] <= '0;
      end
    end else begin
      if (release_s1.valid) begin
        pass_dump_q <= pass_dump;
        pass_beat_q <= source.beat;
      end
      source_q[1] <= source;
      for (int s = 2; s <= DUMP_DELAY; s++) begin
        source_q[s] <= source_q[s-1];
      end
    end
  end

  // LOST RECORD
  // The record of integration k is complete once block 15 has taken its last
  // pass, and its dump begins with block 0's first pass of integration k + 1.
  // A run that ends in between must send exactly one refused start beat, in
  // the cycle where the abort of an open record would leave.
  localparam logic [RECORD_LENGTH_W-1:0] RecordLength =
      RECORD_LENGTH_W'(HEADER_BYTES + RECORD_BEATS * DUMP_W / 8);

  int unsigned started_q;  // integrations begun by block 0 in this run
  int unsigned completed_q;  // integrations completed by block 15 in this run
  logic run_end;
  logic block_complete;
  logic record_lost;
  logic [DUMP_DELAY:1] lost_q;

  assign run_end = release_s1.restart | release_s1.stop;
  assign block_complete = release_s1.valid & release_s1.pass_end & (block == '1) & counting_q[block]
                        & (passes_q[block] * 32'(release_s1.sk_m) == 32'(release_s1.integ_length));
  assign record_lost = run_end & (completed_q != 0) & (started_q <= completed_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q   <= 0;
      completed_q <= 0;
      lost_q      <= '0;
    end else begin
      if (run_end) begin
        started_q   <= 0;
        completed_q <= 0;
      end else begin
        if (pass_first && release_s1.integ_first && block == '0) begin
          started_q <= started_q + 1;
        end
        if (block_complete) begin
          completed_q <= completed_q + 1;
        end
      end
      lost_q <= {lost_q[DUMP_DELAY-1:1], record_lost};
    end
  end

  a_lost_record :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lost_q[DUMP_DELAY]
                   |-> dma_ctrl.valid & dma_ctrl.record_start & dma_ctrl.abort & !dma_ctrl.record_end
                       & dma_ctrl.length == RecordLength)
  else $error("complete record lost without its refused start beat");

  // RECORD STREAM
  logic open_q;
  int unsigned beats_q;
  int unsigned record_beat;

  assign record_beat = dma_ctrl.record_start ? 0 : beats_q;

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

  assert property (@(posedge clk) disable iff (!rst_n)
                   dma_ctrl.abort
                   |-> (open_q & !dma_ctrl.valid)
                       | (lost_q[DUMP_DELAY] & !open_q & dma_ctrl.valid & dma_ctrl.record_start))
  else $error("abort without an open record or a lost record");

  assert property (@(posedge clk) disable iff (!rst_n)
                   dma_ctrl.valid & dma_ctrl.record_end
                   |-> (dma_ctrl.record_start ? 1 : beats_q + 1) == RECORD_BEATS)
  else $error("record of the wrong length");

  a_dump_started :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dma_ctrl.valid & !dma_ctrl.abort |-> source_q[DUMP_DELAY].dump)
  else $error("dump of a fresh integration of block %0d", source_q[DUMP_DELAY].block);

  a_dump_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dma_ctrl.valid & !dma_ctrl.abort
                   |-> record_beat == 32'({source_q[DUMP_DELAY].block, source_q[DUMP_DELAY].beat}))
  else $error("record beat %0d from block %0d", record_beat, source_q[DUMP_DELAY].block);

endmodule
