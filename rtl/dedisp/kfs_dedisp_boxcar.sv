// Boxcar step of the transient search: state and history reads, scores, baseline and spread.
module kfs_dedisp_boxcar
  import kfs_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic             [               3:0] widths,               // W as loaded
    input  logic             [               3:0] shift,                // a
    input  logic             [              15:0] threshold,            // T_reg, 8 fraction bits
    input  logic             [OVERLAY_ADDR_W-1:0] state_base,           // word A of trial 0
    input  logic                                  run_end,              // run_end mark
    input  logic                                  walk_boxcar_start,    // walk writes granted
    input  logic             [               3:0] walk_boxcar_group,
    input  logic             [              15:0] walk_boxcar_time,     // t_in, saturating
    output logic                                  boxcar_walk_ready,
    output kfs_overlay_req_t                      boxcar_port_req,
    input  kfs_overlay_rsp_t                      port_boxcar_rsp,
    output logic                                  boxcar_select_valid,
    output logic                                  boxcar_select_pass,
    output logic             [SEARCH_TRIAL_W-1:0] boxcar_select_trial,
    output logic             [SEARCH_WIDTH_W-1:0] boxcar_select_width,
    output logic             [SEARCH_SCORE_W-1:0] boxcar_select_score,
    output logic             [SEARCH_SIGMA_W-1:0] boxcar_select_sigma,
    output logic             [              11:0] boxcar_select_delay,  // D of the trial
    input  logic                                  select_boxcar_ready,
    output logic                                  boxcar_busy
);

  // SIZES
  localparam int unsigned SLOTS = 4;  // trials between their state read and state write
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned TAGS = 8;  // reads in flight
  localparam int unsigned TAG_W = $clog2(TAGS);
  localparam int unsigned LANES_W = 4;  // 16 trials a group
  localparam int unsigned WIDTHS_MAX = 8;
  localparam int unsigned K_W = SEARCH_WIDTH_W;
  localparam int unsigned SERIES_W = 20;  // x and h_k
  localparam int unsigned BIN_W = 25;
  localparam int unsigned RUNNING_W = 168;  // R_1 to R_7 in word B
  localparam int unsigned SUM_W = SERIES_W + WIDTHS_MAX - 1;
  localparam int unsigned POINTER_W = 13;
  localparam int unsigned RING_WORDS_W = 10;
  localparam int unsigned DELAY_W = 12;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned MOMENT_W = SEARCH_SIGMA_W;  // mu and sigma, 8 fraction bits
  localparam int unsigned TIME_W = 13;  // t_in saturates above the largest span
  localparam int unsigned HALF_W = 14;  // multiplier split
  localparam int unsigned PART_W = HALF_W + 16;
  localparam int unsigned THRESHOLD_W = 36;  // T_reg.sigma / 2^8
  localparam logic [COUNT_W-1:0] CountMax = '1;

  typedef enum logic [1:0] {
    READ_STATE,
    READ_RUNNING,
    READ_BIN
  } read_kind_e;

  // Word A bits [131:0]
  typedef struct packed {
    logic [MOMENT_W-1:0]       sigma;
    logic [MOMENT_W-1:0]       mu;
    logic [COUNT_W-1:0]        count;
    logic [DELAY_W-1:0]        delay_min;   // m
    logic [DELAY_W-1:0]        delay;       // D
    logic [POINTER_W-1:0]      pointer;
    logic [RING_WORDS_W-1:0]   ring_words;
    logic [OVERLAY_ADDR_W-1:0] base;
  } state_t;

  typedef struct packed {
    read_kind_e        kind;
    logic [SLOT_W-1:0] slot;
    logic [K_W-1:0]    k;
    logic [2:0]        field;  // bin within the word
    logic              last;   // last bin of the trial
  } tag_t;

  function automatic int unsigned running_low(int unsigned k);
    return SERIES_W * (k - 1) + (k - 1) * k / 2;
  endfunction

  function automatic logic [15:0] score_scale(logic [K_W-1:0] k);
    unique case (k)
      3'd0: return 16'd32768;
      3'd1: return 16'd23170;
      3'd2: return 16'd16384;
      3'd3: return 16'd11585;
      3'd4: return 16'd8192;
      3'd5: return 16'd5793;
      3'd6: return 16'd4096;
      default: return 16'd2896;
    endcase
  endfunction

  function automatic logic [4:0] log2_floor(logic [COUNT_W:0] value);
    logic [4:0] position;
    position = '0;
    for (int i = 0; i <= COUNT_W; i++) begin
      if (value[i]) begin
        position = 5'(i);
      end
    end
    return position;
  endfunction

  function automatic logic [SLOT_W-1:0] slot_next(logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // SETTINGS
  logic [3:0] widths_used;
  logic [K_W-1:0] k_last;
  logic [COUNT_W:0] warm_count;  // 2^a + 2^(W-1)

  assign widths_used = (widths == '0) ? 4'd1 : (widths > 4'd8) ? 4'd8 : widths;
  assign k_last = K_W'(widths_used - 1'b1);
  assign warm_count = ((COUNT_W + 1)'(1) << shift) + ((COUNT_W + 1)'(1) << k_last);

  // GROUPS
  logic group_active_q;
  logic [3:0] group_q;
  logic [LANES_W-1:0] lane_q;
  logic [TIME_W-1:0] group_time_q;
  logic pending_valid_q;
  logic [3:0] pending_group_q;
  logic [TIME_W-1:0] pending_time_q;
  logic [TIME_W-1:0] start_time;
  logic start_accept;
  logic fetch_load;
  logic fetch_last;

  assign start_time = (walk_boxcar_time >= 16'(1 << (TIME_W - 1)))
                    ? TIME_W'(1 << (TIME_W - 1)) : TIME_W'(walk_boxcar_time);
  assign start_accept = walk_boxcar_start & ~pending_valid_q & ~run_end;
  assign boxcar_walk_ready = ~pending_valid_q;
  assign fetch_last = fetch_load & (lane_q == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_active_q  <= 1'b0;
      group_q         <= '0;
      lane_q          <= '0;
      group_time_q    <= '0;
      pending_valid_q <= 1'b0;
      pending_group_q <= '0;
      pending_time_q  <= '0;
    end else if (run_end) begin
      group_active_q  <= 1'b0;
      pending_valid_q <= 1'b0;
    end else if (group_active_q && !fetch_last) begin
      if (fetch_load) begin
        lane_q <= lane_q + 1'b1;
      end
      if (start_accept) begin
        pending_valid_q <= 1'b1;
        pending_group_q <= walk_boxcar_group;
        pending_time_q  <= start_time;
      end
    end else if (pending_valid_q) begin
      group_active_q  <= 1'b1;
      group_q         <= pending_group_q;
      group_time_q    <= pending_time_q;
      lane_q          <= '0;
      pending_valid_q <= 1'b0;
    end else begin
      group_active_q <= start_accept;
      group_q        <= walk_boxcar_group;
      group_time_q   <= start_time;
      lane_q         <= '0;
    end
  end

  // SLOT CONTROL
  logic [SLOTS-1:0] slot_valid_q;
  logic [SLOTS-1:0] slot_decoded_q;
  logic [SLOTS-1:0] slot_streamed_q;  // bins loaded or none needed
  logic [SLOTS-1:0] slot_done_q;
  logic [SLOT_W-1:0] head_q;
  logic [SLOT_W-1:0] tail_q;
  logic [SLOT_W-1:0] stream_q;  // next slot whose bins are read
  logic [SLOT_W:0] slot_count_q;
  logic [K_W-1:0] bin_k_q;
  logic [1:0] head_phase_q;  // writes loaded for the head slot
  logic head_taken_q;  // head result accepted by the selection
  logic running_pending_q;  // word B read follows the word A read
  logic [SLOT_W-1:0] running_slot_q;

  // SLOT DATA
  state_t slot_state_q[SLOTS];
  logic [SUM_W-1:0] slot_running_q[SLOTS][1:WIDTHS_MAX-1];  // R_k
  logic [OVERLAY_ADDR_W-1:0] slot_address_q[SLOTS];  // word A
  logic [SEARCH_TRIAL_W-1:0] slot_trial_q[SLOTS];
  logic [TIME_W-1:0] slot_time_q[SLOTS];
  logic [POINTER_W-1:0] slot_start_q[SLOTS];  // bin of x_d[t]
  logic [SLOTS-1:0] slot_completes_q;
  logic [MOMENT_W-1:0] slot_mu_next_q[SLOTS];
  logic [MOMENT_W-1:0] slot_sigma_next_q[SLOTS];
  logic [SEARCH_SCORE_W-1:0] slot_score_q[SLOTS];
  logic [K_W-1:0] slot_width_q[SLOTS];
  logic [SLOTS-1:0] slot_pass_q;

  // TAG QUEUE
  tag_t tag_q[TAGS];
  logic [TAG_W-1:0] tag_head_q;
  logic [TAG_W-1:0] tag_tail_q;
  logic [TAG_W:0] tag_count_q;
  logic tag_push;
  logic tag_pop;

  // REQUEST REGISTER
  // The request leaves from flops and is held until granted. The run_end mark
  // withdraws it in its own cycle.
  logic req_valid_q;
  logic req_write_q;
  logic [OVERLAY_ADDR_W-1:0] req_address_q;
  logic [OVERLAY_DATA_W-1:0] req_wdata_q;
  tag_t req_tag_q;
  logic load;
  logic granted;
  logic read_room;

  assign granted = req_valid_q & port_boxcar_rsp.grant;
  assign load = ~req_valid_q | granted;
  assign read_room = (tag_count_q + (TAG_W + 1)'(granted && !req_write_q)) <= (TAG_W + 1)'(TAGS - 2);

  assign boxcar_port_req.valid = req_valid_q & ~run_end;
  assign boxcar_port_req.write = req_write_q;
  assign boxcar_port_req.address = req_address_q;
  assign boxcar_port_req.wdata = req_wdata_q;

  // CANDIDATES
  state_t head_state;
  logic head_completes;
  logic write_ready;
  logic write_running;
  logic fetch_ready;
  logic bin_ready;
  logic stream_skip;
  logic stream_open;
  logic [OVERLAY_ADDR_W-1:0] fetch_address;
  logic [OVERLAY_DATA_W-1:0] state_word;
  logic [OVERLAY_DATA_W-1:0] running_word;
  logic signed [POINTER_W+1:0] bin_step;
  logic signed [POINTER_W+1:0] bin_offset;
  logic signed [POINTER_W+1:0] bin_wrapped;
  logic [POINTER_W-1:0] bin_index;
  logic [OVERLAY_ADDR_W-1:0] bin_address;
  logic [OVERLAY_ADDR_W-1:0] stream_base;
  logic [RING_WORDS_W-1:0] stream_ring_words;

  assign head_state = slot_state_q[head_q];
  assign head_completes = slot_completes_q[head_q];
  assign write_ready = slot_valid_q[head_q] & slot_done_q[head_q]
                     & (head_phase_q == 2'd0 || (head_phase_q == 2'd1 && head_completes));
  assign write_running = head_phase_q == 2'd1;
  assign fetch_ready = group_active_q & (slot_count_q < (SLOT_W + 1)'(SLOTS)) & read_room;
  assign fetch_address = state_base + OVERLAY_ADDR_W'({group_q, lane_q, 1'b0});
  assign stream_base = slot_state_q[stream_q].base;
  assign stream_ring_words = slot_state_q[stream_q].ring_words;
  // Once every slot is streamed the pointer rests on the next slot to fill
  assign stream_open = slot_valid_q[stream_q] & slot_decoded_q[stream_q] & ~slot_streamed_q[stream_q];
  assign bin_ready = stream_open & slot_completes_q[stream_q] & read_room;
  assign stream_skip = stream_open & ~slot_completes_q[stream_q];

  // History bin x_d[t - 2^k], one ring length up when it falls below bin 0.
  // Both offsets are formed side by side to keep the path to the request short.
  always_comb begin
    bin_step = (bin_k_q == '0) ? '0 : (POINTER_W + 2)'(1) << bin_k_q;
    bin_offset = (POINTER_W + 2)'(slot_start_q[stream_q]) - bin_step;
    bin_wrapped = (POINTER_W + 2)'(slot_start_q[stream_q]) + (POINTER_W + 2)'({stream_ring_words, 3'b000})
                - bin_step;
    bin_index = POINTER_W'((bin_offset < 0) ? bin_wrapped : bin_offset);
    bin_address = stream_base + OVERLAY_ADDR_W'(bin_index[POINTER_W-1:3]);
  end

  // Write-back words
  always_comb begin
    state_t next_state;
    next_state = head_state;
    if (head_completes) begin
      next_state.count = (head_state.count == CountMax) ? CountMax : head_state.count + 1'b1;
      next_state.mu    = slot_mu_next_q[head_q];
      next_state.sigma = slot_sigma_next_q[head_q];
    end
    state_word = OVERLAY_DATA_W'(next_state);

  end

  // Word B holds R_k in 20 + k bits, and 0 for the widths not searched
  for (genvar k = 1; k < WIDTHS_MAX; k++) begin : g_running_word
    localparam int unsigned Low = running_low(k);
    localparam int unsigned Width = SERIES_W + k;

    assign running_word[Low+:Width] = (K_W'(k) <= k_last) ? slot_running_q[head_q][k][Width-1:0] : '0;
  end

  assign running_word[OVERLAY_DATA_W-1:RUNNING_W] = '0;

  // LOAD
  // Word B is read right after word A, so that it returns before any bin.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q       <= 1'b0;
      req_write_q       <= 1'b0;
      running_pending_q <= 1'b0;
    end else if (run_end) begin
      req_valid_q       <= 1'b0;
      running_pending_q <= 1'b0;
    end else if (load) begin
      req_valid_q       <= running_pending_q | write_ready | fetch_ready | bin_ready;
      req_write_q       <= ~running_pending_q & write_ready;
      running_pending_q <= ~running_pending_q & ~write_ready & fetch_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      if (running_pending_q) begin
        req_address_q  <= slot_address_q[running_slot_q] + 1'b1;
        req_tag_q.kind <= READ_RUNNING;
        req_tag_q.slot <= running_slot_q;
        req_tag_q.last <= 1'b0;
      end else if (write_ready) begin
        req_address_q <= slot_address_q[head_q] + OVERLAY_ADDR_W'(write_running);
        req_wdata_q   <= write_running ? running_word : state_word;
      end else if (fetch_ready) begin
        req_address_q  <= fetch_address;
        req_tag_q.kind <= READ_STATE;
        req_tag_q.slot <= tail_q;
        req_tag_q.last <= 1'b0;
      end else begin
        req_address_q   <= bin_address;
        req_tag_q.kind  <= READ_BIN;
        req_tag_q.slot  <= stream_q;
        req_tag_q.k     <= bin_k_q;
        req_tag_q.field <= bin_index[2:0];
        req_tag_q.last  <= bin_k_q == k_last;
      end
    end
  end

  assign fetch_load = load & ~running_pending_q & ~write_ready & fetch_ready;

  // TAG QUEUE
  // Reads come back in grant order, so a queue of their tags routes the data.
  // A return with no tag belongs to a run that has ended and is ignored.
  assign tag_push = granted & ~req_write_q & ~run_end;
  assign tag_pop = port_boxcar_rsp.rdata_valid & (tag_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_head_q  <= '0;
      tag_tail_q  <= '0;
      tag_count_q <= '0;
    end else if (run_end) begin
      tag_head_q  <= '0;
      tag_tail_q  <= '0;
      tag_count_q <= '0;
    end else begin
      if (tag_push) begin
        tag_tail_q <= tag_tail_q + 1'b1;
      end
      if (tag_pop) begin
        tag_head_q <= tag_head_q + 1'b1;
      end
      tag_count_q <= tag_count_q + (TAG_W + 1)'(tag_push) - (TAG_W + 1)'(tag_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (tag_push) begin
      tag_q[tag_tail_q] <= req_tag_q;
    end
  end

  // STAGE 0, RETURN REGISTER
  logic ret_valid_s0;
  tag_t ret_tag_s0;
  logic [OVERLAY_DATA_W-1:0] ret_data_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid_s0 <= 1'b0;
    end else begin
      ret_valid_s0 <= tag_pop & ~run_end;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_pop) begin
      ret_tag_s0  <= tag_q[tag_head_q];
      ret_data_s0 <= port_boxcar_rsp.rdata;
    end
  end

  // STATE DECODE
  logic [SUM_W-1:0] ret_running[1:WIDTHS_MAX-1];

  for (genvar k = 1; k < WIDTHS_MAX; k++) begin : g_running_read
    assign ret_running[k] = SUM_W'(ret_data_s0[running_low(k)+:(SERIES_W+k)]);
  end

  state_t ret_state;
  logic [DELAY_W-1:0] ret_span;
  logic signed [POINTER_W+1:0] ret_back;
  logic [POINTER_W-1:0] ret_start;
  logic [POINTER_W-1:0] ret_pointer_next;
  logic [POINTER_W-1:0] ret_ring_bins;
  logic decode;
  logic running_store;

  assign ret_state = state_t'(ret_data_s0[$bits(state_t)-1:0]);
  assign ret_span = ret_state.delay - ret_state.delay_min;
  assign ret_ring_bins = {ret_state.ring_words, 3'b000};
  assign decode = ret_valid_s0 & (ret_tag_s0.kind == READ_STATE);
  assign running_store = ret_valid_s0 & (ret_tag_s0.kind == READ_RUNNING);

  always_comb begin
    ret_back = (POINTER_W + 2)'(ret_state.pointer) - (POINTER_W + 2)'(ret_span);
    ret_start = POINTER_W'((ret_back < 0) ? ret_back + (POINTER_W + 2)'(ret_ring_bins) : ret_back);
    ret_pointer_next = (ret_state.pointer + 1'b1 == ret_ring_bins) ? '0 : ret_state.pointer + 1'b1;
  end

  // BEAT PIPELINE
  // A bin beat runs through five stages to its pass test, and the k = 0 beat
  // also starts the baseline and spread update. Slot data stays put until the
  // slot is done, so stages read it where they need it.
  typedef struct packed {
    logic              last;
    logic [SLOT_W-1:0] slot;
    logic [K_W-1:0]    k;
  } beat_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              fresh;        // n = 0
    logic [3:0]        mu_shift;
    logic [3:0]        sigma_shift;
  } update_t;

  logic bin_beat;
  logic beat_first;
  logic [5:1] dp_valid_q;
  beat_t dp_beat_q[1:5];
  logic [4:1] up_valid_q;
  update_t up_q[1:4];
  update_t up_new;
  logic [COUNT_W-1:0] beat_count;  // n
  logic [4:0] mu_log;
  logic [4:0] sigma_log;

  assign bin_beat = ret_valid_s0 & (ret_tag_s0.kind == READ_BIN);
  assign beat_first = ret_tag_s0.k == '0;
  assign beat_count = slot_state_q[ret_tag_s0.slot].count;

  // Both averages start as running means, with shifts floor(log2(n + 1)) and
  // floor(log2 n) until they reach a.
  assign mu_log = log2_floor((COUNT_W + 1)'(beat_count) + 1'b1);
  assign sigma_log = log2_floor((COUNT_W + 1)'(beat_count));
  assign up_new = '{
          slot: ret_tag_s0.slot,
          fresh: beat_count == '0,
          mu_shift: (mu_log > 5'(shift)) ? shift : 4'(mu_log),
          sigma_shift: (sigma_log > 5'(shift)) ? shift : 4'(sigma_log)
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_valid_q <= '0;
      up_valid_q <= '0;
    end else if (run_end) begin
      dp_valid_q <= '0;
      up_valid_q <= '0;
    end else begin
      dp_valid_q <= {dp_valid_q[4:1], bin_beat};
      up_valid_q <= {up_valid_q[3:1], bin_beat & beat_first};
    end
  end

  always_ff @(posedge clk) begin
    dp_beat_q[1] <= '{last: ret_tag_s0.last, slot: ret_tag_s0.slot, k: ret_tag_s0.k};
    up_q[1] <= up_new;
    for (int stage = 2; stage <= 5; stage++) begin
      dp_beat_q[stage] <= dp_beat_q[stage-1];
    end
    for (int stage = 2; stage <= 4; stage++) begin
      up_q[stage] <= up_q[stage-1];
    end
  end

  // STAGE 1, BIN FIELD AND BOXCAR SUM
  // Samples before the trial's first output time count as zero.
  logic [SERIES_W-1:0] beat_value;
  logic [SERIES_W-1:0] beat_history;
  logic [SUM_W-1:0] beat_running;
  logic [SUM_W-1:0] beat_sum;
  logic [SERIES_W-1:0] x_hold_q;
  logic [SUM_W-1:0] sum_s1;

  always_comb begin
    beat_value = '0;
    for (int field = 0; field < 8; field++) begin
      if (ret_tag_s0.field == 3'(field)) begin
        beat_value = ret_data_s0[field*BIN_W+:SERIES_W];
      end
    end
    beat_history = (beat_count >= COUNT_W'(1) << ret_tag_s0.k) ? beat_value : '0;
    beat_running = '0;
    for (int k = 1; k < WIDTHS_MAX; k++) begin
      if (ret_tag_s0.k == K_W'(k) && beat_count != '0) begin
        beat_running = slot_running_q[ret_tag_s0.slot][k];
      end
    end
    beat_sum = beat_first ? SUM_W'(beat_value)
             : beat_running + SUM_W'(x_hold_q) - SUM_W'(beat_history);
  end

  always_ff @(posedge clk) begin
    sum_s1 <= beat_sum;
    if (bin_beat && beat_first) begin
      x_hold_q <= beat_value;
    end
  end

  // STAGE 2, CENTRED SUM
  // e_k = 2^k.(2^(8-k).B_k - mu) exactly, so the score multiplies the
  // 28-bit bracket and drops 15 - k bits instead of 15.
  logic [MOMENT_W-1:0] scaled_sum;
  logic signed [MOMENT_W:0] centred;
  logic [MOMENT_W-1:0] excess_s2;  // positive part of the bracket

  assign scaled_sum = MOMENT_W'(sum_s1) << (4'd8 - 4'(dp_beat_q[1].k));
  assign centred = signed'({1'b0, scaled_sum}) - signed'({1'b0, slot_state_q[dp_beat_q[1].slot].mu});

  always_ff @(posedge clk) begin
    excess_s2 <= (centred > 0) ? MOMENT_W'(centred) : '0;
  end

  // STAGE 3, PARTIAL PRODUCTS
  logic [MOMENT_W-1:0] sigma_s2;
  logic [  PART_W-1:0] score_high_s3;
  logic [  PART_W-1:0] score_low_s3;
  logic [  PART_W-1:0] bound_high_s3;
  logic [  PART_W-1:0] bound_low_s3;

  assign sigma_s2 = slot_state_q[dp_beat_q[2].slot].sigma;

  always_ff @(posedge clk) begin
    score_high_s3 <= PART_W'(excess_s2[MOMENT_W-1:HALF_W]) * PART_W'(score_scale(dp_beat_q[2].k));
    score_low_s3  <= PART_W'(excess_s2[HALF_W-1:0]) * PART_W'(score_scale(dp_beat_q[2].k));
    bound_high_s3 <= PART_W'(sigma_s2[MOMENT_W-1:HALF_W]) * PART_W'(threshold);
    bound_low_s3  <= PART_W'(sigma_s2[HALF_W-1:0]) * PART_W'(threshold);
  end

  // STAGE 4, SCORE AND PASS BOUND
  // The low 14 bits of each product stay out of the add.
  logic [PART_W:0] score_upper;
  logic [PART_W:0] bound_upper;
  logic [SEARCH_SCORE_W-1:0] score_s4;
  logic [THRESHOLD_W-1:0] bound_s4;
  logic [THRESHOLD_W-1:0] bound_s5;

  assign score_upper = (PART_W + 1)'(score_high_s3) + (PART_W + 1)'(score_low_s3[PART_W-1:HALF_W]);
  assign bound_upper = (PART_W + 1)'(bound_high_s3) + (PART_W + 1)'(bound_low_s3[PART_W-1:HALF_W]);

  always_ff @(posedge clk) begin
    score_s4 <= SEARCH_SCORE_W'({score_upper, score_low_s3[HALF_W-1:0]} >> (4'd15 - 4'(dp_beat_q[3].k)));
    bound_s4 <= THRESHOLD_W'({bound_upper, bound_low_s3[HALF_W-1:0]} >> 8);
    bound_s5 <= bound_s4;
  end

  // STAGE 5, BEST WIDTH
  // Only a strictly larger score moves the best width, so ties keep the smaller k.
  logic [SEARCH_SCORE_W-1:0] best_score_q;
  logic [K_W-1:0] best_width_q;

  always_ff @(posedge clk) begin
    if (dp_valid_q[4] && (dp_beat_q[4].k == '0 || score_s4 > best_score_q)) begin
      best_score_q <= score_s4;
      best_width_q <= dp_beat_q[4].k;
    end
  end

  // PASS TEST
  // 2^8.s > T_reg.sigma is s > floor(T_reg.sigma / 2^8) for an integer s.
  logic result_store;
  logic result_pass;
  logic [SLOT_W-1:0] result_slot;

  assign result_slot = dp_beat_q[5].slot;
  assign result_store = dp_valid_q[5] & dp_beat_q[5].last;
  assign result_pass = ((COUNT_W + 1)'(slot_state_q[result_slot].count) >= warm_count)
                     & (bound_s5[THRESHOLD_W-1:SEARCH_SCORE_W] == '0)
                     & (best_score_q > bound_s5[SEARCH_SCORE_W-1:0]);

  // BASELINE AND SPREAD
  function automatic logic signed [MOMENT_W+1:0] round_half(logic [3:0] amount);
    return (amount == '0) ? '0 : (MOMENT_W + 2)'(1) <<< (amount - 1'b1);
  endfunction

  logic [MOMENT_W-1:0] x_u1;
  logic signed [MOMENT_W:0] delta_u1;  // X - mu
  logic [MOMENT_W-1:0] x_u2;
  logic [MOMENT_W-1:0] distance_u2;  // |X - mu|
  logic signed [MOMENT_W+1:0] mu_rounded_u2;
  logic signed [MOMENT_W:0] spread_u3;  // |X - mu| - sigma
  logic signed [MOMENT_W+1:0] sigma_rounded_u4;
  logic signed [MOMENT_W+1:0] mu_step;
  logic signed [MOMENT_W+1:0] sigma_step;
  logic [MOMENT_W-1:0] mu_u2;
  logic [MOMENT_W-1:0] sigma_u2;
  logic [MOMENT_W-1:0] sigma_u4;

  assign mu_u2 = slot_state_q[up_q[2].slot].mu;
  assign sigma_u2 = slot_state_q[up_q[2].slot].sigma;
  assign sigma_u4 = slot_state_q[up_q[4].slot].sigma;
  assign mu_step = mu_rounded_u2 >>> up_q[2].mu_shift;
  assign sigma_step = sigma_rounded_u4 >>> up_q[4].sigma_shift;

  always_ff @(posedge clk) begin
    x_u1 <= {beat_value, 8'd0};
    delta_u1 <= signed'({1'b0, beat_value, 8'd0}) - signed'({1'b0, slot_state_q[ret_tag_s0.slot].mu});
    x_u2 <= x_u1;
    distance_u2 <= MOMENT_W'((delta_u1 < 0) ? -delta_u1 : delta_u1);
    mu_rounded_u2 <= (MOMENT_W + 2)'(delta_u1) + round_half(up_q[1].mu_shift);
    spread_u3 <= signed'({1'b0, distance_u2}) - signed'({1'b0, sigma_u2});
    sigma_rounded_u4 <= (MOMENT_W + 2)'(spread_u3) + round_half(up_q[3].sigma_shift);

    if (up_valid_q[2]) begin
      slot_mu_next_q[up_q[2].slot] <= up_q[2].fresh ? x_u2
                                    : MOMENT_W'((MOMENT_W + 2)'(mu_u2) + mu_step);
    end
    if (up_valid_q[4]) begin
      slot_sigma_next_q[up_q[4].slot] <= up_q[4].fresh ? '0
                                       : MOMENT_W'((MOMENT_W + 2)'(sigma_u4) + sigma_step);
    end
  end

  // SLOT DATA WRITES
  always_ff @(posedge clk) begin
    if (fetch_load) begin
      slot_address_q[tail_q] <= fetch_address;
      slot_trial_q[tail_q]   <= SEARCH_TRIAL_W'({group_q, lane_q});
      slot_time_q[tail_q]    <= group_time_q;
    end

    if (decode) begin
      slot_state_q[ret_tag_s0.slot]         <= ret_state;
      slot_state_q[ret_tag_s0.slot].pointer <= ret_pointer_next;
      slot_start_q[ret_tag_s0.slot]         <= ret_start;
      slot_completes_q[ret_tag_s0.slot]     <= slot_time_q[ret_tag_s0.slot] >= TIME_W'(ret_span);
    end

    if (running_store) begin
      slot_running_q[ret_tag_s0.slot] <= ret_running;
    end else if (bin_beat && !beat_first) begin
      slot_running_q[ret_tag_s0.slot][ret_tag_s0.k] <= beat_sum;
    end

    if (result_store) begin
      slot_score_q[result_slot] <= best_score_q;
      slot_width_q[result_slot] <= best_width_q;
      slot_pass_q[result_slot]  <= result_pass;
    end
  end

  // SLOT CONTROL
  logic head_free;
  logic bin_load;
  logic write_load;
  logic last_write_load;
  logic result_take;

  assign bin_load = load & ~running_pending_q & ~write_ready & ~fetch_ready & bin_ready;
  assign write_load = load & ~running_pending_q & write_ready;
  assign last_write_load = write_load & (write_running | ~head_completes);
  assign result_take = boxcar_select_valid & select_boxcar_ready;

  // The head leaves with its last write load, whose data is then in the request register
  assign head_free = slot_valid_q[head_q] & (last_write_load | (head_phase_q == 2'd2))
                   & (head_taken_q | result_take | ~head_completes);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q    <= '0;
      slot_decoded_q  <= '0;
      slot_streamed_q <= '0;
      slot_done_q     <= '0;
      head_q          <= '0;
      tail_q          <= '0;
      stream_q        <= '0;
      slot_count_q    <= '0;
      bin_k_q         <= '0;
      head_phase_q    <= '0;
      head_taken_q    <= 1'b0;
      running_slot_q  <= '0;
    end else if (run_end) begin
      slot_valid_q    <= '0;
      slot_decoded_q  <= '0;
      slot_streamed_q <= '0;
      slot_done_q     <= '0;
      head_q          <= '0;
      tail_q          <= '0;
      stream_q        <= '0;
      slot_count_q    <= '0;
      bin_k_q         <= '0;
      head_phase_q    <= '0;
      head_taken_q    <= 1'b0;
    end else begin
      if (fetch_load) begin
        slot_valid_q[tail_q]    <= 1'b1;
        slot_decoded_q[tail_q]  <= 1'b0;
        slot_streamed_q[tail_q] <= 1'b0;
        slot_done_q[tail_q]     <= 1'b0;
        running_slot_q          <= tail_q;
        tail_q                  <= slot_next(tail_q);
      end

      if (decode) begin
        slot_decoded_q[ret_tag_s0.slot] <= 1'b1;
        slot_done_q[ret_tag_s0.slot] <= slot_time_q[ret_tag_s0.slot] < TIME_W'(ret_span);
      end
      if (result_store) begin
        slot_done_q[result_slot] <= 1'b1;
      end

      if (bin_load) begin
        bin_k_q <= (bin_k_q == k_last) ? '0 : bin_k_q + 1'b1;
      end
      if ((bin_load && bin_k_q == k_last) || stream_skip) begin
        slot_streamed_q[stream_q] <= 1'b1;
        stream_q <= slot_next(stream_q);
      end

      if (write_load) begin
        head_phase_q <= last_write_load ? 2'd2 : 2'd1;
      end
      if (result_take) begin
        head_taken_q <= 1'b1;
      end
      if (head_free) begin
        slot_valid_q[head_q] <= 1'b0;
        head_q               <= slot_next(head_q);
        head_phase_q         <= '0;
        head_taken_q         <= 1'b0;
      end

      slot_count_q <= slot_count_q + (SLOT_W + 1)'(fetch_load) - (SLOT_W + 1)'(head_free);
    end
  end

  // RESULT
  assign boxcar_select_valid = slot_valid_q[head_q] & slot_done_q[head_q] & head_completes
                             & ~head_taken_q & ~run_end;
  assign boxcar_select_pass = slot_pass_q[head_q];
  assign boxcar_select_trial = slot_trial_q[head_q];
  assign boxcar_select_width = slot_width_q[head_q];
  assign boxcar_select_score = slot_score_q[head_q];
  assign boxcar_select_sigma = head_state.sigma;
  assign boxcar_select_delay = head_state.delay;

  assign boxcar_busy = group_active_q | pending_valid_q | (slot_count_q != '0) | req_valid_q;

endmodule
