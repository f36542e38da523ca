// Block schedule with one phase counter set per channel block.
module kfs_sk_schedule
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT,
    localparam int unsigned BEAT_W = LOG2_POINTS - LOG2_LANES,
    localparam int unsigned PASS_BEAT_W = log2_block_cycles(LOG2_POINTS)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  kfs_cfg_t                    cfg,           // SK and integration fields only
    /* verilator lint_on UNUSEDSIGNAL */
    input  kfs_frame_t                  frame_s1,
    input  logic           [BEAT_W-1:0] beat_s1,
    output kfs_sk_ctrl_t                ctrl_s2,
    output kfs_sk_params_t              params_s2,
    output logic                        pass_push_s2,
    output kfs_sk_pass_t                pass_s2
);

  localparam int unsigned LEAD_W = INTEG_LENGTH_W - LOG2_CHANNEL_BLOCKS;

  typedef struct packed {
    logic               open;               // an SK block is in progress
    logic               release_due;        // an SK block ended at the previous spectrum
    logic               fresh;              // current integration is the first of the run
    logic               ended_integ_first;  // ended block opened its integration
    logic               ended_fresh;        // ended block belongs to the first integration
    logic [7:0]         sk_pos;
    logic [15:0]        integ_pos;
    logic               acc_blank;
    kfs_release_stats_t acc;
  } block_state_t;

  localparam block_state_t BlockStateInit = '{
      open: 1'b0,
      release_due: 1'b0,
      fresh: 1'b1,
      ended_integ_first: 1'b0,
      ended_fresh: 1'b0,
      sk_pos: '0,
      integ_pos: '0,
      acc_blank: 1'b0,
      acc: '0
  };

  // BEAT POSITION
  logic [LOG2_CHANNEL_BLOCKS-1:0] block;
  logic [PASS_BEAT_W-1:0] pass_beat;
  logic pass_start;
  logic pass_end;

  assign block = beat_s1[BEAT_W-1-:LOG2_CHANNEL_BLOCKS];
  assign pass_beat = beat_s1[PASS_BEAT_W-1:0];
  assign pass_start = (pass_beat == '0);
  assign pass_end = (pass_beat == '1);

  // RESTART AND STOP
  logic valid_prev_q;
  logic running_q;
  kfs_sk_params_t params_q;
  kfs_sk_params_t params_cfg;
  // Thresholds and shift pass through params_q to the datapath
  /* verilator lint_off UNUSEDSIGNAL */
  kfs_sk_params_t params;
  /* verilator lint_on UNUSEDSIGNAL */
  logic restart;
  logic stop;
  logic running;

  assign params_cfg = '{
          config_count: frame_s1.tag.config_count,
          sk_m: cfg.sk_m,
          s2_shift: cfg.sk_s2_shift,
          t_lo: cfg.sk_t_lo,
          t_hi: cfg.sk_t_hi,
          integ_length: cfg.integ_length
      };

  assign restart = frame_s1.valid & frame_s1.frame_start
                 & (~valid_prev_q | ~running_q | (frame_s1.tag.config_count != params_q.config_count));
  assign stop = valid_prev_q & running_q & ~frame_s1.valid;
  assign running = frame_s1.valid & (running_q | restart);
  assign params = restart ? params_cfg : params_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_prev_q <= 1'b0;
      running_q    <= 1'b0;
    end else begin
      valid_prev_q <= frame_s1.valid;
      running_q    <= running;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      params_q <= '0;
    end else if (restart) begin
      params_q <= params_cfg;
    end
  end

  // LEAD-IN
  // One shared counter enables block c+1 every L/16 spectra, which avoids a
  // multiply of c by L/16 at the restart.
  logic [LEAD_W-1:0] lead_count_q;
  logic [LOG2_CHANNEL_BLOCKS-1:0] lead_block_q;
  logic [CHANNEL_BLOCKS-1:0] active_q;
  logic [LEAD_W-1:0] lead_last;

  assign lead_last = LEAD_W'((params.integ_length >> LOG2_CHANNEL_BLOCKS) - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_count_q <= '0;
      lead_block_q <= '0;
      active_q     <= '0;
    end else if (restart) begin
      lead_count_q <= '0;
      lead_block_q <= '0;
      active_q     <= CHANNEL_BLOCKS'(1);
    end else if (running && frame_s1.frame_start && lead_block_q != '1) begin
      if (lead_count_q == lead_last) begin
        lead_count_q <= '0;
        lead_block_q <= lead_block_q + 1'b1;
        active_q[lead_block_q+1'b1] <= 1'b1;
      end else begin
        lead_count_q <= lead_count_q + 1'b1;
      end
    end
  end

  // STATUS OF THE PREVIOUS SPECTRUM
  logic               diode_current_q;
  logic               diode_prev_q;
  kfs_status_t        status_prev_q;
  kfs_tag_t           block0_tag_q;
  kfs_release_stats_t stats_prev;
  logic               taint_prev;

  always_ff @(posedge clk) begin
    if (frame_s1.valid && frame_s1.frame_start) begin
      diode_current_q <= frame_s1.tag.diode_on;
    end
    if (frame_s1.valid && frame_s1.frame_end) begin
      status_prev_q <= frame_s1.status;
      diode_prev_q  <= diode_current_q;
    end
  end

  assign stats_prev = '{
          diode_on_spectra: SK_COUNT_W'(diode_prev_q),
          overflow_spectra: SK_COUNT_W'(status_prev_q.fft_overflow),
          saturation_count: 24'(status_prev_q.saturation_count),
          zero_filled: status_prev_q.zero_filled,
          diode_transition: status_prev_q.diode_transition,
          fft_overflow: status_prev_q.fft_overflow,
          saturation: (status_prev_q.saturation_count != '0)
      };
  assign taint_prev = status_prev_q.zero_filled | status_prev_q.diode_transition;

  // PHASE COUNTERS
  block_state_t state_q[CHANNEL_BLOCKS];
  block_state_t state;
  block_state_t state_next;
  kfs_release_stats_t stats_complete;
  logic blank_complete;
  logic block_active;
  logic sk_last;
  logic integ_last;
  logic pass_update;

  assign state = restart ? BlockStateInit : state_q[block];
  assign block_active = (block == '0) | active_q[block];
  assign pass_update = running & pass_start & block_active;
  assign sk_last = ({1'b0, state.sk_pos} == params.sk_m - 1'b1);
  assign integ_last = ({1'b0, state.integ_pos} == params.integ_length - 1'b1);

  // Status of the previous spectrum joins the open block
  always_comb begin
    stats_complete = state.acc;
    blank_complete = state.acc_blank;
    if (state.open) begin
      stats_complete.diode_on_spectra = state.acc.diode_on_spectra + stats_prev.diode_on_spectra;
      stats_complete.overflow_spectra = state.acc.overflow_spectra + stats_prev.overflow_spectra;
      stats_complete.saturation_count = state.acc.saturation_count + stats_prev.saturation_count;
      stats_complete.zero_filled = state.acc.zero_filled | stats_prev.zero_filled;
      stats_complete.diode_transition = state.acc.diode_transition | stats_prev.diode_transition;
      stats_complete.fft_overflow = state.acc.fft_overflow | stats_prev.fft_overflow;
      stats_complete.saturation = state.acc.saturation | stats_prev.saturation;
      blank_complete = state.acc_blank | taint_prev;
    end
  end

  always_comb begin
    state_next = state;
    state_next.open = 1'b1;
    state_next.release_due = sk_last;
    state_next.sk_pos = sk_last ? '0 : state.sk_pos + 1'b1;
    state_next.integ_pos = integ_last ? '0 : state.integ_pos + 1'b1;
    state_next.fresh = state.fresh & ~integ_last;
    state_next.ended_integ_first = ({1'b0, state.integ_pos} < {8'd0, params.sk_m});
    state_next.ended_fresh = state.fresh;
    if (state.sk_pos == '0) begin
      state_next.acc = '0;
      state_next.acc_blank = 1'b0;
    end else begin
      state_next.acc = stats_complete;
      state_next.acc_blank = blank_complete;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < CHANNEL_BLOCKS; i++) begin
        state_q[i] <= BlockStateInit;
      end
    end else begin
      if (restart) begin
        for (int i = 0; i < CHANNEL_BLOCKS; i++) begin
          state_q[i] <= BlockStateInit;
        end
      end
      if (pass_update) begin
        state_q[block] <= state_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pass_update && block == '0 && state.sk_pos == '0) begin
      block0_tag_q <= frame_s1.tag;
    end
  end

  // MASK VALID
  logic [CHANNEL_BLOCKS-1:0] mask_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_valid_q <= '0;
    end else if (restart) begin
      mask_valid_q <= '0;
    end else if (pass_update && state.release_due) begin
      mask_valid_q[block] <= 1'b1;
    end
  end

  // BEAT CONTROL
  kfs_sk_ctrl_t ctrl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= '0;
    end else begin
      ctrl_q.valid       <= running;
      ctrl_q.frame_start <= frame_s1.frame_start;
      ctrl_q.frame_end   <= frame_s1.frame_end;
      ctrl_q.beat_odd    <= beat_s1[0];
      ctrl_q.pass_start  <= pass_start;
      ctrl_q.pass_end    <= pass_end;
      ctrl_q.block       <= block;
      ctrl_q.restart     <= restart;
      ctrl_q.stop        <= stop;
      if (running && pass_start) begin
        ctrl_q.active <= block_active;
        ctrl_q.sk_first <= block_active & (state.sk_pos == '0);
        ctrl_q.release_pass <= block_active & state.release_due;
        ctrl_q.blanked <= block_active & state.release_due & blank_complete;
        ctrl_q.mask_valid <= ~restart & (mask_valid_q[block] | (block_active & state.release_due));
      end
    end
  end

  // RELEASE PASS QUEUE ENTRY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_push_s2 <= 1'b0;
    end else begin
      pass_push_s2 <= pass_update & state.release_due;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_update && state.release_due) begin
      pass_s2.integ_first  <= state.ended_integ_first;
      pass_s2.fresh        <= state.ended_fresh;
      pass_s2.blanked      <= blank_complete;
      pass_s2.sk_m         <= params.sk_m;
      pass_s2.integ_length <= params.integ_length;
      pass_s2.first_tag    <= block0_tag_q;
      pass_s2.stats        <= stats_complete;
    end
  end

  assign ctrl_s2   = ctrl_q;
  assign params_s2 = params_q;

endmodule
