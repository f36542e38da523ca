// Shared scheduling of the dedispersion walk: curve and value streams, delays and the port.
module kfs_dedisp_walk_frame
  import kfs_pkg::*;
#(
    parameter  int unsigned LOG2_POINTS  = LOG2_POINTS_DEFAULT,
    localparam int unsigned CURVE_WORD_W = LOG2_POINTS - 6,
    localparam int unsigned WORD_W       = LOG2_POINTS - 4,
    localparam int unsigned TRIAL_LANES  = 16,
    localparam int unsigned PRODUCT_W    = 28,
    localparam int unsigned RUNS_W       = 176
) (
    input logic clk,
    input logic rst_n,

    // RUN SETTINGS, stable from the verdict to the run end
    input logic [ 2:0] channel_log2,  // loaded c, 4 to 6
    input logic        decreasing,    // walk from o = V-1 downwards
    input logic [23:0] search_k0,
    input logic [15:0] search_dk,

    // GROUP HANDSHAKE
    input  logic        run_end,      // run_end mark, abandons the group
    input  logic        start,        // taken while busy is low
    input  logic [ 3:0] start_group,
    input  logic [11:0] start_time,   // t_in, saturating at 4,095
    input  logic        start_slot,   // value store slot, t_in mod 2
    output logic        busy,
    output logic        done,         // every write of the group has been granted

    // DELAY CURVE
    output logic                    walk_curve_read,
    output logic [CURVE_WORD_W-1:0] walk_curve_word,
    input  logic                    curve_walk_valid,  // data of the reads in order
    input  logic [            31:0] curve_walk_data,

    // OVERLAY PORT
    output kfs_overlay_req_t                      walk_port_request,
    input  logic                                  port_walk_grant,
    input  logic                                  port_walk_rdata_valid,
    input  logic             [OVERLAY_DATA_W-1:0] port_rdata,
    input  logic                                  port_walk_store_pending,

    // LANES
    output logic                                  advance,
    output logic                                  flush,
    output logic [TRIAL_LANES-1:0]                lane_load,
    output logic [           11:0]                group_time,
    output logic [            3:0][PRODUCT_W-1:0] coarse_s4,
    output logic [            3:0][PRODUCT_W-1:0] fine_s4,
    output logic                                  valid_s5,
    output logic [            7:0]                value_s6,
    output logic [TRIAL_LANES-1:0]                rmw_lane,
    output logic                                  rmw_read_grant,
    input  logic [TRIAL_LANES-1:0]                lane_leave,
    input  logic [TRIAL_LANES-1:0]                lane_cur_valid,
    input  logic [TRIAL_LANES-1:0]                lane_pending_valid,
    input  logic [TRIAL_LANES-1:0][   WORD_W-1:0] lane_pending_address,
    input  logic [TRIAL_LANES-1:0][   RUNS_W-1:0] lane_pending_runs,

    // CHECKER VIEW
    output logic channel_step,
    output logic rmw_write_grant
);

  // SIZES
  localparam int unsigned POINTS = 1 << LOG2_POINTS;
  localparam int unsigned REGION_START = POINTS / 256;
  localparam int unsigned CHANNEL_W = LOG2_POINTS - 5;  // steps_q counts to N/32
  localparam int unsigned FIELDS = 8;  // bins per word
  localparam int unsigned BIN_W = 25;
  localparam int unsigned SLOTS_PER_WORD = 25;  // values per value store word
  localparam int unsigned RUN_W = 20;  // a sample is below 2^20
  localparam int unsigned RMW_ENTRIES = 6;
  localparam int unsigned RMW_COUNT_W = 3;
  localparam int unsigned CURVE_DEPTH = 4;
  localparam int unsigned KIND_DEPTH = 8;
  localparam logic [PRODUCT_W-1:0] ROUND_HALF = PRODUCT_W'(1) << 15;

  if (RMW_ENTRIES >= 2 ** RMW_COUNT_W) begin : g_rmw_count_check
    $error("kfs_dedisp_walk_frame: RMW_COUNT_W too narrow");
  end

  function automatic int unsigned channels_at(int unsigned log2);
    return POINTS >> (log2 + 1);
  endfunction

  function automatic int unsigned value_words_at(int unsigned log2);
    return (channels_at(log2) + SLOTS_PER_WORD - 1) / SLOTS_PER_WORD;
  endfunction

  typedef struct packed {
    logic [FIELDS-1:0]            used;
    logic [FIELDS-1:0]            opening;
    logic [FIELDS-1:0][RUN_W-1:0] total;
  } runs_t;

  typedef struct packed {
    logic [WORD_W-1:0] address;
    runs_t             runs;
  } gather_t;

  if ($bits(runs_t) != RUNS_W) begin : g_runs_width_check
    $error("kfs_dedisp_walk_frame: RUNS_W does not match the run fields");
  end

  typedef enum logic [1:0] {
    KIND_VALUE,
    KIND_STATE,
    KIND_RMW
  } read_kind_e;

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_WALK,
    PHASE_FLUSH
  } phase_e;

  // RESET RELEASE
  // The block reset comes in late in the cycle and then fans out over the
  // whole frame, which failed the recovery check in layout. The frame's flops
  // take a copy that is released two cycles later from local flops. The frame
  // makes no request and takes no start in those cycles.
  logic frame_rst_n;

  kfs_rst_sync #(
      .STAGES(2)
  ) u_rst_release (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(frame_rst_n)
  );

  // RUN CONSTANTS PER C
  logic [  CHANNEL_W:0] channels;
  logic [CHANNEL_W-1:0] value_words;
  logic [          4:0] last_slot;  // (V-1) mod 25
  logic [   WORD_W-1:0] state_start;  // R_0 + 2Q

  always_comb begin
    case (channel_log2)
      3'd5: begin
        channels    = (CHANNEL_W + 1)'(channels_at(5));
        value_words = CHANNEL_W'(value_words_at(5));
        last_slot   = 5'((channels_at(5) - 1) % SLOTS_PER_WORD);
        state_start = WORD_W'(REGION_START + 2 * value_words_at(5));
      end
      3'd6: begin
        channels    = (CHANNEL_W + 1)'(channels_at(6));
        value_words = CHANNEL_W'(value_words_at(6));
        last_slot   = 5'((channels_at(6) - 1) % SLOTS_PER_WORD);
        state_start = WORD_W'(REGION_START + 2 * value_words_at(6));
      end
      default: begin
        channels    = (CHANNEL_W + 1)'(channels_at(4));
        value_words = CHANNEL_W'(value_words_at(4));
        last_slot   = 5'((channels_at(4) - 1) % SLOTS_PER_WORD);
        state_start = WORD_W'(REGION_START + 2 * value_words_at(4));
      end
    endcase
  end

  // GROUP CONTROL
  phase_e phase_q;
  logic [3:0] group_q;
  logic [11:0] time_q;
  logic slot_q;
  logic [CHANNEL_W:0] steps_q;
  logic [4:0] state_issued_q;
  logic [4:0] state_loaded_q;
  logic lanes_ready;
  logic start_take;
  logic group_flushed;
  logic group_drained;
  logic pipe_last;
  logic stream_more;
  logic [RMW_COUNT_W-1:0] rmw_count_q;

  assign group_flushed = lane_cur_valid == '0;
  assign group_drained = group_flushed && lane_pending_valid == '0 && rmw_count_q == '0;
  assign stream_more = steps_q != channels;

  // The group is done in the cycle after its last write grant, and a new
  // group may start in that cycle.
  assign done = phase_q == PHASE_FLUSH && group_drained;
  assign busy = phase_q != PHASE_IDLE && !done;
  assign start_take = start && !busy && !run_end;

  always_ff @(posedge clk or negedge frame_rst_n) begin
    if (!frame_rst_n) begin
      phase_q <= PHASE_IDLE;
    end else if (run_end) begin
      phase_q <= PHASE_IDLE;
    end else if (start_take) begin
      phase_q <= PHASE_WALK;
    end else if (done) begin
      phase_q <= PHASE_IDLE;
    end else if (phase_q == PHASE_WALK && pipe_last && advance) begin
      phase_q <= PHASE_FLUSH;
    end
  end

  always_ff @(posedge clk) begin
    if (start_take) begin
      group_q <= start_group;
      time_q  <= start_time;
      slot_q  <= start_slot;
    end
  end

  // GROUP SCALE
  // k_16g = k_0 + 16g.dk over two stages
  logic [17:0] scale_low_q;
  logic [17:0] scale_high_q;
  logic [24:0] group_scale_q;

  always_ff @(posedge clk) begin
    scale_low_q <= 18'(group_q[1:0]) * 18'(search_dk);
    scale_high_q <= 18'(group_q[3:2]) * 18'(search_dk);
    group_scale_q <= 25'(search_k0) + {3'b000, scale_low_q, 4'b0000}
                   + {1'b0, scale_high_q, 6'b000000};
  end

  // CURVE FETCH
  logic [CURVE_WORD_W:0] curve_issued_q;
  logic [2:0] curve_claimed_q;  // words in the FIFO or in flight
  logic curve_read_q;
  logic [31:0] curve_fifo_q[CURVE_DEPTH];
  logic [1:0] curve_write_q;
  logic [1:0] curve_read_ptr_q;
  logic [2:0] curve_count_q;
  logic curve_half_q;
  logic curve_pop;
  logic curve_push;
  logic [15:0] curve_entry;
  logic [CURVE_WORD_W:0] curve_words;

  assign curve_words = channels[CHANNEL_W:1];
  assign walk_curve_read = phase_q == PHASE_WALK && !run_end && !curve_read_q
                         && curve_issued_q != curve_words && curve_claimed_q != 3'(CURVE_DEPTH);
  assign walk_curve_word = decreasing ? CURVE_WORD_W'(curve_words - 1'b1 - curve_issued_q)
                                      : CURVE_WORD_W'(curve_issued_q);

  // Data that returns while no group walks belongs to an abandoned group.
  assign curve_push = curve_walk_valid && phase_q == PHASE_WALK;

  always_comb begin
    logic [31:0] word;
    word = curve_fifo_q[curve_read_ptr_q];
    curve_entry = (curve_half_q ^ decreasing) ? word[31:16] : word[15:0];
  end

  always_ff @(posedge clk or negedge frame_rst_n) begin
    if (!frame_rst_n) begin
      curve_issued_q   <= '0;
      curve_claimed_q  <= '0;
      curve_read_q     <= 1'b0;
      curve_write_q    <= '0;
      curve_read_ptr_q <= '0;
      curve_count_q    <= '0;
      curve_half_q     <= 1'b0;
    end else if (run_end || start_take) begin
      curve_issued_q   <= '0;
      curve_claimed_q  <= '0;
      curve_read_q     <= 1'b0;
      curve_write_q    <= '0;
      curve_read_ptr_q <= '0;
      curve_count_q    <= '0;
      curve_half_q     <= 1'b0;
    end else begin
      curve_read_q <= walk_curve_read;
      if (walk_curve_read) begin
        curve_issued_q <= curve_issued_q + 1'b1;
      end
      curve_claimed_q <= curve_claimed_q + 3'(walk_curve_read) - 3'(curve_pop);
      if (curve_push) begin
        curve_write_q <= curve_write_q + 1'b1;
      end
      if (curve_pop) begin
        curve_read_ptr_q <= curve_read_ptr_q + 1'b1;
      end
      curve_count_q <= curve_count_q + 3'(curve_push) - 3'(curve_pop);
      if (channel_step) begin
        curve_half_q <= ~curve_half_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (curve_push) begin
      curve_fifo_q[curve_write_q] <= curve_walk_data;
    end
  end

  // VALUE FETCH
  logic [CHANNEL_W-1:0] value_issued_q;
  logic [1:0] value_claimed_q;  // buffers filled or awaited
  logic [1:0] value_valid_q;
  logic value_fill_q;
  logic value_use_q;
  logic [4:0] value_slot_q;
  logic [SLOTS_PER_WORD-1:0][7:0] value_buffer_q[2];
  logic value_request;
  logic value_arrive;
  logic value_word_end;
  logic [CHANNEL_W-1:0] value_index;
  logic [7:0] value_entry;

  assign value_request = phase_q == PHASE_WALK && value_issued_q != value_words
                       && value_claimed_q != 2'd2 && !port_walk_store_pending;
  assign value_index = decreasing ? value_words - 1'b1 - value_issued_q : value_issued_q;
  assign value_entry = value_buffer_q[value_use_q][value_slot_q];
  assign value_word_end = decreasing ? value_slot_q == '0
                                     : value_slot_q == 5'(SLOTS_PER_WORD - 1) || steps_q == channels - 1'b1;

  // STREAM
  logic value_grant;
  logic state_grant;

  assign channel_step = phase_q == PHASE_WALK && lanes_ready && advance && stream_more
                      && curve_count_q != '0 && value_valid_q[value_use_q];
  assign curve_pop = channel_step && curve_half_q;

  always_ff @(posedge clk or negedge frame_rst_n) begin
    if (!frame_rst_n) begin
      value_issued_q  <= '0;
      value_claimed_q <= '0;
      value_valid_q   <= '0;
      value_fill_q    <= 1'b0;
      value_use_q     <= 1'b0;
      value_slot_q    <= '0;
      steps_q         <= '0;
    end else if (run_end || start_take) begin
      value_issued_q  <= '0;
      value_claimed_q <= '0;
      value_valid_q   <= '0;
      value_fill_q    <= 1'b0;
      value_use_q     <= 1'b0;
      value_slot_q    <= decreasing ? last_slot : '0;
      steps_q         <= '0;
    end else begin
      if (value_grant) begin
        value_issued_q <= value_issued_q + 1'b1;
      end
      value_claimed_q <= value_claimed_q + 2'(value_grant) - 2'(channel_step && value_word_end);
      if (value_arrive) begin
        value_valid_q[value_fill_q] <= 1'b1;
        value_fill_q <= ~value_fill_q;
      end
      if (channel_step) begin
        steps_q <= steps_q + 1'b1;
        if (value_word_end) begin
          value_valid_q[value_use_q] <= 1'b0;
          value_use_q <= ~value_use_q;
          value_slot_q <= decreasing ? 5'(SLOTS_PER_WORD - 1) : '0;
        end else begin
          value_slot_q <= decreasing ? value_slot_q - 1'b1 : value_slot_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (value_arrive) begin
      value_buffer_q[value_fill_q] <= port_rdata;
    end
  end

  // DELAY PIPELINE
  // delta(o,d) = (k_d.u + 2^15) / 2^16 with k_d.u = k_16g.u + l.(dk.u).
  // Admitted trials keep every delay below 2^12, so all sums are taken
  // modulo 2^28.
  logic s1_valid_q;
  logic s1_last_q;
  logic [15:0] s1_u_q;
  logic [7:0] s1_y_q;
  logic s2_valid_q;
  logic s2_last_q;
  logic [7:0] s2_y_q;
  logic [PRODUCT_W-1:0] s2_scale_low_q;
  logic [19:0] s2_scale_high_q;
  logic [23:0] s2_step_low_q;
  logic [19:0] s2_step_high_q;
  logic s3_valid_q;
  logic s3_last_q;
  logic [7:0] s3_y_q;
  logic [PRODUCT_W-1:0] s3_base_q;
  logic [PRODUCT_W-1:0] s3_step_q;
  logic s4_valid_q;
  logic s4_last_q;
  logic [7:0] s4_y_q;
  logic [3:0][PRODUCT_W-1:0] s4_coarse_q;  // base + 4i.(dk.u)
  logic [3:0][PRODUCT_W-1:0] s4_fine_q;  // i.(dk.u)
  logic s5_valid_q;
  logic s5_last_q;
  logic [7:0] s5_y_q;

  always_ff @(posedge clk or negedge frame_rst_n) begin
    if (!frame_rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else if (run_end) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else if (advance) begin
      s1_valid_q <= channel_step;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      s1_last_q <= steps_q == channels - 1'b1;
      s1_u_q <= curve_entry;
      s1_y_q <= value_entry;

      s2_last_q <= s1_last_q;
      s2_y_q <= s1_y_q;
      s2_scale_low_q <= PRODUCT_W'(group_scale_q) * PRODUCT_W'(s1_u_q[7:0]);
      s2_scale_high_q <= 20'(group_scale_q) * 20'(s1_u_q[15:8]);
      s2_step_low_q <= 24'(search_dk) * 24'(s1_u_q[7:0]);
      s2_step_high_q <= 20'(search_dk) * 20'(s1_u_q[15:8]);

      s3_last_q <= s2_last_q;
      s3_y_q <= s2_y_q;
      s3_base_q <= s2_scale_low_q + {s2_scale_high_q, 8'h00} + ROUND_HALF;
      s3_step_q <= {4'h0, s2_step_low_q} + {s2_step_high_q, 8'h00};

      s4_last_q <= s3_last_q;
      s4_y_q <= s3_y_q;
      s4_coarse_q[0] <= s3_base_q;
      s4_coarse_q[1] <= s3_base_q + {s3_step_q[PRODUCT_W-3:0], 2'b00};
      s4_coarse_q[2] <= s3_base_q + {s3_step_q[PRODUCT_W-4:0], 3'b000};
      s4_coarse_q[3] <= s3_base_q + {s3_step_q[PRODUCT_W-4:0], 3'b000}
                      + {s3_step_q[PRODUCT_W-3:0], 2'b00};
      s4_fine_q[0] <= '0;
      s4_fine_q[1] <= s3_step_q;
      s4_fine_q[2] <= {s3_step_q[PRODUCT_W-2:0], 1'b0};
      s4_fine_q[3] <= s3_step_q + {s3_step_q[PRODUCT_W-2:0], 1'b0};

      s5_last_q <= s4_last_q;
      s5_y_q <= s4_y_q;
    end
  end

  // LANE STREAM
  // Each lane forms its own delay from the coarse and fine sums of stage 4
  // and places the channel in its ring at stage 6.
  logic state_arrive;
  logic s6_valid_q;
  logic s6_last_q;
  logic [7:0] s6_y_q;

  always_ff @(posedge clk or negedge frame_rst_n) begin
    if (!frame_rst_n) begin
      s6_valid_q <= 1'b0;
    end else if (run_end) begin
      s6_valid_q <= 1'b0;
    end else if (advance) begin
      s6_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      s6_last_q <= s5_last_q;
      s6_y_q <= s5_y_q;
    end
  end

  always_comb begin
    for (int lane = 0; lane < TRIAL_LANES; lane++) begin
      lane_load[lane] = state_arrive && state_loaded_q[3:0] == 4'(lane);
    end
  end

  assign pipe_last  = s6_valid_q && s6_last_q;
  assign group_time = time_q;
  assign coarse_s4  = s4_coarse_q;
  assign fine_s4    = s4_fine_q;
  assign valid_s5   = s5_valid_q;
  assign value_s6   = s6_y_q;

  // RUN HANDOVER
  // The walk stalls when a lane must hand over a word while its pending word
  // still waits for its read.
  assign advance = (lane_leave & lane_pending_valid) == '0;
  assign flush   = phase_q == PHASE_FLUSH;

  // READ-MODIFY-WRITE QUEUE
  // An entry is claimed at the read grant and holds the gathered runs until
  // the word returns, then the new word until its write is granted. Six
  // entries cover the five cycles from a read grant to its write request, so
  // the queue never idles the port while pending words wait.
  logic [WORD_W-1:0] rmw_address_q[RMW_ENTRIES];
  logic [OVERLAY_DATA_W-1:0] rmw_data_q[RMW_ENTRIES];
  logic [RMW_ENTRIES-1:0] rmw_ready_q;
  logic [RMW_COUNT_W-1:0] rmw_claim_q;
  logic [RMW_COUNT_W-1:0] rmw_modify_q;
  logic [RMW_COUNT_W-1:0] rmw_write_q;
  logic rmw_arrive;
  logic rmw_write_ready;
  logic rmw_read_ready;
  gather_t rmw_selected;
  runs_t rmw_gathered;
  logic [OVERLAY_DATA_W-1:0] rmw_word;

  function automatic logic [RMW_COUNT_W-1:0] rmw_next(logic [RMW_COUNT_W-1:0] pointer);
    return (pointer == RMW_COUNT_W'(RMW_ENTRIES - 1)) ? '0 : pointer + 1'b1;
  endfunction

  // LANE SELECT
  // The lowest pending lane wins, and lane 0 stands in when none is pending.
  // The select is one-hot with an OR tree per bit, because a priority chain
  // over the 16 lanes missed the cycle from the lanes' flops to the request.
  logic [TRIAL_LANES-1:0] rmw_pending_below;
  logic [TRIAL_LANES-1:0] rmw_select;
  gather_t [TRIAL_LANES-1:0] rmw_offered;
  logic [TRIAL_LANES-1:0] rmw_column[$bits(gather_t)];

  for (genvar lane = 0; lane < TRIAL_LANES; lane++) begin : g_rmw_below
    if (lane == 0) begin : g_first
      assign rmw_pending_below[lane] = 1'b0;
    end else begin : g_rest
      assign rmw_pending_below[lane] = |lane_pending_valid[lane-1:0];
    end
  end

  assign rmw_lane   = lane_pending_valid & ~rmw_pending_below;
  assign rmw_select = rmw_lane | TRIAL_LANES'(lane_pending_valid == '0);

  always_comb begin
    for (int lane = 0; lane < TRIAL_LANES; lane++) begin
      rmw_offered[lane] = {lane_pending_address[lane], lane_pending_runs[lane]};
    end
    for (int field_bit = 0; field_bit < $bits(gather_t); field_bit++) begin
      for (int lane = 0; lane < TRIAL_LANES; lane++) begin
        rmw_column[field_bit][lane] = rmw_select[lane] & rmw_offered[lane][field_bit];
      end
    end
  end

  for (genvar field_bit = 0; field_bit < $bits(gather_t); field_bit++) begin : g_rmw_mux
    assign rmw_selected[field_bit] = |rmw_column[field_bit];
  end

  assign rmw_write_ready = rmw_count_q != '0 && rmw_ready_q[rmw_write_q];
  assign rmw_read_ready  = lane_pending_valid != '0 && rmw_count_q != RMW_COUNT_W'(RMW_ENTRIES);

  always_comb begin
    rmw_gathered = runs_t'(rmw_data_q[rmw_modify_q][$bits(runs_t)-1:0]);
    for (int field = 0; field < FIELDS; field++) begin
      logic [BIN_W-1:0] old_bin;
      logic [BIN_W-1:0] run;
      old_bin = port_rdata[field*BIN_W+:BIN_W];
      run = BIN_W'(rmw_gathered.total[field]);
      if (!rmw_gathered.used[field]) begin
        rmw_word[field*BIN_W+:BIN_W] = old_bin;
      end else if (rmw_gathered.opening[field]) begin
        rmw_word[field*BIN_W+:BIN_W] = run;
      end else begin
        rmw_word[field*BIN_W+:BIN_W] = old_bin + run;
      end
    end
  end

  always_ff @(posedge clk or negedge frame_rst_n) begin
    if (!frame_rst_n) begin
      rmw_ready_q  <= '0;
      rmw_claim_q  <= '0;
      rmw_modify_q <= '0;
      rmw_write_q  <= '0;
      rmw_count_q  <= '0;
    end else if (run_end) begin
      rmw_ready_q  <= '0;
      rmw_claim_q  <= '0;
      rmw_modify_q <= '0;
      rmw_write_q  <= '0;
      rmw_count_q  <= '0;
    end else begin
      if (rmw_read_grant) begin
        rmw_ready_q[rmw_claim_q] <= 1'b0;
        rmw_claim_q <= rmw_next(rmw_claim_q);
        rmw_count_q <= rmw_count_q + 1'b1;
      end
      if (rmw_arrive) begin
        rmw_ready_q[rmw_modify_q] <= 1'b1;
        rmw_modify_q <= rmw_next(rmw_modify_q);
      end
      if (rmw_write_grant) begin
        rmw_write_q <= rmw_next(rmw_write_q);
        rmw_count_q <= rmw_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rmw_read_grant) begin
      rmw_address_q[rmw_claim_q] <= rmw_selected.address;
      rmw_data_q[rmw_claim_q] <= OVERLAY_DATA_W'(rmw_selected.runs);
    end
    if (rmw_arrive) begin
      rmw_data_q[rmw_modify_q] <= rmw_word;
    end
  end

  // STATE READS
  logic state_request;

  assign state_request = phase_q == PHASE_WALK && state_issued_q != 5'(TRIAL_LANES);
  assign lanes_ready   = state_loaded_q == 5'(TRIAL_LANES);

  always_ff @(posedge clk or negedge frame_rst_n) begin
    if (!frame_rst_n) begin
      state_issued_q <= '0;
      state_loaded_q <= '0;
    end else if (run_end || start_take) begin
      state_issued_q <= '0;
      state_loaded_q <= '0;
    end else begin
      if (state_grant) begin
        state_issued_q <= state_issued_q + 1'b1;
      end
      if (state_arrive) begin
        state_loaded_q <= state_loaded_q + 1'b1;
      end
    end
  end

  // PORT REQUEST
  // Value reads go first, so that the stream does not wait on a word behind
  // the read-modify-writes.
  read_kind_e kind_fifo_q[KIND_DEPTH];
  logic [2:0] kind_write_q;
  logic [2:0] kind_read_q;
  read_kind_e arrive_kind;

  always_comb begin
    walk_port_request = '0;
    value_grant = 1'b0;
    state_grant = 1'b0;
    rmw_read_grant = 1'b0;
    rmw_write_grant = 1'b0;
    if (value_request) begin
      walk_port_request.valid = 1'b1;
      walk_port_request.address = OVERLAY_ADDR_W'(REGION_START) + OVERLAY_ADDR_W'(value_index)
                                + (slot_q ? OVERLAY_ADDR_W'(value_words) : '0);
      value_grant = port_walk_grant;
    end else if (rmw_write_ready) begin
      walk_port_request.valid = 1'b1;
      walk_port_request.write = 1'b1;
      walk_port_request.address = OVERLAY_ADDR_W'(rmw_address_q[rmw_write_q]);
      walk_port_request.wdata = rmw_data_q[rmw_write_q];
      rmw_write_grant = port_walk_grant;
    end else if (state_request) begin
      walk_port_request.valid = 1'b1;
      walk_port_request.address = OVERLAY_ADDR_W'(state_start)
                                + OVERLAY_ADDR_W'({group_q, state_issued_q[3:0], 1'b0});
      state_grant = port_walk_grant;
    end else if (rmw_read_ready) begin
      walk_port_request.valid = 1'b1;
      walk_port_request.address = OVERLAY_ADDR_W'(rmw_selected.address);
      rmw_read_grant = port_walk_grant;
    end
    if (run_end) begin
      walk_port_request.valid = 1'b0;
      value_grant = 1'b0;
      state_grant = 1'b0;
      rmw_read_grant = 1'b0;
      rmw_write_grant = 1'b0;
    end
  end

  // READ RETURN
  assign arrive_kind  = kind_fifo_q[kind_read_q];
  assign value_arrive = port_walk_rdata_valid && arrive_kind == KIND_VALUE;
  assign state_arrive = port_walk_rdata_valid && arrive_kind == KIND_STATE;
  assign rmw_arrive   = port_walk_rdata_valid && arrive_kind == KIND_RMW;

  always_ff @(posedge clk or negedge frame_rst_n) begin
    if (!frame_rst_n) begin
      kind_write_q <= '0;
      kind_read_q  <= '0;
    end else if (run_end) begin
      kind_write_q <= '0;
      kind_read_q  <= '0;
    end else begin
      if (value_grant || state_grant || rmw_read_grant) begin
        kind_write_q <= kind_write_q + 1'b1;
      end
      if (port_walk_rdata_valid) begin
        kind_read_q <= kind_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (value_grant) begin
      kind_fifo_q[kind_write_q] <= KIND_VALUE;
    end else if (state_grant) begin
      kind_fifo_q[kind_write_q] <= KIND_STATE;
    end else if (rmw_read_grant) begin
      kind_fifo_q[kind_write_q] <= KIND_RMW;
    end
  end

endmodule
