// Assertions on the reorder buffer banking and the frame stream.
module kfs_separate_checker
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT,
    localparam int unsigned PHASE_W = LOG2_POINTS - LOG2_LANES,
    localparam int unsigned BANK_ADDR_W = LOG2_POINTS - 3
) (
    input logic                                           clk,
    input logic                                           rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the frame marks are checked
    input kfs_frame_t                                     fft_separate_frame,
    input kfs_frame_t                                     separate_stokes_frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                           read_run_q,
    input logic       [PHASE_W-1:0]                       phase_q,
    input logic                                           s1_read,
    input logic       [        1:0][3:0]                  bank_read_en,
    input logic                                           s1_write,
    input logic                                           s2_write,
    input logic       [        1:0][3:0][            1:0] read_bank,
    input logic       [        1:0][3:0][            1:0] write_bank,
    input logic       [        1:0][3:0][BANK_ADDR_W-1:0] bank_read_addr,
    input logic       [        1:0][3:0][BANK_ADDR_W-1:0] s2_write_addr
);

  // The checker samples the asynchronous reset as a disable condition.
  /* verilator lint_off SYNCASYNCNET */

  function automatic logic covers_all_banks(logic [3:0][1:0] bank);
    logic [3:0] seen;
    seen = '0;
    for (int j = 0; j < 4; j++) begin
      seen[bank[j]] = 1'b1;
    end
    return &seen;
  endfunction

  // BANK CONFLICTS
  for (genvar h = 0; h < 2; h++) begin : g_half
    a_read_banks_distinct :
    assert property (@(posedge clk) disable iff (!rst_n) s1_read |-> covers_all_banks(
        read_bank[h]
    ));

    a_write_banks_distinct :
    assert property (@(posedge clk) disable iff (!rst_n) s1_write |-> covers_all_banks(
        write_bank[h]
    ));

    for (genvar b = 0; b < 4; b++) begin : g_bank
      a_no_read_write_same_word :
      assert property (@(posedge clk) disable iff (!rst_n)
          (bank_read_en[h][b] && s2_write) |-> (bank_read_addr[h][b] != s2_write_addr[h][b]));
    end
  end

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

endmodule
