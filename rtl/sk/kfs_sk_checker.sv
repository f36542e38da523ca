// Assertions on the SK schedule, release queue and RAM ports.
module kfs_sk_checker
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT
) (
    // A checker watches a few fields of each bus
    /* verilator lint_off UNUSEDSIGNAL */
    input logic         clk,
    // Assertions use the reset in disable iff as well as in their counters
    /* verilator lint_off SYNCASYNCNET */
    input logic         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input kfs_frame_t   frame_s1,
    input kfs_sk_ctrl_t ctrl_s2,
    input logic         pass_push_s2,
    input logic         queue_pop,
    input logic         sum_read,
    input kfs_sk_ctrl_t ctrl_s5,
    input kfs_sk_ctrl_t ctrl_s13
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned PASS_BEATS = 1 << log2_block_cycles(LOG2_POINTS);
  localparam int unsigned QUEUE_DEPTH = 4;

  // SPECTRUM ORDER PER CHANNEL BLOCK
  // Every active block pass must carry the spectrum after the one its block
  // saw last within the run.
  logic [SPECTRUM_W-1:0] spectrum_q;
  logic [SPECTRUM_W-1:0] last_q[CHANNEL_BLOCKS];
  logic [CHANNEL_BLOCKS-1:0] seen_q;
  logic [LOG2_CHANNEL_BLOCKS-1:0] next_block_q;
  logic order_error;
  logic block_error;

  always_ff @(posedge clk) begin
    if (frame_s1.valid && frame_s1.frame_start) begin
      spectrum_q <= frame_s1.tag.spectrum;
    end
  end

  // A restart beat begins a new order, so it is never compared with the old run
  assign order_error = ctrl_s2.valid & ctrl_s2.pass_start & ctrl_s2.active & ~ctrl_s2.restart
                     & seen_q[ctrl_s2.block] & (spectrum_q != last_q[ctrl_s2.block] + 1'b1);
  assign block_error = ctrl_s2.valid & ctrl_s2.pass_start & (ctrl_s2.block != next_block_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
      next_block_q <= '0;
    end else begin
      if (ctrl_s2.restart || ctrl_s2.stop) begin
        seen_q <= '0;
      end
      if (ctrl_s2.valid && ctrl_s2.frame_start) begin
        next_block_q <= '0;
      end
      if (ctrl_s2.valid && ctrl_s2.pass_start) begin
        next_block_q <= ctrl_s2.block + 1'b1;
        if (ctrl_s2.active) begin
          seen_q[ctrl_s2.block] <= 1'b1;
          last_q[ctrl_s2.block] <= spectrum_q;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !order_error)
  else $error("spectrum out of order in a channel block");

  assert property (@(posedge clk) disable iff (!rst_n) !block_error)
  else $error("channel block pass out of order");

  assert property (@(posedge clk) disable iff (!rst_n)
                   ctrl_s2.valid & ctrl_s2.restart |-> ctrl_s2.frame_start & ctrl_s2.active)
  else $error("restart away from a frame start");

  // PASS LENGTH
  int unsigned pass_beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_beats_q <= 0;
    end else if (ctrl_s2.valid) begin
      pass_beats_q <= ctrl_s2.pass_start ? 1 : pass_beats_q + 1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   ctrl_s2.valid & ctrl_s2.pass_end |-> (ctrl_s2.pass_start ? 1 : pass_beats_q + 1)
                   == PASS_BEATS)
  else $error("pass of the wrong length");

  // RELEASE QUEUE
  int unsigned queue_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= 0;
    end else begin
      queue_count_q <= queue_count_q + (pass_push_s2 ? 1 : 0) - (queue_pop ? 1 : 0);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) queue_count_q <= QUEUE_DEPTH)
  else $error("release pass queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_count_q != 0)
  else $error("release pass queue underflow");

  // A release beat always has its pass description queued
  assert property (@(posedge clk) disable iff (!rst_n)
                   ctrl_s13.valid & ctrl_s13.release_pass |-> queue_count_q != 0)
  else $error("release beat without a queued pass");

  // RELEASE PASSES
  // A release pass runs from its pass_start to its pass_end on consecutive
  // beats of one block, and the release passes of one frame rise in block
  // order.
  logic release_beat;
  logic release_open_q;
  logic release_seen_q;  // a release pass began earlier in this frame
  logic [LOG2_CHANNEL_BLOCKS-1:0] release_block_q;
  int unsigned release_beats_q;

  assign release_beat = ctrl_s13.valid & ctrl_s13.release_pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_open_q  <= 1'b0;
      release_seen_q  <= 1'b0;
      release_block_q <= '0;
      release_beats_q <= 0;
    end else begin
      release_open_q <= release_beat & ~ctrl_s13.pass_end;
      if (ctrl_s13.valid && ctrl_s13.frame_start) begin
        release_seen_q <= release_beat;
      end else if (release_beat) begin
        release_seen_q <= 1'b1;
      end
      if (release_beat) begin
        release_block_q <= ctrl_s13.block;
        release_beats_q <= ctrl_s13.pass_start ? 1 : release_beats_q + 1;
      end
    end
  end

  a_release_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
                   release_open_q
                   |-> release_beat & !ctrl_s13.pass_start & (ctrl_s13.block == release_block_q))
  else $error("release pass of block %0d cut or overlapped", release_block_q);

  a_release_start :
  assert property (@(posedge clk) disable iff (!rst_n)
                   release_beat & !release_open_q |-> ctrl_s13.pass_start)
  else $error("release beat without its pass start");

  a_release_length :
  assert property (@(posedge clk) disable iff (!rst_n)
                   release_beat & ctrl_s13.pass_end
                   |-> (ctrl_s13.pass_start ? 1 : release_beats_q + 1) == PASS_BEATS)
  else $error("release pass of the wrong length");

  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   release_beat & ctrl_s13.pass_start & !ctrl_s13.frame_start & release_seen_q
                   |-> ctrl_s13.block > release_block_q)
  else $error("release pass of block %0d after block %0d", ctrl_s13.block, release_block_q);

  // RAM PORT
  // A read meets a pending write only right after a quick restart.
  int unsigned since_restart_q;
  logic run_start;

  assign run_start = frame_s1.valid & frame_s1.frame_start & ~ctrl_s2.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_restart_q <= 0;
    end else if (run_start) begin
      since_restart_q <= 0;
    end else if (since_restart_q < 1000) begin
      since_restart_q <= since_restart_q + 1;
    end
  end

  // The sum write sits one stage after the bound ctrl_s5, and the read one
  // stage before frame_s1, so both are checked a cycle late against run_start
  kfs_sk_ctrl_t ctrl_s6_q;
  /* verilator lint_off UNUSEDSIGNAL */  // only the write fields are checked
  kfs_sk_ctrl_t ctrl_write_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sum_read_q;

  always_ff @(posedge clk) begin
    ctrl_s6_q <= ctrl_s5;
    ctrl_write_q <= ctrl_s6_q;
    sum_read_q <= sum_read;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   sum_read_q & ctrl_write_q.valid & ctrl_write_q.beat_odd & ctrl_write_q.active |-> run_start | (since_restart_q < 16))
  else $error("SK RAM read and write meet within a run");

  // The mask write sits one stage after the bound ctrl_s13 and is checked a
  // cycle late in the same way
  kfs_sk_ctrl_t ctrl_s14_q;
  /* verilator lint_off UNUSEDSIGNAL */  // only the write fields are checked
  kfs_sk_ctrl_t mask_write_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    ctrl_s14_q   <= ctrl_s13;
    mask_write_q <= ctrl_s14_q;
  end

  a_mask_port :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sum_read_q & mask_write_q.valid & mask_write_q.beat_odd & mask_write_q.release_pass
                   |-> run_start | (since_restart_q < 16))
  else $error("mask RAM read and write meet within a run");

endmodule
