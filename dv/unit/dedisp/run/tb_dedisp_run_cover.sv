// Cover points of the search run control that only the dedisp_run unit test reaches.
module tb_dedisp_run_cover (
    input logic clk,
    input logic rst_n,
    input logic restart_mark,
    input logic run_end_mark,
    input logic close_mark,
    input logic value_beat,
    input logic broken_end,         // the run_end mark is of a broken frame
    input logic admission_open,     // search on, no verdict yet, since the restart mark
    input logic admission_writing,  // admitted, word A writes of the admission not all granted
    input logic read_in_flight,     // a granted read has not returned its data
    input logic sample_active,      // the checker's view of a time sample in its walk
    input logic time_held           // t_in of the time sample held at 65,535 past record 65,535
);

  logic sample_active_q;
  logic sample_ended_q;
  logic [15:0] since_sample_q;
  logic [3:0] since_restart_q;  // cycles from the restart mark, saturating

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_active_q <= 1'b0;
      sample_ended_q  <= 1'b0;
      since_sample_q  <= '0;
      since_restart_q <= '1;
    end else begin
      sample_active_q <= sample_active;
      if (sample_active_q && !sample_active) begin
        sample_ended_q <= 1'b1;
        since_sample_q <= '0;
      end else if (close_mark || run_end_mark) begin
        sample_ended_q <= 1'b0;
      end else if (since_sample_q != '1) begin
        since_sample_q <= since_sample_q + 1'b1;
      end
      if (restart_mark) begin
        since_restart_q <= '0;
      end else if (since_restart_q != '1) begin
        since_restart_q <= since_restart_q + 1'b1;
      end
    end
  end

  // Run end in the admission
  search_run_end_before_verdict :
  cover property (@(posedge clk) disable iff (!rst_n) run_end_mark && !restart_mark && admission_open);

  search_run_end_after_verdict :
  cover property (@(posedge clk) disable iff (!rst_n)
      run_end_mark && !restart_mark && admission_writing);

  // Reads in flight at a run end
  search_run_end_read_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) run_end_mark && !restart_mark && read_in_flight);

  search_commit_read_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) run_end_mark && restart_mark && read_in_flight);

  search_broken_frame_in_walk :
  cover property (@(posedge clk) disable iff (!rst_n) run_end_mark && broken_end && sample_active);

  // Beats from the restart mark to eleven cycles after it belong to the old run
  search_old_beats_after_restart :
  cover property (@(posedge clk) disable iff (!rst_n)
      value_beat && (restart_mark || since_restart_q < 4'd11));

  search_time_sample_held :
  cover property (@(posedge clk) disable iff (!rst_n) time_held);

  // Walk end against the close mark of the following record
  search_walk_near_deadline :
  cover property (@(posedge clk) disable iff (!rst_n)
      close_mark && sample_ended_q && since_sample_q < 16'd64);

  search_walk_at_deadline :
  cover property (@(posedge clk) disable iff (!rst_n) close_mark && sample_active_q && !sample_active);

endmodule
