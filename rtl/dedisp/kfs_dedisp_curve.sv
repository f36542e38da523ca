// Delay curve RAM with its table port, and the admission of the search at a restart.
module kfs_dedisp_curve
  import kfs_pkg::*;
#(
    parameter  int unsigned LOG2_POINTS  = LOG2_POINTS_DEFAULT,
    localparam int unsigned CURVE_ADDR_W = LOG2_POINTS - 6,
    localparam int unsigned WORD_ADDR_W  = LOG2_POINTS - 4
) (
    input logic clk,
    input logic rst_n,

    // Table port
    input  kfs_table_req_t table_req,
    output kfs_table_rsp_t table_rsp,
    input  logic           stopped,    // chain stopped and idle in the cycle before

    // Curve reads of the walk, alternate cycles at most
    input  logic                    walk_curve_read,
    input  logic [CURVE_ADDR_W-1:0] walk_curve_word,
    output logic                    curve_walk_valid,  // RAM_READ_LATENCY cycles after the read
    output logic [            31:0] curve_walk_data,

    // Settings loaded at the restart mark, stable until the next one
    input logic        admit_start,    // pulse, the cycle after the restart mark
    input logic        admit_abandon,  // run_end mark
    input logic        fb_enable,
    input logic [ 2:0] channel_log2,   // loaded c
    input logic [ 7:0] time_sum_m1,    // loaded S - 1
    input logic [12:0] curve_count,
    input logic        diode_enable,
    input logic [15:0] diode_period,
    input logic [15:0] diode_on,
    input logic [ 4:0] groups,         // G, 1 to 16
    input logic [ 3:0] widths,         // W, 1 to 8
    input logic [23:0] k0,
    input logic [15:0] dk,

    // Run layout from the loaded c, and the walk order from the scan
    output logic [           12:0] channels,     // V
    output logic [WORD_ADDR_W-1:0] store_words,  // Q
    output logic [WORD_ADDR_W-1:0] state_first,  // word A of trial 0, R_0 + 2Q
    output logic                   decreasing,   // u(V-1) < u(0)

    // Verdict and state writes
    output logic                                    verdict,         // pulse
    output kfs_search_reason_e                      verdict_reason,  // valid with verdict
    output logic                                    state_write,
    output logic               [   WORD_ADDR_W-1:0] state_address,
    output logic               [OVERLAY_DATA_W-1:0] state_wdata,
    input  logic                                    state_grant,
    output logic                                    state_ready      // every word A written
);

  // SIZES
  localparam int unsigned POINTS = 1 << LOG2_POINTS;
  localparam int unsigned CURVE_WORDS = POINTS / 64;
  localparam int unsigned INDEX_W = LOG2_POINTS - 5;  // curve entry
  localparam int unsigned REGION_FIRST = POINTS / 256;  // R_0
  localparam int unsigned REGION_END = POINTS / 16;
  localparam int unsigned STORE_WORDS_16 = (POINTS / 32 + 24) / 25;
  localparam int unsigned STORE_WORDS_32 = (POINTS / 64 + 24) / 25;
  localparam int unsigned STORE_WORDS_64 = (POINTS / 128 + 24) / 25;
  localparam int unsigned ENTRY_W = 16;
  localparam int unsigned DELAY_W = 12;
  localparam int unsigned SCALE_W = 25;
  localparam int unsigned SCALE_LOW_W = 13;  // product split
  localparam int unsigned LOW_PRODUCT_W = SCALE_LOW_W + ENTRY_W;
  localparam int unsigned HIGH_PRODUCT_W = SCALE_W - SCALE_LOW_W + ENTRY_W;
  localparam int unsigned DELAY_SUM_W = HIGH_PRODUCT_W + 1;
  localparam logic [LOW_PRODUCT_W:0] ROUND_HALF = (LOW_PRODUCT_W + 1)'(1 << 15);
  localparam int unsigned SUM_W = 18;  // ring words of every trial, with the region offset
  localparam int unsigned WORK_W = 20;  // X
  localparam int unsigned BUDGET_W = 26;  // 15(S.N/8 - 14)
  localparam int unsigned RING_W = 10;  // B_d / 8
  localparam int unsigned READS_W = CURVE_ADDR_W + 1;

  // Word A fields
  localparam int unsigned A_BASE = 0;
  localparam int unsigned A_RING = 13;
  localparam int unsigned A_DELAY = 36;
  localparam int unsigned A_LEAST = 48;

  // CURVE RAM
  logic                    ram_en;
  logic                    ram_we;
  logic [CURVE_ADDR_W-1:0] ram_addr;
  logic [            31:0] ram_wdata;
  logic [            31:0] ram_rdata;
  logic                    search_read;
  logic [CURVE_ADDR_W-1:0] search_addr;
  logic                    table_en;
  logic                    table_we;
  logic [CURVE_ADDR_W-1:0] table_addr;
  logic                    scan_read;
  logic [CURVE_ADDR_W-1:0] scan_addr;

  // The scan and the walk never overlap, because the walk begins after the verdict.
  assign search_read = scan_read | walk_curve_read;
  assign search_addr = scan_read ? scan_addr : walk_curve_word;
  assign ram_en = search_read | table_en;
  assign ram_we = ~search_read & table_we;
  assign ram_addr = search_read ? search_addr : table_addr;

  kfs_ram_sp #(
      .WIDTH(32),
      .DEPTH(CURVE_WORDS)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // WALK READ RETURN
  logic [RAM_READ_LATENCY:1] walk_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_read_q <= '0;
    end else begin
      walk_read_q <= {walk_read_q[RAM_READ_LATENCY-1:1], walk_curve_read};
    end
  end

  assign curve_walk_valid = walk_read_q[RAM_READ_LATENCY];
  assign curve_walk_data  = ram_rdata;

  // TABLE PORT
  typedef enum logic [2:0] {
    TABLE_IDLE,
    TABLE_READ,
    TABLE_WAIT,
    TABLE_CAPTURE,
    TABLE_WRITE
  } table_state_e;

  localparam int unsigned WAIT_W = $clog2(RAM_READ_LATENCY);

  table_state_e                   table_state_q;
  logic                           done_q;
  logic                           error_q;
  logic         [TABLE_TAG_W-1:0] tag_q;
  logic         [ APB_DATA_W-1:0] rdata_q;
  logic                           write_q;
  logic         [    INDEX_W-1:0] index_q;
  logic         [    ENTRY_W-1:0] entry_q;
  logic         [           31:0] word_q;
  logic         [     WAIT_W-1:0] wait_q;
  logic                           request;
  logic                           in_range;

  // The cycle after done is skipped, because control still shows the old
  // request there.
  assign request  = table_req.valid & (table_req.table_id == TABLE_SEARCH_CURVE) & ~done_q;
  assign in_range = (table_req.index >> INDEX_W) == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_state_q <= TABLE_IDLE;
      wait_q        <= '0;
      done_q        <= 1'b0;
      error_q       <= 1'b0;
      tag_q         <= '0;
    end else begin
      done_q  <= 1'b0;
      error_q <= 1'b0;
      case (table_state_q)
        TABLE_IDLE: begin
          if (request) begin
            tag_q <= table_req.tag;
            if (!in_range || (table_req.write && !stopped)) begin
              done_q  <= 1'b1;
              error_q <= 1'b1;
            end else begin
              table_state_q <= TABLE_READ;
            end
          end
        end
        TABLE_READ: begin
          if (!search_read) begin
            table_state_q <= TABLE_WAIT;
            wait_q        <= WAIT_W'(RAM_READ_LATENCY - 2);
          end
        end
        TABLE_WAIT: begin
          if (wait_q == '0) begin
            table_state_q <= TABLE_CAPTURE;
          end else begin
            wait_q <= wait_q - 1'b1;
          end
        end
        TABLE_CAPTURE: begin
          if (write_q) begin
            table_state_q <= TABLE_WRITE;
          end else begin
            table_state_q <= TABLE_IDLE;
            done_q        <= 1'b1;
          end
        end
        TABLE_WRITE: begin
          if (!search_read) begin
            table_state_q <= TABLE_IDLE;
            done_q        <= 1'b1;
          end
        end
        default: table_state_q <= TABLE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (table_state_q == TABLE_IDLE && request) begin
      write_q <= table_req.write;
      index_q <= table_req.index[INDEX_W-1:0];
      entry_q <= table_req.wdata[ENTRY_W-1:0];
    end
    if (table_state_q == TABLE_CAPTURE) begin
      word_q <= ram_rdata;
      word_q[index_q[0]*ENTRY_W+:ENTRY_W] <= entry_q;
      rdata_q <= {16'b0, ram_rdata[index_q[0]*ENTRY_W+:ENTRY_W]};
    end
  end

  assign table_en = (table_state_q == TABLE_READ) | (table_state_q == TABLE_WRITE);
  assign table_we = table_state_q == TABLE_WRITE;
  assign table_addr = index_q[INDEX_W-1:1];
  assign ram_wdata = word_q;

  assign table_rsp.done = done_q;
  assign table_rsp.error = error_q;
  assign table_rsp.tag = tag_q;
  assign table_rsp.rdata = rdata_q;

  // RUN CONSTANTS
  // Taken in the cycle of admit_start and the one after, while the settings hold.
  logic                   filterbank_ok;
  logic [WORD_ADDR_W-1:0] store_words_next;
  logic [           12:0] channels_next;
  logic [            7:0] trials_next;
  logic [            7:0] ring_extra_next;  // E_W + 7
  logic [   BUDGET_W-1:0] record_cycles_next;  // S.N/8 - 14

  assign filterbank_ok = fb_enable & (channel_log2 >= 3'd4);

  always_comb begin
    case (channel_log2)
      3'd4: store_words_next = WORD_ADDR_W'(STORE_WORDS_16);
      3'd5: store_words_next = WORD_ADDR_W'(STORE_WORDS_32);
      default: store_words_next = WORD_ADDR_W'(STORE_WORDS_64);
    endcase
    channels_next = 13'(POINTS >> 5) >> (channel_log2 - 3'd4);
    trials_next   = 8'({groups, 4'b0} - 1'b1);  // N_DM - 1
    if (widths >= 4'd4) begin
      ring_extra_next = (8'd1 << (widths - 1'b1)) + 8'd8;
    end else begin
      ring_extra_next = 8'd15;
    end
    record_cycles_next = ((BUDGET_W'(time_sum_m1) + 1'b1) << (LOG2_POINTS - LOG2_LANES))
                       - BUDGET_W'(14);
  end

  logic [WORD_ADDR_W-1:0] store_words_q;
  logic [           12:0] channels_q;
  logic [            7:0] last_trial_q;
  logic [            7:0] ring_extra_q;
  logic [   BUDGET_W-1:0] budget_q;  // 15(S.N/8 - 14)
  logic [   BUDGET_W-1:0] record_cycles_q;
  logic [WORD_ADDR_W-1:0] state_first_q;  // R_0 + 2Q
  logic [      SUM_W-1:0] ring_first_q;  // base_0
  logic [     WORK_W-1:0] group_work_q;  // V + 32 + Q
  logic [            4:0] trial_work_q;  // W + 5
  logic                   constants_q;  // second cycle after admit_start
  logic [WORD_ADDR_W-1:0] state_first_next;

  assign state_first_next = WORD_ADDR_W'(REGION_FIRST) + (store_words_q << 1);

  always_ff @(posedge clk) begin
    if (admit_start) begin
      store_words_q   <= store_words_next;
      channels_q      <= channels_next;
      last_trial_q    <= trials_next;
      ring_extra_q    <= ring_extra_next;
      record_cycles_q <= record_cycles_next;
      trial_work_q    <= 5'(widths) + 5'd5;
    end
    if (constants_q) begin
      budget_q <= (record_cycles_q << 4) - record_cycles_q;
      state_first_q <= state_first_next;
      ring_first_q <= SUM_W'(state_first_next) + SUM_W'({last_trial_q, 1'b0}) + SUM_W'(2);
      group_work_q <= WORK_W'(channels_q) + WORK_W'(32) + WORK_W'(store_words_q);
    end
  end

  assign channels = channels_q;
  assign store_words = store_words_q;
  assign state_first = state_first_q;

  // ADMISSION SEQUENCE
  typedef enum logic [2:0] {
    ADMIT_IDLE,
    ADMIT_CHECK,   // scan and first pass over the trials
    ADMIT_DECIDE,
    ADMIT_WRITE,   // second pass, word A of each trial
    ADMIT_DONE
  } admit_state_e;

  admit_state_e       admit_state_q;
  kfs_search_reason_e reason_next;
  logic               ends_known_q;  // u(0) and u(V-1) captured
  logic               decide_q;  // second cycle of the decision
  logic               scan_done_q;
  logic               pass_done_q;
  logic               pass_issued_q;  // the first pass has begun
  logic               check_go;
  logic               write_go;
  logic               pass_start;
  logic               pass_end;
  logic               write_pass;
  logic               refuse_now;

  assign refuse_now = admit_start & ~admit_abandon & ~filterbank_ok;
  assign write_pass = admit_state_q == ADMIT_WRITE;
  assign check_go   = (admit_state_q == ADMIT_CHECK) & ends_known_q & ~pass_issued_q;
  assign write_go   = (admit_state_q == ADMIT_DECIDE) & decide_q & (reason_next == SEARCH_ADMITTED);
  assign pass_start = check_go | write_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_state_q <= ADMIT_IDLE;
      constants_q   <= 1'b0;
      decide_q      <= 1'b0;
    end else begin
      constants_q <= admit_start & ~admit_abandon & filterbank_ok;
      decide_q    <= 1'b0;
      if (admit_abandon) begin
        admit_state_q <= ADMIT_IDLE;
      end else if (admit_start) begin
        admit_state_q <= filterbank_ok ? ADMIT_CHECK : ADMIT_IDLE;
      end else begin
        case (admit_state_q)
          ADMIT_CHECK: begin
            if (scan_done_q && pass_done_q) begin
              admit_state_q <= ADMIT_DECIDE;
            end
          end
          ADMIT_DECIDE: begin
            if (decide_q) begin
              admit_state_q <= write_go ? ADMIT_WRITE : ADMIT_IDLE;
            end
            decide_q <= ~decide_q;
          end
          ADMIT_WRITE: begin
            if (pass_end) begin
              admit_state_q <= ADMIT_DONE;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // CURVE SCAN
  // Word V/2 - 1 is read first for u(V-1), then words 0 to V/2 - 1, on every
  // second cycle so that the table port keeps the others.
  logic                      scan_active_q;
  logic                      scan_phase_q;
  logic [       READS_W-1:0] scan_reads_q;  // reads issued
  logic [  CURVE_ADDR_W-1:0] scan_last_word;
  logic [RAM_READ_LATENCY:1] scan_valid_q;
  logic [RAM_READ_LATENCY:1] scan_first_q;  // the read of word V/2 - 1
  logic [RAM_READ_LATENCY:1] scan_final_q;
  logic [RAM_READ_LATENCY:1] scan_zero_q;  // the read of word 0
  logic [       ENTRY_W-1:0] first_entry_q;  // u(0)
  logic [       ENTRY_W-1:0] last_entry_q;  // u(V-1)
  logic [       ENTRY_W-1:0] previous_entry_q;
  logic                      rises_q;  // some entry above its predecessor
  logic                      falls_q;
  logic [       ENTRY_W-1:0] entry_low;
  logic [       ENTRY_W-1:0] entry_high;

  assign scan_last_word = CURVE_ADDR_W'((channels_q >> 1) - 1'b1);
  assign scan_read = scan_active_q & ~scan_phase_q;
  assign scan_addr = (scan_reads_q == '0) ? scan_last_word : CURVE_ADDR_W'(scan_reads_q - 1'b1);
  assign entry_low = ram_rdata[ENTRY_W-1:0];
  assign entry_high = ram_rdata[2*ENTRY_W-1:ENTRY_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active_q <= 1'b0;
      scan_phase_q  <= 1'b0;
      scan_reads_q  <= '0;
      scan_valid_q  <= '0;
      scan_done_q   <= 1'b0;
      ends_known_q  <= 1'b0;
    end else begin
      scan_valid_q <= {scan_valid_q[RAM_READ_LATENCY-1:1], scan_read};
      if (admit_abandon || admit_start) begin
        scan_active_q <= 1'b0;
        scan_phase_q  <= 1'b0;
        scan_reads_q  <= '0;
        scan_valid_q  <= '0;
        scan_done_q   <= 1'b0;
        ends_known_q  <= 1'b0;
      end else begin
        if (constants_q) begin
          scan_active_q <= 1'b1;
        end else if (scan_read && scan_reads_q == READS_W'(channels_q >> 1)) begin
          scan_active_q <= 1'b0;
        end
        if (scan_active_q) begin
          scan_phase_q <= ~scan_phase_q;
        end
        if (scan_read) begin
          scan_reads_q <= scan_reads_q + 1'b1;
        end
        if (scan_valid_q[RAM_READ_LATENCY] && scan_zero_q[RAM_READ_LATENCY]) begin
          ends_known_q <= 1'b1;
        end
        if (scan_valid_q[RAM_READ_LATENCY] && scan_final_q[RAM_READ_LATENCY]) begin
          scan_done_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    scan_first_q <= {scan_first_q[RAM_READ_LATENCY-1:1], scan_reads_q == '0};
    scan_zero_q <= {scan_zero_q[RAM_READ_LATENCY-1:1], scan_reads_q == READS_W'(1)};
    scan_final_q <= {scan_final_q[RAM_READ_LATENCY-1:1], scan_reads_q == READS_W'(channels_q >> 1)};
    if (constants_q) begin
      rises_q <= 1'b0;
      falls_q <= 1'b0;
    end else if (scan_valid_q[RAM_READ_LATENCY]) begin
      if (scan_first_q[RAM_READ_LATENCY]) begin
        last_entry_q <= entry_high;
      end else begin
        if (scan_zero_q[RAM_READ_LATENCY]) begin
          first_entry_q <= entry_low;
        end
        rises_q <= rises_q | (entry_high > entry_low)
                 | (~scan_zero_q[RAM_READ_LATENCY] & (entry_low > previous_entry_q));
        falls_q <= falls_q | (entry_high < entry_low)
                 | (~scan_zero_q[RAM_READ_LATENCY] & (entry_low < previous_entry_q));
        previous_entry_q <= entry_high;
      end
    end
  end

  // The order is registered, because the walk's value address and the port's
  // request sit behind it. The ends settle early in the scan, long before the
  // verdict, and the walk starts only after an admitting verdict.
  logic decreasing_q;

  always_ff @(posedge clk) begin
    decreasing_q <= last_entry_q < first_entry_q;
  end

  assign decreasing = decreasing_q;

  // TRIAL PASS
  // Both passes run the same pipeline. The first sums the fit and the rate,
  // the second writes word A and stalls while its write is not granted.
  logic                           advance;
  logic                           issue_active_q;
  logic [                    7:0] issue_trial_q;
  logic [            SCALE_W-1:0] scale_q;  // k_d of the trial being issued
  logic [                    5:1] valid_q;
  logic [                    7:0] trial_q                                        [1:5];

  // Stage 1, partial products of k_d.u at both curve ends
  logic [      LOW_PRODUCT_W-1:0] first_low_1;
  logic [     HIGH_PRODUCT_W-1:0] first_high_1;
  logic [      LOW_PRODUCT_W-1:0] last_low_1;
  logic [     HIGH_PRODUCT_W-1:0] last_high_1;

  // Stage 2, low part rounded and aligned
  logic [              ENTRY_W:0] first_low_2;
  logic [     HIGH_PRODUCT_W-1:0] first_high_2;
  logic [              ENTRY_W:0] last_low_2;
  logic [     HIGH_PRODUCT_W-1:0] last_high_2;

  // Stage 3, delays at both ends, 4,096 and above flagged
  logic [            DELAY_W-1:0] first_delay_3;
  logic [            DELAY_W-1:0] last_delay_3;
  logic                           first_over_3;
  logic                           last_over_3;

  // Stage 4, D_d, m_d and the span
  logic [            DELAY_W-1:0] largest_4;
  logic [            DELAY_W-1:0] least_4;
  logic [            DELAY_W-1:0] span_4;
  logic                           over_4;

  // Stage 5, ring words and read-modify-writes
  logic [            DELAY_W-1:0] largest_5;
  logic [            DELAY_W-1:0] least_5;
  logic [             RING_W-1:0] ring_words_5;
  logic [             RING_W-1:0] updates_5;  // n_d
  logic                           over_5;

  // Sums over the trials
  logic [              SUM_W-1:0] ring_base_q;  // base_d of the trial in stage 5
  logic [             WORK_W-1:0] work_q;  // X
  logic                           delay_over_q;

  logic [        SCALE_LOW_W-1:0] scale_low;
  logic [SCALE_W-SCALE_LOW_W-1:0] scale_high;
  logic [        DELAY_SUM_W-1:0] first_sum;
  logic [        DELAY_SUM_W-1:0] last_sum;

  assign advance = ~state_write | state_grant;
  assign pass_end = valid_q[5] & advance & (trial_q[5] == last_trial_q);
  assign scale_low = scale_q[SCALE_LOW_W-1:0];
  assign scale_high = scale_q[SCALE_W-1:SCALE_LOW_W];
  assign first_sum = DELAY_SUM_W'(first_low_2) + DELAY_SUM_W'(first_high_2);
  assign last_sum = DELAY_SUM_W'(last_low_2) + DELAY_SUM_W'(last_high_2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active_q <= 1'b0;
      issue_trial_q  <= '0;
      valid_q        <= '0;
      pass_issued_q  <= 1'b0;
      pass_done_q    <= 1'b0;
    end else if (admit_abandon || admit_start) begin
      issue_active_q <= 1'b0;
      issue_trial_q  <= '0;
      valid_q        <= '0;
      pass_issued_q  <= 1'b0;
      pass_done_q    <= 1'b0;
    end else begin
      if (pass_start) begin
        issue_active_q <= 1'b1;
        issue_trial_q  <= '0;
      end else if (issue_active_q && advance) begin
        issue_active_q <= issue_trial_q != last_trial_q;
        issue_trial_q  <= issue_trial_q + 1'b1;
      end
      if (check_go) begin
        pass_issued_q <= 1'b1;
      end
      if (advance) begin
        valid_q <= {valid_q[4:1], issue_active_q};
      end
      if (pass_end && !write_pass) begin
        pass_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pass_start) begin
      scale_q <= SCALE_W'(k0);
    end else if (issue_active_q && advance) begin
      scale_q <= scale_q + SCALE_W'(dk);
    end

    if (advance) begin
      trial_q[1]    <= issue_trial_q;
      first_low_1   <= LOW_PRODUCT_W'(scale_low) * LOW_PRODUCT_W'(first_entry_q);
      first_high_1  <= HIGH_PRODUCT_W'(scale_high) * HIGH_PRODUCT_W'(first_entry_q);
      last_low_1    <= LOW_PRODUCT_W'(scale_low) * LOW_PRODUCT_W'(last_entry_q);
      last_high_1   <= HIGH_PRODUCT_W'(scale_high) * HIGH_PRODUCT_W'(last_entry_q);

      trial_q[2]    <= trial_q[1];
      first_low_2   <= (ENTRY_W + 1)'(({1'b0, first_low_1} + ROUND_HALF) >> SCALE_LOW_W);
      first_high_2  <= first_high_1;
      last_low_2    <= (ENTRY_W + 1)'(({1'b0, last_low_1} + ROUND_HALF) >> SCALE_LOW_W);
      last_high_2   <= last_high_1;

      // delta = (k.u + 2^15) >> 16, of which 13 bits are gone with the low part
      trial_q[3]    <= trial_q[2];
      first_delay_3 <= first_sum[DELAY_W+2:3];
      first_over_3  <= |(first_sum >> (DELAY_W + 3));
      last_delay_3  <= last_sum[DELAY_W+2:3];
      last_over_3   <= |(last_sum >> (DELAY_W + 3));

      trial_q[4]    <= trial_q[3];
      over_4        <= first_over_3 | last_over_3;
      if (first_delay_3 >= last_delay_3) begin
        largest_4 <= first_delay_3;
        least_4   <= last_delay_3;
        span_4    <= first_delay_3 - last_delay_3;
      end else begin
        largest_4 <= last_delay_3;
        least_4   <= first_delay_3;
        span_4    <= last_delay_3 - first_delay_3;
      end

      // B_d/8 = ceil((span + E_W)/8) and n_d = floor(span/8) + 2
      trial_q[5]   <= trial_q[4];
      largest_5    <= largest_4;
      least_5      <= least_4;
      over_5       <= over_4;
      ring_words_5 <= RING_W'(((DELAY_W + 1)'(span_4) + (DELAY_W + 1)'(ring_extra_q)) >> 3);
      updates_5    <= RING_W'(span_4 >> 3) + RING_W'(2);
    end
  end

  // X adds 2n_d + W + 5 per trial and V + 32 + Q per group to 64 + Q
  always_ff @(posedge clk) begin
    if (pass_start) begin
      ring_base_q  <= ring_first_q;
      work_q       <= WORK_W'(64) + WORK_W'(store_words_q);
      delay_over_q <= 1'b0;
    end else if (valid_q[5] && advance) begin
      ring_base_q <= ring_base_q + SUM_W'(ring_words_5);
      work_q       <= work_q + WORK_W'({updates_5, 1'b0}) + WORK_W'(trial_work_q)
                    + ((trial_q[5][3:0] == '0) ? group_work_q : '0);
      delay_over_q <= delay_over_q | over_5;
    end
  end

  // VERDICT
  // Checks in the order of the reason codes, the first failure wins.
  logic                              channels_ok_q;
  logic                              diode_ok_q;
  logic                              fit_ok_q;
  logic               [BUDGET_W-1:0] work_scaled_q;  // 16(X + 2)
  logic                              verdict_q;
  kfs_search_reason_e                verdict_reason_q;

  always_ff @(posedge clk) begin
    if (admit_start) begin
      channels_ok_q <= curve_count == channels_next;
      diode_ok_q    <= ~(diode_enable & (diode_period != '0) & (diode_on != '0)
                         & (diode_on < diode_period));
    end
    if (admit_state_q == ADMIT_DECIDE && !decide_q) begin
      fit_ok_q      <= ring_base_q <= SUM_W'(REGION_END);
      work_scaled_q <= BUDGET_W'(work_q + WORK_W'(2)) << 4;
    end
  end

  always_comb begin
    if (!channels_ok_q) begin
      reason_next = SEARCH_REFUSED_CHANNELS;
    end else if (decreasing_q ? rises_q : falls_q) begin
      reason_next = SEARCH_REFUSED_CURVE;
    end else if (!diode_ok_q) begin
      reason_next = SEARCH_REFUSED_DIODE;
    end else if (delay_over_q) begin
      reason_next = SEARCH_REFUSED_DELAY;
    end else if (!fit_ok_q) begin
      reason_next = SEARCH_REFUSED_FIT;
    end else if (!(work_scaled_q <= budget_q)) begin
      reason_next = SEARCH_REFUSED_RATE;
    end else begin
      reason_next = SEARCH_ADMITTED;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_q        <= 1'b0;
      verdict_reason_q <= SEARCH_ADMITTED;
    end else begin
      verdict_q <= refuse_now | (~admit_abandon & (admit_state_q == ADMIT_DECIDE) & decide_q);
      if (refuse_now) begin
        verdict_reason_q <= SEARCH_REFUSED_FILTERBANK;
      end else if (admit_state_q == ADMIT_DECIDE && decide_q) begin
        verdict_reason_q <= reason_next;
      end
    end
  end

  // A run_end mark in the cycle of the pulse abandons the verdict as well.
  assign verdict = verdict_q & ~admit_abandon;
  assign verdict_reason = verdict_reason_q;

  // STATE WRITES
  logic                   write_valid_q;
  logic [WORD_ADDR_W-1:0] write_address_q;
  logic [           12:0] write_base_q;
  logic [     RING_W-1:0] write_ring_q;
  logic [    DELAY_W-1:0] write_largest_q;
  logic [    DELAY_W-1:0] write_least_q;
  logic                   ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      ready_q       <= 1'b0;
    end else if (admit_abandon || admit_start) begin
      write_valid_q <= 1'b0;
      ready_q       <= 1'b0;
    end else begin
      if (advance) begin
        write_valid_q <= write_pass & valid_q[5];
      end
      if (admit_state_q == ADMIT_DONE && state_write && state_grant) begin
        ready_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      write_address_q <= state_first_q + WORD_ADDR_W'({trial_q[5], 1'b0});
      write_base_q    <= 13'(ring_base_q);
      write_ring_q    <= ring_words_5;
      write_largest_q <= largest_5;
      write_least_q   <= least_5;
    end
  end

  always_comb begin
    state_wdata = '0;
    state_wdata[A_BASE+:13] = write_base_q;
    state_wdata[A_RING+:RING_W] = write_ring_q;
    state_wdata[A_DELAY+:DELAY_W] = write_largest_q;
    state_wdata[A_LEAST+:DELAY_W] = write_least_q;
  end

  assign state_write   = write_valid_q & ~admit_abandon;
  assign state_address = write_address_q;
  assign state_ready   = ready_q;

endmodule
