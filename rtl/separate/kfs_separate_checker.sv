// Assertions on the reorder buffer banks, the forwarded word and the frame stream.
module kfs_separate_checker
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT,
    localparam int unsigned PHASE_W = LOG2_POINTS - LOG2_LANES,
    localparam int unsigned BANK_SELECT_W = 5,
    localparam int unsigned BANKS = 1 << BANK_SELECT_W,
    localparam int unsigned SLOT_W = LOG2_POINTS - 1,
    localparam int unsigned READ_LATENCY = RAM_READ_LATENCY
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the frame marks are checked
    input kfs_frame_t fft_separate_frame,
    input kfs_frame_t separate_stokes_frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic separate_busy
);

  // INTERNAL VIEW
  // The unit only connects its submodules, so the checker reads their signals
  // by path.
  logic [PHASE_W-1:0] phase_q;
  logic read_run_q;
  logic read_s1;
  logic start_s1;
  logic write_s1;
  logic write_end_s1;
  logic write_s2;
  /* verilator lint_off UNUSEDSIGNAL */  // only the returned start is checked
  logic [READ_LATENCY-1:0][2:0] issued_control_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0][3:0] lane_read_s1;
  logic [1:0][3:0][SLOT_W-1:0] read_slot;
  logic [1:0][3:0][SLOT_W-1:0] write_slot_s2;
  logic [1:0][BANKS-1:0] bank_read;
  logic [1:0][BANKS-1:0] bank_write;

  assign phase_q = kfs_separate.u_frame.phase_q;
  assign read_run_q = kfs_separate.u_frame.read_run_q;
  assign read_s1 = kfs_separate.u_frame.read_s1;
  assign start_s1 = kfs_separate.u_frame.start_s1;
  assign write_s1 = kfs_separate.u_frame.write_s1;
  assign write_end_s1 = kfs_separate.u_frame.write_end_s1;
  assign write_s2 = kfs_separate.u_frame.write_s2;
  assign issued_control_q = kfs_separate.u_frame.issued_control_q;
  assign lane_read_s1 = {kfs_separate.u_high.lane_read_s1, kfs_separate.u_low.lane_read_s1};
  assign read_slot = {kfs_separate.u_high.read_slot, kfs_separate.u_low.read_slot};
  assign write_slot_s2 = {kfs_separate.u_high.write_slot_s2, kfs_separate.u_low.write_slot_s2};
  assign bank_read = {kfs_separate.u_high.bank_read, kfs_separate.u_low.bank_read};
  assign bank_write = {kfs_separate.u_high.bank_write, kfs_separate.u_low.bank_write};

  // The checker samples the asynchronous reset as a disable condition.
  /* verilator lint_off SYNCASYNCNET */

  function automatic logic lanes_apart(logic [3:0] enable, logic [3:0][BANK_SELECT_W-1:0] bank);
    for (int j = 0; j < 4; j++) begin
      for (int k = j + 1; k < 4; k++) begin
        if (enable[j] && enable[k] && bank[j] == bank[k]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // BANK ACCESSES
  for (genvar h = 0; h < 2; h++) begin : g_half
    logic [3:0][BANK_SELECT_W-1:0] read_bank;
    logic [3:0][BANK_SELECT_W-1:0] write_bank;

    for (genvar j = 0; j < 4; j++) begin : g_lane
      assign read_bank[j]  = read_slot[h][j][SLOT_W-1-:BANK_SELECT_W];
      assign write_bank[j] = write_slot_s2[h][j][SLOT_W-1-:BANK_SELECT_W];
    end

    a_reads_on_distinct_banks :
    assert property (@(posedge clk) disable iff (!rst_n) lanes_apart(lane_read_s1[h], read_bank));

    a_writes_on_distinct_banks :
    assert property (@(posedge clk) disable iff (!rst_n) lanes_apart({4{write_s2}}, write_bank));

    a_every_lane_reaches_its_bank :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        bank_read[h]
    ) == $countones(
        lane_read_s1[h]
    ) && $countones(
        bank_write[h]
    ) == (write_s2 ? 4 : 0));

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      a_one_access_per_bank :
      assert property (@(posedge clk) disable iff (!rst_n) !(bank_read[h][b] && bank_write[h][b]));
    end
  end

  // FORWARDED WORD
  // Only the first high-half read of a frame is skipped, and it is exactly the
  // slot that the last write of the previous frame fills in the same cycle.
  a_skip_only_at_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_s1 |-> (lane_read_s1 == (start_s1 ? 8'b1110_1111 : 8'hff)));

  a_skipped_slot_is_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      (read_s1 && start_s1) |-> (write_s2 && read_slot[1][0] == write_slot_s2[1][3]));

  // The forward register holds one word from the last write of a frame until
  // that frame's first read returns. It must never be reloaded while full.
  localparam int unsigned AGE_W = READ_LATENCY + 2;

  logic             forward_full_q;
  logic [AGE_W-1:0] forward_age_q;
  logic             forward_load;
  logic             forward_use;

  assign forward_load = write_s1 && write_end_s1;
  assign forward_use  = issued_control_q[READ_LATENCY-1][1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_full_q <= 1'b0;
      forward_age_q  <= '0;
    end else begin
      if (forward_load) begin
        forward_full_q <= 1'b1;
        forward_age_q  <= '0;
      end else if (forward_use) begin
        forward_full_q <= 1'b0;
      end else if (forward_full_q) begin
        forward_age_q <= forward_age_q + 1'b1;
      end
    end
  end

  a_forward_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n) forward_load |-> !forward_full_q);

  a_forward_used_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) forward_use |-> forward_full_q);

  a_forward_age_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      forward_full_q |-> (forward_age_q <= AGE_W'(READ_LATENCY)));

  // FRAME STREAM
  // A run must not start while the previous run's last frame is still read.
  a_no_start_during_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fft_separate_frame.valid && fft_separate_frame.frame_start && read_run_q)
      |-> (phase_q == '0));

  a_output_start_after_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      (separate_stokes_frame.valid && separate_stokes_frame.frame_end)
      |=> (!separate_stokes_frame.valid || separate_stokes_frame.frame_start));

  a_input_start_after_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!fft_separate_frame.valid ##1 fft_separate_frame.valid)
      |-> fft_separate_frame.frame_start);

  /* verilator lint_on SYNCASYNCNET */

  // BUSY
  // The chain reads idle without separate_busy between a frame's last input
  // beat and its first output beat.
  a_busy_after_input :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_separate_frame.valid && fft_separate_frame.frame_end |=> separate_busy);

  a_busy_at_output_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      separate_stokes_frame.valid && separate_stokes_frame.frame_start |-> separate_busy);

endmodule
