// Candidate selection of the transient search: best trial per time sample, merge and push.
module kfs_dedisp_select
  import kfs_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic              [               7:0] hold,                 // H_c as loaded
    input  logic              [               7:0] time_sum_m1,          // S - 1 as loaded
    input  logic                                   record_end,           // first_spectrum is valid
    input  logic              [    SPECTRUM_W-1:0] first_spectrum,
    input  logic                                   merge,                // close mark of a record
    input  logic                                   run_end,              // run_end mark
    input  logic                                   boxcar_select_valid,
    input  logic                                   boxcar_select_pass,
    input  logic              [SEARCH_TRIAL_W-1:0] boxcar_select_trial,
    input  logic              [SEARCH_WIDTH_W-1:0] boxcar_select_width,
    input  logic              [SEARCH_SCORE_W-1:0] boxcar_select_score,
    input  logic              [SEARCH_SIGMA_W-1:0] boxcar_select_sigma,
    input  logic              [              11:0] boxcar_select_delay,
    output logic                                   select_boxcar_ready,
    output logic                                   select_queue_push,
    output kfs_search_entry_t                      select_queue_entry,
    output logic                                   select_busy
);

  localparam int unsigned LAG_W = 13;  // D + 2^k - 1
  localparam int unsigned SCORE_HALF_W = 16;
  localparam int unsigned SIGMA_HALF_W = 14;
  localparam int unsigned PART_W = SCORE_HALF_W + SIGMA_HALF_W;
  localparam int unsigned COLUMN_W = PART_W;  // the products are compared as two 30-bit columns
  localparam int unsigned SPECTRUM_HALF_W = SPECTRUM_W / 2;
  localparam int unsigned SETTLE = 4;  // cycles of the spectrum pipeline

  typedef struct packed {
    logic [SEARCH_TRIAL_W-1:0] trial;
    logic [SEARCH_WIDTH_W-1:0] width;
    logic [SEARCH_SCORE_W-1:0] score;
    logic [SEARCH_SIGMA_W-1:0] sigma;
    logic [LAG_W-1:0]          lag;
  } candidate_t;

  typedef enum logic [1:0] {
    PHASE_AGAINST_BEST,
    PHASE_AGAINST_HELD,
    PHASE_WAIT,
    PHASE_UPDATE
  } phase_e;

  // RECORD SPECTRUM
  logic [SPECTRUM_W-1:0] spectrum_q;  // F of the time sample being searched

  always_ff @(posedge clk) begin
    if (record_end) begin
      spectrum_q <= first_spectrum;
    end
  end

  // INPUT
  // Results that did not pass are taken and dropped.
  logic in_valid_q;
  candidate_t in_q;
  logic in_take;
  logic in_free;
  phase_e phase_q;

  assign in_free = in_valid_q & (phase_q == PHASE_UPDATE);
  assign select_boxcar_ready = ~in_valid_q | in_free;
  assign in_take = boxcar_select_valid & select_boxcar_ready & boxcar_select_pass & ~run_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      phase_q    <= PHASE_AGAINST_BEST;
    end else if (run_end) begin
      in_valid_q <= 1'b0;
      phase_q    <= PHASE_AGAINST_BEST;
    end else begin
      if (in_take) begin
        in_valid_q <= 1'b1;
      end else if (in_free) begin
        in_valid_q <= 1'b0;
      end
      if (in_valid_q) begin
        phase_q <= phase_e'(phase_q + 1'b1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_take) begin
      in_q.trial <= boxcar_select_trial;
      in_q.width <= boxcar_select_width;
      in_q.score <= boxcar_select_score;
      in_q.sigma <= boxcar_select_sigma;
      in_q.lag   <= LAG_W'(boxcar_select_delay) + (LAG_W'(1) << boxcar_select_width) - 1'b1;
    end
  end

  // CROSS PRODUCTS
  // A is better than B when s_A.sigma_B > s_B.sigma_A. Both 60-bit products
  // are formed from four 16 x 14 partials and compared as two 30-bit columns,
  // so no add is wider than 32 bits. The new result is compared with the best
  // of the time sample and, one cycle later, with the held candidate.
  logic best_valid_q;
  candidate_t best_q;
  logic held_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the held lag is replaced by its spectrum
  candidate_t held_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SPECTRUM_W-1:0] held_spectrum_q;
  logic [SEARCH_MERGED_W-1:0] held_merged_q;
  logic [7:0] held_quiet_q;
  logic held_beaten_q;  // some result of the time sample is better than the held candidate

  logic issue;
  logic against_held;
  logic [SEARCH_SIGMA_W-1:0] other_sigma;
  logic [SEARCH_SCORE_W-1:0] other_score;

  logic [1:0] cmp_valid_q[1:3];
  logic [3:0][PART_W-1:0] left_parts_c1;
  logic [3:0][PART_W-1:0] right_parts_c1;

  assign issue = in_valid_q & (phase_q == PHASE_AGAINST_BEST || phase_q == PHASE_AGAINST_HELD);
  assign against_held = phase_q == PHASE_AGAINST_HELD;
  assign other_sigma = against_held ? held_q.sigma : best_q.sigma;
  assign other_score = against_held ? held_q.score : best_q.score;

  function automatic logic [3:0][PART_W-1:0] partials(logic [SEARCH_SCORE_W-1:0] score,
                                                      logic [SEARCH_SIGMA_W-1:0] sigma);
    logic [3:0][PART_W-1:0] parts;
    parts[0] = PART_W'(score[SCORE_HALF_W-1:0]) * PART_W'(sigma[SIGMA_HALF_W-1:0]);
    parts[1] = PART_W'(score[SCORE_HALF_W-1:0]) * PART_W'(sigma[SEARCH_SIGMA_W-1:SIGMA_HALF_W]);
    parts[2] = PART_W'(score[SEARCH_SCORE_W-1:SCORE_HALF_W]) * PART_W'(sigma[SIGMA_HALF_W-1:0]);
    parts[3] = PART_W'(score[SEARCH_SCORE_W-1:SCORE_HALF_W])
             * PART_W'(sigma[SEARCH_SIGMA_W-1:SIGMA_HALF_W]);
    return parts;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 1; s <= 3; s++) begin
        cmp_valid_q[s] <= '0;
      end
    end else if (run_end) begin
      for (int s = 1; s <= 3; s++) begin
        cmp_valid_q[s] <= '0;
      end
    end else begin
      cmp_valid_q[1] <= {issue & against_held, issue & ~against_held};
      cmp_valid_q[2] <= cmp_valid_q[1];
      cmp_valid_q[3] <= cmp_valid_q[2];
    end
  end

  always_ff @(posedge clk) begin
    left_parts_c1  <= partials(in_q.score, other_sigma);
    right_parts_c1 <= partials(other_score, in_q.sigma);
  end

  // Low column is bits [29:0] with its carry, high column bits [59:30]. Each
  // column takes its own bits of the partials.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [COLUMN_W+1:0] low_column(logic [3:0][PART_W-1:0] parts);
    return (COLUMN_W + 2)'(parts[0]) + ((COLUMN_W + 2)'(parts[1][SCORE_HALF_W-1:0]) << SIGMA_HALF_W)
         + ((COLUMN_W + 2)'(parts[2][SIGMA_HALF_W-1:0]) << SCORE_HALF_W);
  endfunction

  function automatic logic [COLUMN_W:0] high_column(logic [3:0][PART_W-1:0] parts);
    return (COLUMN_W + 1)'(parts[3]) + (COLUMN_W + 1)'(parts[1][PART_W-1:SCORE_HALF_W])
         + (COLUMN_W + 1)'(parts[2][PART_W-1:SIGMA_HALF_W]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [COLUMN_W+1:0] left_low_c2;
  logic [COLUMN_W+1:0] right_low_c2;
  logic [  COLUMN_W:0] left_high_c2;
  logic [  COLUMN_W:0] right_high_c2;

  always_ff @(posedge clk) begin
    left_low_c2   <= low_column(left_parts_c1);
    right_low_c2  <= low_column(right_parts_c1);
    left_high_c2  <= high_column(left_parts_c1);
    right_high_c2 <= high_column(right_parts_c1);
  end

  logic [COLUMN_W:0] left_high_c3;
  logic [COLUMN_W:0] right_high_c3;
  logic low_greater_c3;
  logic better;

  always_ff @(posedge clk) begin
    left_high_c3   <= left_high_c2 + (COLUMN_W + 1)'(left_low_c2[COLUMN_W+1:COLUMN_W]);
    right_high_c3  <= right_high_c2 + (COLUMN_W + 1)'(right_low_c2[COLUMN_W+1:COLUMN_W]);
    low_greater_c3 <= left_low_c2[COLUMN_W-1:0] > right_low_c2[COLUMN_W-1:0];
  end

  assign better = (left_high_c3 > right_high_c3) | ((left_high_c3 == right_high_c3) & low_greater_c3);

  // BEST OF THE TIME SAMPLE
  // Results come in increasing trial, and only a better one replaces the
  // best, so ties keep the lower trial. A result with sigma = 0 and s > 0
  // beats any with sigma > 0 through the same products.
  logic best_take;
  logic [$clog2(SETTLE+1)-1:0] settle_q;

  assign best_take = cmp_valid_q[3][0] & (~best_valid_q | better);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_valid_q  <= 1'b0;
      held_beaten_q <= 1'b0;
      settle_q      <= '0;
    end else if (run_end || merge) begin
      best_valid_q  <= 1'b0;
      held_beaten_q <= 1'b0;
      settle_q      <= '0;
    end else begin
      if (best_take) begin
        best_valid_q <= 1'b1;
      end
      if (cmp_valid_q[3][1] && better) begin
        held_beaten_q <= 1'b1;
      end
      if (best_take) begin
        settle_q <= ($clog2(SETTLE + 1))'(SETTLE);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (best_take) begin
      best_q <= in_q;
    end
  end

  // SPECTRUM OF THE BEST
  // F - S.(D + 2^k - 1) modulo 2^48, recomputed every cycle from the best's
  // lag. It settles within SETTLE cycles of a change, well before the merge.
  logic [15:0] lag_low_sp1;
  logic [15:0] lag_high_sp1;
  logic [21:0] lag_spectra_sp2;
  logic [SPECTRUM_HALF_W:0] spectrum_low_sp3;
  logic [SPECTRUM_HALF_W-1:0] spectrum_high_sp3;
  logic [SPECTRUM_HALF_W-1:0] spectrum_low_sp4;
  logic [SPECTRUM_HALF_W-1:0] spectrum_high_sp4;
  logic [8:0] time_sum;

  assign time_sum = 9'(time_sum_m1) + 1'b1;

  always_ff @(posedge clk) begin
    lag_low_sp1 <= 16'(time_sum) * 16'(best_q.lag[6:0]);
    lag_high_sp1 <= 16'(time_sum) * 16'(best_q.lag[LAG_W-1:7]);
    lag_spectra_sp2 <= 22'(lag_low_sp1) + (22'(lag_high_sp1) << 7);
    spectrum_low_sp3 <= (SPECTRUM_HALF_W + 1)'(spectrum_q[SPECTRUM_HALF_W-1:0])
                      - (SPECTRUM_HALF_W + 1)'(lag_spectra_sp2);
    spectrum_high_sp3 <= spectrum_q[SPECTRUM_W-1:SPECTRUM_HALF_W];
    spectrum_low_sp4 <= spectrum_low_sp3[SPECTRUM_HALF_W-1:0];
    spectrum_high_sp4 <= spectrum_high_sp3 - SPECTRUM_HALF_W'(spectrum_low_sp3[SPECTRUM_HALF_W]);
  end

  // MERGE AND PUSH
  // A merge is taken in the cycle of its close mark unless a run end or a
  // push comes first. Each decode is one step of the merge.
  logic push_q;
  logic merge_take;
  logic merge_open;  // no H, P becomes H
  logic merge_replace;  // P is better and replaces H
  logic merge_worse;  // P is not better and is only counted
  logic merge_quiet;  // H and no P
  logic merge_held;  // H is held after the merge
  logic quiet_end;
  logic [SEARCH_MERGED_W-1:0] merged_next;
  logic [7:0] quiet_next;

  assign merge_take    = merge & ~run_end & ~push_q;
  assign merge_open    = merge_take & ~held_valid_q & best_valid_q;
  assign merge_replace = merge_take & held_valid_q & best_valid_q & held_beaten_q;
  assign merge_worse   = merge_take & held_valid_q & best_valid_q & ~held_beaten_q;
  assign merge_quiet   = merge_take & held_valid_q & ~best_valid_q;
  assign merge_held    = merge_open | merge_replace | merge_worse | merge_quiet;

  always_comb begin
    if (merge_open) begin
      merged_next = SEARCH_MERGED_W'(1);
    end else if ((merge_replace || merge_worse) && held_merged_q != '1) begin
      merged_next = held_merged_q + 1'b1;
    end else begin
      merged_next = held_merged_q;
    end
    quiet_next = (merge_open || merge_replace) ? '0 : held_quiet_q + 1'b1;
    quiet_end  = merge_held && quiet_next == hold;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q  <= 1'b0;
      held_merged_q <= '0;
      held_quiet_q  <= '0;
      push_q        <= 1'b0;
    end else if (push_q) begin
      held_valid_q <= 1'b0;
      push_q       <= 1'b0;
    end else if (run_end) begin
      push_q <= held_valid_q;
    end else if (merge) begin
      if (merge_held) begin
        held_valid_q  <= 1'b1;
        held_merged_q <= merged_next;
        held_quiet_q  <= quiet_next;
      end
      push_q <= quiet_end;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_open || merge_replace) begin
      held_q          <= best_q;
      held_spectrum_q <= {spectrum_high_sp4, spectrum_low_sp4};
    end
  end

  assign select_queue_push = push_q;

  always_comb begin
    select_queue_entry          = '0;
    select_queue_entry.spectrum = held_spectrum_q;
    select_queue_entry.trial    = held_q.trial;
    select_queue_entry.merged   = held_merged_q;
    select_queue_entry.score    = held_q.score;
    select_queue_entry.sigma    = held_q.sigma;
    select_queue_entry.width    = held_q.width;
  end

  assign select_busy = in_valid_q | (cmp_valid_q[1] != '0) | (cmp_valid_q[2] != '0)
                     | (cmp_valid_q[3] != '0) | (settle_q != '0);

endmodule
