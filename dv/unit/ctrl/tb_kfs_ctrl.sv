// Unit testbench for kfs_ctrl with stub units and an APB host.
module tb_kfs_ctrl;
  import kfs_pkg::*;

  localparam int unsigned LOG2_POINTS = 10;
  localparam int unsigned FRAME_CYCLES = 1 << (LOG2_POINTS - 3);
  localparam int unsigned PIPE_LATENCY = 300;  // ingress to filterbank in the stub chain
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int NEVER = 1_000_000;  // stub delay of a unit that does not answer

  // REGISTER ADDRESSES
  localparam logic [15:0] ID = 16'h0000;
  localparam logic [15:0] BUILD = 16'h0004;
  localparam logic [15:0] CONTROL = 16'h0008;
  localparam logic [15:0] STATUS = 16'h000C;
  localparam logic [15:0] COMMIT_LO = 16'h0010;
  localparam logic [15:0] COMMIT_HI = 16'h0014;
  localparam logic [15:0] CONFIG_COUNT = 16'h0018;
  localparam logic [15:0] IRQ_STATUS = 16'h0020;
  localparam logic [15:0] IRQ_ENABLE = 16'h0024;
  localparam logic [15:0] FFT_OVERFLOW = 16'h0028;
  localparam logic [15:0] FFT_SHIFT = 16'h0100;
  localparam logic [15:0] STOKES_SHIFT = 16'h0104;
  localparam logic [15:0] SK_M = 16'h0108;
  localparam logic [15:0] SK_S2_SHIFT = 16'h010C;
  localparam logic [15:0] SK_T_LO = 16'h0110;
  localparam logic [15:0] SK_T_HI = 16'h0114;
  localparam logic [15:0] INTEG_LENGTH = 16'h0118;
  localparam logic [15:0] FB_CONTROL = 16'h011C;
  localparam logic [15:0] FB_TIME_SUM = 16'h0120;
  localparam logic [15:0] DIODE_CONTROL = 16'h0124;
  localparam logic [15:0] DIODE_PERIOD = 16'h0128;
  localparam logic [15:0] DIODE_ON = 16'h012C;
  localparam logic [15:0] SOURCE_CONTROL = 16'h0130;
  localparam logic [15:0] SOURCE_TONE_STEP = 16'h0134;
  localparam logic [15:0] SEARCH_CONTROL = 16'h0138;
  localparam logic [15:0] SEARCH_K0 = 16'h013C;
  localparam logic [15:0] SEARCH_DK = 16'h0140;
  localparam logic [15:0] SEARCH_THRESHOLD = 16'h0144;
  localparam logic [15:0] INGRESS_CONTROL = 16'h0200;
  localparam logic [15:0] HISTOGRAM_CYCLES = 16'h0204;
  localparam logic [15:0] HISTOGRAM_CONTROL = 16'h0208;
  localparam logic [15:0] RING0 = 16'h0300;
  localparam logic [15:0] RING1 = 16'h0340;
  localparam logic [15:0] STAT = 16'h0400;
  localparam logic [15:0] PPS_PERIOD = 16'h0500;
  localparam logic [15:0] PPS_TOLERANCE = 16'h0504;
  localparam logic [15:0] PPS_LATCH_SPECTRUM_LO = 16'h0508;
  localparam logic [15:0] PPS_LATCH_SPECTRUM_HI = 16'h050C;
  localparam logic [15:0] PPS_LATCH_OFFSET = 16'h0510;
  localparam logic [15:0] PPS_LATCH_COUNT = 16'h0514;
  localparam logic [15:0] PPS_COUNT = 16'h0518;
  localparam logic [15:0] PFB_COEF_INDEX = 16'h0600;
  localparam logic [15:0] PFB_COEF_DATA = 16'h0604;
  localparam logic [15:0] FB_GAIN_INDEX = 16'h0608;
  localparam logic [15:0] FB_GAIN_DATA = 16'h060C;
  localparam logic [15:0] HISTOGRAM_INDEX = 16'h0610;
  localparam logic [15:0] HISTOGRAM_DATA = 16'h0614;
  localparam logic [15:0] SEARCH_CURVE_INDEX = 16'h0618;
  localparam logic [15:0] SEARCH_CURVE_DATA = 16'h061C;
  localparam logic [15:0] SEARCH_STATUS = 16'h0700;
  localparam logic [15:0] SEARCH_CURVE_COUNT = 16'h0704;
  localparam logic [15:0] CANDIDATE_LEVEL = 16'h0708;
  localparam logic [15:0] CANDIDATE_DATA0 = 16'h0710;
  localparam logic [15:0] CANDIDATE_DATA1 = 16'h0714;
  localparam logic [15:0] CANDIDATE_DATA2 = 16'h0718;
  localparam logic [15:0] CANDIDATE_DATA3 = 16'h071C;
  localparam logic [15:0] STAT_CANDIDATES_DROPPED = 16'h0438;
  localparam int STAT_COUNTERS = 15;

  localparam logic [31:0] CMD_START = 32'h1;
  localparam logic [31:0] CMD_START_PPS = 32'h2;
  localparam logic [31:0] CMD_STOP = 32'h4;
  localparam logic [31:0] CMD_ARM = 32'h8;
  localparam logic [31:0] CMD_STATS_CLEAR = 32'h100;

  // Status and interrupt bits as the interface note gives them
  localparam int S_RUN_ACTIVE = 0;
  localparam int S_START_PENDING = 1;
  localparam int S_PPS_START_ARMED = 2;
  localparam int S_INGRESS_RUNNING = 3;
  localparam int S_CHAIN_BUSY = 4;
  localparam int S_COMMIT_PENDING = 5;
  localparam int S_COMMIT_ARMED = 6;
  localparam int S_COMMIT_TAKEN = 7;
  localparam int S_LATE_ARM = 8;
  localparam int S_PPS_LOCKED = 9;
  localparam int S_AXI_HALTED = 10;
  localparam int S_START_LOADING = 11;

  localparam int I_RING0 = 0;
  localparam int I_RING1 = 1;
  localparam int I_COMMIT_DONE = 2;
  localparam int I_LATE_ARM = 3;
  localparam int I_PPS_MISSING = 4;
  localparam int I_PPS_DOUBLED = 5;
  localparam int I_PPS_ACCEPTED = 6;
  localparam int I_AXI_ERROR = 7;
  localparam int I_RECORD_DROPPED = 8;
  localparam int I_FFT_OVERFLOW = 9;
  localparam int I_SEARCH_REFUSED = 10;
  localparam int I_CANDIDATE = 11;

  localparam logic [31:0] FFT_SHIFT_RESET = 32'h0001_5554;
  localparam logic [31:0] SEARCH_CONTROL_RESET = 32'h0804_0880;  // W 8, a 8, groups 4, H_c 8
  localparam logic [31:0] SEARCH_DK_RESET = 32'd16;
  localparam logic [31:0] SEARCH_THRESHOLD_RESET = 32'h0800;
  localparam int QUEUE_DEPTH = 64;

  // CLOCK, RESET, CYCLE COUNT
  logic clk = 1'b0;
  logic rst_n;
  logic rst_sync_n;
  int   cycle = 0;
  int   errors = 0;

  always #1.3 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  kfs_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // DUT SIGNALS
  logic                                           psel = 1'b0;
  logic                                           penable = 1'b0;
  logic                                           pwrite = 1'b0;
  logic               [     APB_ADDR_W-1:0]       paddr = '0;
  logic               [     APB_DATA_W-1:0]       pwdata = '0;
  logic               [                3:0]       pstrb = 4'hF;
  logic               [                2:0]       pprot = 3'd0;
  logic               [     APB_DATA_W-1:0]       prdata;
  logic                                           pready;
  logic                                           pslverr;
  logic                                           pps = 1'b0;
  logic                                           irq;

  kfs_cfg_t                                       cfg;
  kfs_ingress_live_t                              live;
  kfs_ring_cfg_t      [          RINGS-1:0]       ring;
  logic                                           start;
  logic                                           stop;
  logic                                           armed;
  logic               [     SPECTRUM_W-1:0]       armed_spectrum;
  logic               [    PPS_COUNT_W-1:0]       time_pps_count;
  logic               [SAMPLE_OFFSET_W-1:0]       time_sample_offset;
  kfs_table_req_t                                 table_req;

  logic                                           ingress_running;
  logic               [     SPECTRUM_W-1:0]       ingress_spectrum;
  logic                                           commit_taken;
  logic               [ CONFIG_COUNT_W-1:0]       ingress_config_count;
  logic                                           spectrum_event;
  logic                                           zero_filled_event = 1'b0;
  logic               [                4:0]       overrange_event = '0;
  logic                                           pattern_error_event = 1'b0;
  kfs_table_rsp_t                                 ingress_rsp;
  kfs_table_rsp_t                                 pfb_rsp;
  kfs_table_rsp_t                                 filterbank_rsp;
  logic               [ FFT_STAGES_MAX-1:0]       fft_overflow = '0;
  logic                                           spectrum_overflow = 1'b0;
  logic                                           saturation_event = 1'b0;
  logic               [                4:0]       flagged_event = '0;
  logic               [ CONFIG_COUNT_W-1:0]       filterbank_config_count;
  logic               [          RINGS-1:0][31:0] dma_head = {32'h0000_4560, 32'h0000_1230};
  logic               [          RINGS-1:0]       dma_irq = '0;
  logic               [          RINGS-1:0]       published_event = '0;
  logic               [          RINGS-1:0]       dropped_event = '0;
  logic                                           axi_error_event = 1'b0;
  logic                                           axi_halted = 1'b0;
  logic                                           chain_busy;

  logic                                           dedisp_stopped;
  logic               [               12:0]       curve_count;
  logic                                           candidate_pop;
  kfs_table_rsp_t                                 dedisp_rsp;
  kfs_search_entry_t                              candidate_head = '0;
  logic               [                6:0]       candidate_level = '0;
  logic                                           candidate_event;
  logic                                           candidate_dropped_event;
  logic                                           refused_event = 1'b0;
  logic                                           searching = 1'b0;
  kfs_search_reason_e                             search_reason = SEARCH_ADMITTED;

  kfs_ctrl #(
      .LOG2_POINTS(LOG2_POINTS)
  ) dut (
      .clk                             (clk),
      .rst_n                           (rst_sync_n),
      .apb_psel                        (psel),
      .apb_penable                     (penable),
      .apb_pwrite                      (pwrite),
      .apb_paddr                       (paddr),
      .apb_pwdata                      (pwdata),
      .apb_pstrb                       (pstrb),
      .apb_pprot                       (pprot),
      .apb_prdata                      (prdata),
      .apb_pready                      (pready),
      .apb_pslverr                     (pslverr),
      .pps                             (pps),
      .irq                             (irq),
      .ctrl_units_cfg                  (cfg),
      .ctrl_ingress_live               (live),
      .ctrl_dma_ring                   (ring),
      .ctrl_ingress_start              (start),
      .ctrl_ingress_stop               (stop),
      .ctrl_ingress_commit_armed       (armed),
      .ctrl_ingress_commit_spectrum    (armed_spectrum),
      .ctrl_ingress_pps_count          (time_pps_count),
      .ctrl_ingress_sample_offset      (time_sample_offset),
      .ctrl_units_table_req            (table_req),
      .ingress_ctrl_running            (ingress_running),
      .ingress_ctrl_spectrum           (ingress_spectrum),
      .ingress_ctrl_commit_taken       (commit_taken),
      .ingress_ctrl_config_count       (ingress_config_count),
      .ingress_ctrl_spectrum_event     (spectrum_event),
      .ingress_ctrl_zero_filled_event  (zero_filled_event),
      .ingress_ctrl_overrange_event    (overrange_event),
      .ingress_ctrl_pattern_error_event(pattern_error_event),
      .ingress_ctrl_table_rsp          (ingress_rsp),
      .pfb_ctrl_table_rsp              (pfb_rsp),
      .filterbank_ctrl_table_rsp       (filterbank_rsp),
      .fft_ctrl_overflow               (fft_overflow),
      .fft_ctrl_spectrum_overflow      (spectrum_overflow),
      .stokes_ctrl_saturation_event    (saturation_event),
      .sk_ctrl_flagged_event           (flagged_event),
      .filterbank_ctrl_config_count    (filterbank_config_count),
      .dma_ctrl_head                   (dma_head),
      .dma_ctrl_irq                    (dma_irq),
      .dma_ctrl_published_event        (published_event),
      .dma_ctrl_dropped_event          (dropped_event),
      .dma_ctrl_axi_error_event        (axi_error_event),
      .dma_ctrl_axi_halted             (axi_halted),
      .chain_busy                      (chain_busy),
      .ctrl_dedisp_stopped             (dedisp_stopped),
      .ctrl_dedisp_curve_count         (curve_count),
      .ctrl_dedisp_pop                 (candidate_pop),
      .dedisp_ctrl_table_rsp           (dedisp_rsp),
      .dedisp_ctrl_head                (candidate_head),
      .dedisp_ctrl_level               (candidate_level),
      .dedisp_ctrl_candidate_event     (candidate_event),
      .dedisp_ctrl_dropped_event       (candidate_dropped_event),
      .dedisp_ctrl_refused_event       (refused_event),
      .dedisp_ctrl_searching           (searching),
      .dedisp_ctrl_reason              (search_reason)
  );

  // CHECKS
  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  task automatic check_equal(input logic [63:0] actual, input logic [63:0] expected,
                             input string message);
    if (actual !== expected) begin
      errors++;
      $display("ERROR cycle %0d: %s: got 0x%0h expected 0x%0h", cycle, message, actual, expected);
    end
  endtask

  // STUB INGRESS
  // Frames of FRAME_CYCLES cycles from the cycle after the start pulse. The
  // commit decision for a frame is made on its first cycle, and the config
  // count output follows one cycle after a take.
  logic               stub_running = 1'b0;
  int unsigned        stub_frame_cycle = 0;
  longint             stub_spectrum = 0;
  logic               stub_stop_pending = 1'b0;
  logic        [15:0] stub_count = '0;
  logic               frame_begin;

  assign frame_begin = stub_running && (stub_frame_cycle == 0);
  assign commit_taken = frame_begin && armed && (armed_spectrum == stub_spectrum[SPECTRUM_W-1:0]);
  assign ingress_running = stub_running;
  assign ingress_spectrum = stub_running ? SPECTRUM_W'(stub_spectrum + 1) : '0;
  assign spectrum_event = frame_begin;

  // Filterbank stub follows each frame's count PIPE_LATENCY cycles later,
  // except for the first fb_skip frames of a run, as in the PFB warm-up
  bit            fb_follow = 1'b1;
  longint        fb_skip = 0;
  int            fb_due_cycle                                                            [$];
  logic   [15:0] fb_due_count                                                            [$];
  logic   [15:0] fb_count = '0;
  int            drain_left = 0;
  logic          fb_pending_q = 1'b0;  // queue not empty, updated like a flop
  logic          busy_hold = 1'b0;  // holds the chain busy while stopped, for edge cases

  assign ingress_config_count    = stub_count;
  assign filterbank_config_count = fb_count;
  assign chain_busy              = stub_running || fb_pending_q || (drain_left != 0) || busy_hold;

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      stub_running      <= 1'b0;
      stub_frame_cycle  <= 0;
      stub_spectrum     <= 0;
      stub_stop_pending <= 1'b0;
      stub_count        <= '0;
      fb_count          <= '0;
      fb_due_cycle.delete();
      fb_due_count.delete();
      fb_pending_q <= 1'b0;
      drain_left   <= 0;
    end else begin
      if (drain_left != 0) drain_left <= drain_left - 1;
      if (fb_due_cycle.size() != 0 && fb_due_cycle[0] <= cycle) begin
        if (fb_follow) fb_count <= fb_due_count[0];
        void'(fb_due_cycle.pop_front());
        void'(fb_due_count.pop_front());
      end
      if (frame_begin && stub_spectrum >= fb_skip) begin
        fb_due_cycle.push_back(cycle + PIPE_LATENCY);
        fb_due_count.push_back(commit_taken ? stub_count + 16'd1 : stub_count);
      end
      // The queue changes at once, so the busy term is taken from a registered copy
      fb_pending_q <= fb_due_cycle.size() != 0;
      if (commit_taken) stub_count <= stub_count + 16'd1;
      if (start) begin
        stub_running      <= 1'b1;
        stub_frame_cycle  <= 0;
        stub_spectrum     <= 0;
        stub_stop_pending <= 1'b0;
        stub_count        <= stub_count + 16'd1;
      end else if (stub_running) begin
        if (stop) stub_stop_pending <= 1'b1;
        if (stub_frame_cycle == FRAME_CYCLES - 1) begin
          stub_frame_cycle <= 0;
          if (stub_stop_pending || stop) begin
            stub_running <= 1'b0;
            drain_left   <= 20;
          end else begin
            stub_spectrum <= stub_spectrum + 1;
          end
        end else begin
          stub_frame_cycle <= stub_frame_cycle + 1;
        end
      end
    end
  end

  // STUB TABLE RESPONDERS
  int table_delay = 3;
  bit [3:0] table_refuse = '0;
  logic [31:0] table_memory[4][int];
  bit curve_rule = 1'b0;  // the search unit refuses curve writes unless stopped
  bit curve_stopped_seen;  // ctrl_dedisp_stopped in the request's first cycle
  int curve_first_cycle;
  int table_wait = 0;
  bit table_answered = 1'b0;
  int table_requests = 0;

  // A late answer, driven in cycle late_cycle whatever the port shows
  int late_cycle = -1;
  kfs_table_rsp_t late_answer;
  kfs_table_id_e late_unit;

  always @(posedge clk) begin
    ingress_rsp    <= '0;
    pfb_rsp        <= '0;
    filterbank_rsp <= '0;
    dedisp_rsp     <= '0;
    if (cycle + 1 == late_cycle) begin
      unique case (late_unit)
        TABLE_PFB_COEF: pfb_rsp <= late_answer;
        TABLE_FB_GAIN: filterbank_rsp <= late_answer;
        TABLE_SEARCH_CURVE: dedisp_rsp <= late_answer;
        default: ingress_rsp <= late_answer;
      endcase
    end
    if (!table_req.valid) begin
      table_wait     <= 0;
      table_answered <= 1'b0;
    end else if (!table_answered) begin
      if (table_wait == 0) begin
        table_requests <= table_requests + 1;
        if (table_req.table_id == TABLE_SEARCH_CURVE) begin
          curve_stopped_seen = dedisp_stopped;
          curve_first_cycle  = cycle;
        end
      end
      if (table_wait == table_delay) begin
        kfs_table_rsp_t answer;
        int unit;
        bit refuse;
        unit   = int'(table_req.table_id);
        refuse = table_refuse[unit];
        if (curve_rule && table_req.table_id == TABLE_SEARCH_CURVE && table_req.write) begin
          refuse = refuse || !curve_stopped_seen;
        end
        answer.done  = 1'b1;
        answer.error = refuse;
        answer.tag   = table_req.tag;
        answer.rdata = 32'hDEAD_0000 | 32'(table_req.index);
        if (!refuse) begin
          if (table_req.write) begin
            table_memory[unit][int'(table_req.index)] = table_req.wdata;
          end else if (table_memory[unit].exists(int'(table_req.index))) begin
            answer.rdata = table_memory[unit][int'(table_req.index)];
          end
        end
        unique case (table_req.table_id)
          TABLE_PFB_COEF: pfb_rsp <= answer;
          TABLE_FB_GAIN: filterbank_rsp <= answer;
          TABLE_HISTOGRAM: ingress_rsp <= answer;
          TABLE_SEARCH_CURVE: dedisp_rsp <= answer;
        endcase
        table_answered <= 1'b1;
      end
      table_wait <= table_wait + 1;
    end
  end

  // STUB CANDIDATE QUEUE
  // Queue behaviour of the Transient search note: a pop in cycle a shows the
  // next head from a+1, a push in cycle p is counted from p+1, and a pop and a
  // push in one cycle act as the pop followed by the push.
  kfs_search_entry_t candidate_queue     [$];
  logic              push_request = 1'b0;
  kfs_search_entry_t push_entry = '0;

  assign candidate_event = push_request && (candidate_level < 7'(QUEUE_DEPTH) || candidate_pop);
  assign candidate_dropped_event = push_request && !candidate_event;

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      candidate_queue.delete();
      candidate_level <= '0;
      candidate_head  <= '0;
    end else begin
      if (candidate_pop && candidate_queue.size() != 0) void'(candidate_queue.pop_front());
      if (candidate_event) candidate_queue.push_back(push_entry);
      candidate_level <= 7'(candidate_queue.size());
      candidate_head  <= candidate_queue.size() != 0 ? candidate_queue[0] : '0;
    end
  end

  // STOPPED AND IDLE MODEL
  // STATUS bits 0 to 2 are set by an accepted START or START_PPS and cleared by
  // a STOP or a reset, each from the cycle after its access cycle. Bits 3 and 4
  // are the stub chain's own outputs.
  bit run_busy_old = 1'b0;
  bit run_busy_new = 1'b0;
  int run_busy_change = 0;
  bit stopped_model[int];

  function automatic bit run_busy_at(input int at);
    return at > run_busy_change ? run_busy_new : run_busy_old;
  endfunction

  function automatic void run_busy_set(input int access_cycle, input bit value);
    run_busy_old    = run_busy_at(access_cycle);
    run_busy_new    = value;
    run_busy_change = access_cycle;
  endfunction

  function automatic bit stopped_idle_at(input int at);
    return stopped_model.exists(at) ? stopped_model[at] : 1'b0;
  endfunction

  // The first cycle out of reset has no cycle before it to compare with
  bit released_q = 1'b0;
  int pop_cycles[$];
  int stopped_errors = 0;

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) released_q <= 1'b0;
    else released_q <= 1'b1;
  end

  always @(negedge clk) begin
    if (!rst_sync_n) run_busy_set(cycle - 1, 1'b0);
    stopped_model[cycle] = !run_busy_at(cycle) && !ingress_running && !chain_busy;
    if (candidate_pop) pop_cycles.push_back(cycle);
    if (rst_sync_n && released_q && dedisp_stopped !== stopped_idle_at(cycle - 1)) begin
      stopped_errors++;
      errors++;
      if (stopped_errors <= 5) begin
        $display(
            "ERROR cycle %0d: ctrl_dedisp_stopped %0b, stopped and idle in the cycle before %0b",
            cycle, dedisp_stopped, stopped_idle_at(cycle - 1));
      end
    end
  end

  // EVENT MONITOR
  int start_cycles[$];
  int stop_cycles[$];
  int taken_cycles[$];
  int histogram_start_cycles[$];
  logic [15:0] start_counts[$];  // ingress count in each start cycle
  bit watch_idle = 1'b0;
  int first_idle_cycle = -1;
  bit pready_in_reset = 1'b0;
  int last_request_cycle = 0;

  always @(negedge clk) begin
    if (start) begin
      start_cycles.push_back(cycle);
      start_counts.push_back(ingress_config_count);
    end
    if (stop) stop_cycles.push_back(cycle);
    if (commit_taken) taken_cycles.push_back(cycle);
    if (live.histogram_start) histogram_start_cycles.push_back(cycle);
    if (!rst_sync_n && pready) pready_in_reset = 1'b1;
    if (table_req.valid) last_request_cycle = cycle;
    if (watch_idle && first_idle_cycle < 0 && !chain_busy && !ingress_running) begin
      first_idle_cycle = cycle;
    end
  end

  // APB HOST
  // Setup phase in the cycle after the call's first clock edge, access phase
  // in the next one, then wait for PREADY.
  int last_access_cycle;
  int access_begin_cycle;
  int data3_access_cycles[$];  // access cycles of completed CANDIDATE_DATA3 reads

  // Leaves PSEL high after the access cycle, so a transfer can follow back to back
  task automatic apb_phases(input bit write, input logic [15:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data,
                            output logic error);
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= data;
    pstrb   <= write ? strobe : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    @(negedge clk);
    access_begin_cycle = cycle;
    while (!pready) begin
      @(posedge clk);
      @(negedge clk);
    end
    read_data         = prdata;
    error             = pslverr;
    last_access_cycle = cycle;
    if (!write && address == CANDIDATE_DATA3) data3_access_cycles.push_back(cycle);
    if (write && address == CONTROL && !pslverr) begin
      if (data[2]) run_busy_set(cycle, 1'b0);
      else if (data[1:0] != 2'b00) run_busy_set(cycle, 1'b1);
    end
  endtask

  task automatic apb_transfer(input bit write, input logic [15:0] address, input logic [31:0] data,
                              input logic [3:0] strobe, output logic [31:0] read_data,
                              output logic error);
    apb_phases(write, address, data, strobe, read_data, error);
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  // A transfer, then a read whose setup phase is the cycle after the first
  // transfer's access cycle. Returns the read's data and access cycle.
  task automatic apb_then_read(input bit write, input logic [15:0] address, input logic [31:0] data,
                               input logic [15:0] read_address, output logic [31:0] first_data,
                               output logic [31:0] read_data, output int read_cycle);
    logic error;
    int   first_cycle;
    apb_phases(write, address, data, 4'hF, first_data, error);
    check(!error, $sformatf("back-to-back transfer at 0x%04h refused", address));
    first_cycle = last_access_cycle;
    apb_transfer(1'b0, read_address, 32'd0, 4'h0, read_data, error);
    check(!error, $sformatf("back-to-back read of 0x%04h refused", read_address));
    read_cycle = last_access_cycle;
    check_equal(64'(read_cycle), 64'(first_cycle + 2), "access cycle of a back-to-back read");
  endtask

  task automatic write_register(input logic [15:0] address, input logic [31:0] data,
                                input bit expect_error = 1'b0);
    logic [31:0] unused;
    logic        error;
    apb_transfer(1'b1, address, data, 4'hF, unused, error);
    @(negedge clk);
    check(error == expect_error, $sformatf(
          "write 0x%04h = 0x%08h PSLVERR %0b, expected %0b", address, data, error, expect_error));
  endtask

  task automatic read_register(input logic [15:0] address, output logic [31:0] data,
                               input bit expect_error = 1'b0);
    logic error;
    apb_transfer(1'b0, address, 32'd0, 4'h0, data, error);
    check(error == expect_error, $sformatf(
          "read 0x%04h PSLVERR %0b, expected %0b", address, error, expect_error));
  endtask

  task automatic expect_register(input logic [15:0] address, input logic [31:0] expected,
                                 input string name);
    logic [31:0] data;
    read_register(address, data);
    check_equal(64'(data), 64'(expected), name);
  endtask

  task automatic expect_status_bit(input int bit_index, input bit value, input string name);
    logic [31:0] data;
    read_register(STATUS, data);
    check(data[bit_index] == value, $sformatf(
          "STATUS.%s is %0b, expected %0b (0x%08h)", name, data[bit_index], value, data));
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Returns when the given cycle has begun (after its clock edge)
  task automatic wait_until_cycle(input int target);
    while (cycle < target) @(negedge clk);
  endtask

  // Transfer whose access phase is exactly in cycle target
  task automatic write_at_cycle(input int target, input logic [15:0] address,
                                input logic [31:0] data, output logic error);
    logic [31:0] unused;
    wait_until_cycle(target - 2);
    apb_transfer(1'b1, address, data, 4'hF, unused, error);
    @(negedge clk);
    check(last_access_cycle == target, $sformatf(
          "access at cycle %0d, wanted %0d", last_access_cycle, target));
  endtask


  task automatic pps_pin_at(input int pin_cycle);
    wait_until_cycle(pin_cycle - 1);
    @(posedge clk);
    pps <= 1'b1;
    repeat (4) @(posedge clk);
    pps <= 1'b0;
  endtask

  task automatic wait_idle();
    int guard = 0;
    while (chain_busy && guard < 5000) begin
      @(posedge clk);
      guard++;
    end
    check(!chain_busy, "chain did not go idle");
    wait_cycles(2);
  endtask

  task automatic stop_and_drain();
    write_register(CONTROL, CMD_STOP);
    wait_idle();
  endtask

  task automatic start_run(output int start_cycle);
    int starts_before;
    starts_before = start_cycles.size();
    write_register(CONTROL, CMD_START);
    wait_cycles(2);
    check(start_cycles.size() == starts_before + 1, "no start pulse");
    start_cycle = start_cycles[$];
  endtask

  function automatic int frame_begin_cycle(input int start_cycle, input int spectrum);
    return start_cycle + 1 + spectrum * FRAME_CYCLES;
  endfunction

  // Polls STATUS as software does before an ARM that follows a start
  task automatic wait_start_loaded();
    logic [31:0] data;
    int          guard = 0;
    do begin
      read_register(STATUS, data);
      guard++;
    end while (data[S_START_LOADING] && guard < 500);
    check(!data[S_START_LOADING], "START_LOADING did not clear");
  endtask

  task automatic read_at_cycle(input int target, input logic [15:0] address,
                               output logic [31:0] data);
    logic error;
    wait_until_cycle(target - 2);
    apb_transfer(1'b0, address, 32'd0, 4'h0, data, error);
    check(!error && last_access_cycle == target, $sformatf(
          "read at cycle %0d, wanted %0d", last_access_cycle, target));
  endtask

  // RESET VALUES AND ACCESS
  task automatic test_reset_values();
    logic [31:0] data;
    $display("test: reset values");
    expect_register(ID, 32'h4B46_0100, "ID");
    expect_register(BUILD, LOG2_POINTS, "BUILD");
    expect_register(CONTROL, 32'd0, "CONTROL");
    expect_register(STATUS, 32'd0, "STATUS");
    expect_register(COMMIT_LO, 32'd0, "COMMIT_LO");
    expect_register(COMMIT_HI, 32'd0, "COMMIT_HI");
    expect_register(CONFIG_COUNT, 32'd0, "CONFIG_COUNT");
    expect_register(IRQ_STATUS, 32'd0, "IRQ_STATUS");
    expect_register(IRQ_ENABLE, 32'd0, "IRQ_ENABLE");
    expect_register(FFT_OVERFLOW, 32'd0, "FFT_OVERFLOW");
    expect_register(FFT_SHIFT, FFT_SHIFT_RESET, "FFT_SHIFT");
    expect_register(STOKES_SHIFT, 32'd17, "STOKES_SHIFT");
    expect_register(SK_M, 32'd64, "SK_M");
    expect_register(SK_S2_SHIFT, 32'd10, "SK_S2_SHIFT");
    expect_register(SK_T_LO, 32'd0, "SK_T_LO");
    expect_register(SK_T_HI, 32'hFFFF, "SK_T_HI");
    expect_register(INTEG_LENGTH, 32'd1024, "INTEG_LENGTH");
    expect_register(FB_CONTROL, 32'd0, "FB_CONTROL");
    expect_register(FB_TIME_SUM, 32'd1, "FB_TIME_SUM");
    expect_register(DIODE_CONTROL, 32'd0, "DIODE_CONTROL");
    expect_register(DIODE_PERIOD, 32'd64, "DIODE_PERIOD");
    expect_register(DIODE_ON, 32'd32, "DIODE_ON");
    expect_register(SOURCE_CONTROL, 32'd0, "SOURCE_CONTROL");
    expect_register(SOURCE_TONE_STEP, 32'd0, "SOURCE_TONE_STEP");
    expect_register(SEARCH_CONTROL, SEARCH_CONTROL_RESET, "SEARCH_CONTROL");
    expect_register(SEARCH_K0, 32'd0, "SEARCH_K0");
    expect_register(SEARCH_DK, SEARCH_DK_RESET, "SEARCH_DK");
    expect_register(SEARCH_THRESHOLD, SEARCH_THRESHOLD_RESET, "SEARCH_THRESHOLD");
    expect_register(INGRESS_CONTROL, 32'h7F00, "INGRESS_CONTROL");
    expect_register(HISTOGRAM_CYCLES, 32'd65536, "HISTOGRAM_CYCLES");
    expect_register(HISTOGRAM_CONTROL, 32'd0, "HISTOGRAM_CONTROL");
    for (int r = 0; r < 2; r++) begin
      logic [15:0] base;
      base = r == 0 ? RING0 : RING1;
      expect_register(base + 16'h00, 32'd0, "RING_CONTROL");
      expect_register(base + 16'h04, 32'd0, "RING_BASE_LO");
      expect_register(base + 16'h08, 32'd0, "RING_BASE_HI");
      expect_register(base + 16'h0C, 32'd0, "RING_SIZE");
      expect_register(base + 16'h10, 32'd0, "RING_TAIL");
      expect_register(base + 16'h14, r == 0 ? 32'h1230 : 32'h4560, "RING_HEAD");
      expect_register(base + 16'h18, 32'd1, "RING_IRQ_COUNT");
      expect_register(base + 16'h1C, 32'd0, "RING_IRQ_TIMEOUT");
    end
    for (int i = 0; i < STAT_COUNTERS; i++)
      expect_register(STAT + 16'(4 * i), 32'd0, $sformatf("STAT %0d", i));
    expect_register(PPS_PERIOD, 32'd0, "PPS_PERIOD");
    expect_register(PPS_TOLERANCE, 32'd0, "PPS_TOLERANCE");
    expect_register(PPS_LATCH_SPECTRUM_LO, 32'd0, "PPS_LATCH_SPECTRUM_LO");
    expect_register(PPS_LATCH_SPECTRUM_HI, 32'd0, "PPS_LATCH_SPECTRUM_HI");
    expect_register(PPS_LATCH_OFFSET, 32'd0, "PPS_LATCH_OFFSET");
    expect_register(PPS_LATCH_COUNT, 32'd0, "PPS_LATCH_COUNT");
    expect_register(PPS_COUNT, 32'd0, "PPS_COUNT");
    expect_register(PFB_COEF_INDEX, 32'd0, "PFB_COEF_INDEX");
    expect_register(FB_GAIN_INDEX, 32'd0, "FB_GAIN_INDEX");
    expect_register(HISTOGRAM_INDEX, 32'd0, "HISTOGRAM_INDEX");
    expect_register(SEARCH_CURVE_INDEX, 32'd0, "SEARCH_CURVE_INDEX");
    expect_register(SEARCH_STATUS, 32'd0, "SEARCH_STATUS");
    expect_register(SEARCH_CURVE_COUNT, 32'd0, "SEARCH_CURVE_COUNT");
    expect_register(CANDIDATE_LEVEL, 32'd0, "CANDIDATE_LEVEL");
    expect_register(CANDIDATE_DATA0, 32'd0, "CANDIDATE_DATA0");
    expect_register(CANDIDATE_DATA1, 32'd0, "CANDIDATE_DATA1");
    expect_register(CANDIDATE_DATA2, 32'd0, "CANDIDATE_DATA2");
    expect_register(CANDIDATE_DATA3, 32'd0, "CANDIDATE_DATA3");
    check(pop_cycles.size() == 1 && pop_cycles[0] == last_access_cycle,
          "read of CANDIDATE_DATA3 on an empty queue without its pop pulse");
    check(
        curve_count == 13'd0 && !cfg.search_enable && cfg.search_widths == 4'd8
          && cfg.search_shift == 4'd8 && cfg.search_groups == 5'd4 && cfg.search_hold == 8'd8
          && cfg.search_k0 == 24'd0 && cfg.search_dk == 16'd16 && cfg.search_threshold == 16'h0800,
        "search settings at the ports after reset");
    check(!ring[0].enable && !ring[1].enable, "rings enabled after reset");
    check(!armed && !start && !stop && !irq, "control outputs active after reset");
    check(table_req.valid == 1'b0, "table request after reset");
    read_register(16'h001C, data, 1'b1);
  endtask

  typedef struct {
    logic [15:0] address;
    logic [31:0] mask;
  } rw_register_t;

  task automatic test_read_write();
    rw_register_t list[$];
    logic [31:0] values[$];
    $display("test: read/write access");
    list = '{
        '{COMMIT_LO, 32'hFFFF_FFFF},
        '{COMMIT_HI, 32'h0000_FFFF},
        '{IRQ_ENABLE, 32'h0000_0FFF},
        '{FFT_SHIFT, 32'h0001_FFFF},
        '{STOKES_SHIFT, 32'h1F},
        '{SK_M, 32'h1FF},
        '{SK_S2_SHIFT, 32'h1F},
        '{SK_T_LO, 32'hFFFF},
        '{SK_T_HI, 32'hFFFF},
        '{INTEG_LENGTH, 32'h1_FFFF},
        '{FB_CONTROL, 32'h001F_0371},
        '{FB_TIME_SUM, 32'h1FF},
        '{DIODE_CONTROL, 32'hFF01},
        '{DIODE_PERIOD, 32'hFFFF},
        '{DIODE_ON, 32'hFFFF},
        '{SOURCE_CONTROL, 32'h00FF_FF01},
        '{SOURCE_TONE_STEP, 32'hFFFF_FFFF},
        '{INGRESS_CONTROL, 32'hFF01},
        '{HISTOGRAM_CYCLES, 32'hFFFF_FFFF},
        '{PPS_TOLERANCE, 32'hFFFF},
        '{PFB_COEF_INDEX, 32'h000F_FFFF},
        '{FB_GAIN_INDEX, 32'h000F_FFFF},
        '{HISTOGRAM_INDEX, 32'h000F_FFFF},
        '{RING0 + 16'h04, 32'hFFFF_F000},
        '{RING0 + 16'h08, 32'hFFFF_FFFF},
        '{RING0 + 16'h0C, 32'hFFFF_F000},
        '{RING0 + 16'h10, 32'hFFFF_FFFF},
        '{RING0 + 16'h18, 32'hFFFF},
        '{RING0 + 16'h1C, 32'hFFFF_FFFF},
        '{RING1 + 16'h04, 32'hFFFF_F000},
        '{RING1 + 16'h08, 32'hFFFF_FFFF},
        '{RING1 + 16'h0C, 32'hFFFF_F000},
        '{RING1 + 16'h10, 32'hFFFF_FFFF},
        '{RING1 + 16'h18, 32'hFFFF},
        '{RING1 + 16'h1C, 32'hFFFF_FFFF},
        '{RING1 + 16'h00, 32'h1},
        '{RING0 + 16'h00, 32'h1},
        '{PPS_PERIOD, 32'hFFFF_FFFF},
        '{SEARCH_CONTROL, 32'hFF1F_0FF1},
        '{SEARCH_K0, 32'h00FF_FFFF},
        '{SEARCH_DK, 32'h0000_FFFF},
        '{SEARCH_THRESHOLD, 32'h0000_FFFF},
        '{SEARCH_CURVE_INDEX, 32'h000F_FFFF},
        '{SEARCH_CURVE_COUNT, 32'h0000_1FFF}
    };
    foreach (list[i]) begin
      logic [31:0] value;
      value = $urandom();
      values.push_back(value);
      // Ring geometry is written before the enable bit of its ring
      write_register(list[i].address, value | 32'h1);
    end
    foreach (list[i]) begin
      expect_register(list[i].address, (values[i] | 32'h1) & list[i].mask, $sformatf(
                      "RW 0x%04h", list[i].address));
    end

    // Ports follow the registers
    begin
      logic [31:0] v[$];
      foreach (values[i]) v.push_back(values[i] | 32'h1);
      check_equal(64'(cfg.fft_shift), {32'd0, v[3] & 32'h1FFFF},
                  "cfg.fft_shift follows shadow while idle");
      check_equal(64'(cfg.fb_shift), {32'd0, (v[10] >> 16) & 32'h1F}, "cfg.fb_shift");
      check_equal(64'(cfg.source_noise_amplitude), {32'd0, (v[15] >> 16) & 32'hFF},
                  "cfg.source_noise");
      check_equal(64'(live.overrange_level), {32'd0, (v[17] >> 8) & 32'hFF},
                  "live.overrange_level");
      check_equal(64'(ring[0].base), {v[24], v[23] & 32'hFFFF_F000} >> 12, "ring0 base");
      check_equal(64'(ring[1].size), {32'd0, (v[31] & 32'hFFFF_F000) >> 12}, "ring1 size");
      check_equal(64'(ring[1].tail), {32'd0, v[32]}, "ring1 tail");
      check_equal(
          64'({
          cfg.search_hold, cfg.search_groups, cfg.search_shift, cfg.search_widths, cfg.search_enable
          }), 64'({v[38][31:24], v[38][20:16], v[38][11:8], v[38][7:4], v[38][0]}),
          "cfg search control fields");
      check_equal(64'(cfg.search_k0), 64'(v[39][23:0]), "cfg.search_k0");
      check_equal(64'(cfg.search_dk), 64'(v[40][15:0]), "cfg.search_dk");
      check_equal(64'(cfg.search_threshold), 64'(v[41][15:0]), "cfg.search_threshold");
      check_equal(64'(curve_count), 64'(v[43][12:0]), "ctrl_dedisp_curve_count");
    end
    check(ring[0].enable && ring[1].enable, "ring enables");

    // Geometry is locked while a ring is enabled, tail is not
    write_register(RING0 + 16'h04, 32'h0000_5000, 1'b1);
    write_register(RING1 + 16'h08, 32'h0000_0001, 1'b1);
    write_register(RING1 + 16'h0C, 32'h0010_0000, 1'b1);
    write_register(RING0 + 16'h10, 32'h0000_0040);
    expect_register(RING0 + 16'h10, 32'h0000_0040, "tail while enabled");
    expect_register(RING0 + 16'h04, (values[23] | 32'h1) & 32'hFFFF_F000, "base unchanged");
    write_register(RING0 + 16'h00, 32'h0);
    write_register(RING1 + 16'h00, 32'h0);
    write_register(RING0 + 16'h04, 32'h0000_5000);
    expect_register(RING0 + 16'h04, 32'h0000_5000, "base after disable");

    // Write-only registers read as zero and pulse
    write_register(HISTOGRAM_CONTROL, 32'h1);
    wait_cycles(2);
    check(histogram_start_cycles.size() == 1 && histogram_start_cycles[0] == last_access_cycle + 1,
          $sformatf(
          "histogram_start pulses %p, access %0d", histogram_start_cycles, last_access_cycle));
    expect_register(HISTOGRAM_CONTROL, 32'd0, "HISTOGRAM_CONTROL reads zero");

    // Restore reset values that later tests rely on
    write_register(RING0 + 16'h00, 32'd0);
    write_register(RING1 + 16'h00, 32'd0);
    foreach (list[i]) write_register(list[i].address, reset_value(list[i].address));
  endtask

  function automatic logic [31:0] reset_value(input logic [15:0] address);
    unique case (address)
      FFT_SHIFT: return FFT_SHIFT_RESET;
      STOKES_SHIFT: return 32'd17;
      SK_M: return 32'd64;
      SK_S2_SHIFT: return 32'd10;
      SK_T_HI: return 32'hFFFF;
      INTEG_LENGTH: return 32'd1024;
      FB_TIME_SUM: return 32'd1;
      DIODE_PERIOD: return 32'd64;
      DIODE_ON: return 32'd32;
      INGRESS_CONTROL: return 32'h7F00;
      HISTOGRAM_CYCLES: return 32'd65536;
      RING0 + 16'h18, RING1 + 16'h18: return 32'd1;
      SEARCH_CONTROL: return SEARCH_CONTROL_RESET;
      SEARCH_DK: return SEARCH_DK_RESET;
      SEARCH_THRESHOLD: return SEARCH_THRESHOLD_RESET;
      default: return 32'd0;
    endcase
  endfunction

  // PSLVERR CASES
  task automatic test_errors();
    logic [31:0] data;
    logic        error;
    int          pops_before;
    $display("test: PSLVERR cases");
    // Unmapped
    read_register(16'h0002, data, 1'b1);
    read_register(16'h001C, data, 1'b1);
    read_register(16'h002C, data, 1'b1);
    read_register(16'h0148, data, 1'b1);
    read_register(16'h020C, data, 1'b1);
    read_register(16'h0320, data, 1'b1);
    read_register(16'h0380, data, 1'b1);
    read_register(16'h043C, data, 1'b1);
    read_register(16'h051C, data, 1'b1);
    read_register(16'h0620, data, 1'b1);
    read_register(16'h06FC, data, 1'b1);
    read_register(16'h070C, data, 1'b1);
    read_register(16'h0720, data, 1'b1);
    read_register(16'h0702, data, 1'b1);
    read_register(16'h8000, data, 1'b1);
    write_register(16'hFFFC, 32'h1, 1'b1);
    // Read-only registers, value unchanged
    write_register(ID, 32'h0, 1'b1);
    write_register(BUILD, 32'h0, 1'b1);
    write_register(STATUS, 32'hFFFF_FFFF, 1'b1);
    write_register(CONFIG_COUNT, 32'h1, 1'b1);
    write_register(RING0 + 16'h14, 32'h0, 1'b1);
    write_register(STAT + 16'h00, 32'h5, 1'b1);
    write_register(PPS_LATCH_SPECTRUM_LO, 32'h5, 1'b1);
    write_register(PPS_LATCH_SPECTRUM_HI, 32'h5, 1'b1);
    write_register(PPS_LATCH_OFFSET, 32'h5, 1'b1);
    write_register(PPS_LATCH_COUNT, 32'h5, 1'b1);
    write_register(PPS_COUNT, 32'h5, 1'b1);
    pops_before = pop_cycles.size();
    write_register(SEARCH_STATUS, 32'h5, 1'b1);
    write_register(CANDIDATE_LEVEL, 32'h5, 1'b1);
    write_register(CANDIDATE_DATA0, 32'h5, 1'b1);
    write_register(CANDIDATE_DATA1, 32'h5, 1'b1);
    write_register(CANDIDATE_DATA2, 32'h5, 1'b1);
    write_register(CANDIDATE_DATA3, 32'h5, 1'b1);
    write_register(STAT_CANDIDATES_DROPPED, 32'h5, 1'b1);
    check(pop_cycles.size() == pops_before, "a refused write popped the candidate queue");
    expect_register(ID, 32'h4B46_0100, "ID after write");
    expect_register(STAT + 16'h00, 32'h0, "STAT after write");
    // Partial strobes refused, reads ignore PSTRB
    apb_transfer(1'b1, SK_T_LO, 32'h1234, 4'h3, data, error);
    check(error, "partial strobe write accepted");
    expect_register(SK_T_LO, 32'h0, "SK_T_LO after refused partial write");
    apb_transfer(1'b1, PFB_COEF_DATA, 32'h1234, 4'h1, data, error);
    check(error, "partial strobe table write accepted");
    // Control combinations
    write_register(CONTROL, CMD_START | CMD_STOP, 1'b1);
    write_register(CONTROL, CMD_ARM | CMD_START, 1'b1);
    write_register(CONTROL, CMD_START_PPS, 1'b1);  // period is zero
    check(start_cycles.size() == 0, "refused command started a run");
    write_register(CONTROL, CMD_STOP);  // stop while stopped is fine
    // Table refusal by each unit, index unchanged
    table_refuse = 4'b1111;
    write_register(PFB_COEF_DATA, 32'h1, 1'b1);
    read_register(FB_GAIN_DATA, data, 1'b1);
    read_register(HISTOGRAM_DATA, data, 1'b1);
    write_register(SEARCH_CURVE_DATA, 32'h1, 1'b1);
    read_register(SEARCH_CURVE_DATA, data, 1'b1);
    expect_register(PFB_COEF_INDEX, 32'd0, "index unchanged after refusal");
    expect_register(SEARCH_CURVE_INDEX, 32'd0, "curve index unchanged after refusal");
    table_refuse = 4'b0000;
  endtask

  // TABLE WINDOWS
  task automatic test_tables();
    logic [31:0] data;
    int          first_requests;
    $display("test: table windows");
    table_delay = 5;
    write_register(PFB_COEF_INDEX, 32'd100);
    write_register(PFB_COEF_DATA, 32'h0001_1111);
    write_register(PFB_COEF_DATA, 32'h0002_2222);
    expect_register(PFB_COEF_INDEX, 32'd102, "index advanced twice");
    check(table_memory[0][100] == 32'h0001_1111 && table_memory[0][101] == 32'h0002_2222,
          "PFB writes reached unit");
    write_register(PFB_COEF_INDEX, 32'd100);
    expect_register(PFB_COEF_DATA, 32'h0001_1111, "PFB read back 100");
    expect_register(PFB_COEF_DATA, 32'h0002_2222, "PFB read back 101");
    write_register(FB_GAIN_INDEX, 32'd7);
    write_register(FB_GAIN_DATA, 32'h00AB_CDEF);
    write_register(FB_GAIN_INDEX, 32'd7);
    expect_register(FB_GAIN_DATA, 32'h00AB_CDEF, "FB gain read back");
    write_register(HISTOGRAM_INDEX, 32'd300);
    expect_register(HISTOGRAM_DATA, 32'hDEAD_012C, "histogram read");
    expect_register(HISTOGRAM_INDEX, 32'd301, "histogram index advanced");
    check(table_memory[0].size() == 2 && table_memory[1].size() == 1,
          "writes went to the addressed unit only");
    // Wait states: with the unit answering after 5 cycles the access lasts 1 + 1 + 5 + 1 cycles
    first_requests = table_requests;
    write_register(FB_GAIN_INDEX, 32'd0);
    table_delay = 0;
    write_register(FB_GAIN_DATA, 32'h5);
    check(table_requests == first_requests + 1, "one request per access");
    table_delay = 3;
    write_register(PFB_COEF_INDEX, 32'd0);
    write_register(FB_GAIN_INDEX, 32'd0);
    write_register(HISTOGRAM_INDEX, 32'd0);
  endtask

  // LATE TABLE ANSWER
  // An answer that comes after its access has timed out carries the tag of
  // that access, so it must not complete a later access to the same unit.
  task automatic late_answer_at(input int delay, input logic [TABLE_TAG_W-1:0] tag, input bit error,
                                input logic [31:0] rdata,
                                output logic [TABLE_TAG_W-1:0] request_tag);
    do @(negedge clk); while (!table_req.valid);
    request_tag       = table_req.tag;
    late_answer       = '0;
    late_answer.done  = 1'b1;
    late_answer.error = error;
    late_answer.tag   = tag;
    late_answer.rdata = rdata;
    late_unit         = TABLE_HISTOGRAM;
    late_cycle        = cycle + delay;
  endtask

  task automatic test_table_late_answer();
    logic [           31:0] data;
    logic                   error;
    logic [TABLE_TAG_W-1:0] timed_out_tag;
    logic [TABLE_TAG_W-1:0] answered_tag;
    logic [TABLE_TAG_W-1:0] tag;
    $display("test: late table answer ignored");
    write_register(HISTOGRAM_INDEX, 32'd5);

    // The unit does not answer, the access times out
    table_delay = NEVER;
    fork
      apb_transfer(1'b0, HISTOGRAM_DATA, 32'd0, 4'h0, data, error);
      begin
        do @(negedge clk); while (!table_req.valid);
        timed_out_tag = table_req.tag;
      end
    join
    check(error && data == 32'd0, "unanswered access did not fail");

    // Its answer, a refusal, comes four cycles into the next access, which
    // the unit answers 20 cycles in
    table_delay = 20;
    fork
      apb_transfer(1'b0, HISTOGRAM_DATA, 32'd0, 4'h0, data, error);
      late_answer_at(3, timed_out_tag, 1'b1, 32'hBAD0_0001, answered_tag);
    join
    late_cycle = -1;
    check_equal(64'(answered_tag), 64'(TABLE_TAG_W'(timed_out_tag + 1'b1)),
                "tag of the next access");
    check(!error && data == 32'hDEAD_0005, $sformatf(
          "late refusal taken: PSLVERR %0b data 0x%08h", error, data));
    check_equal(64'(last_access_cycle), 64'(access_begin_cycle + 23),
                "completion against a late answer");
    expect_register(HISTOGRAM_INDEX, 32'd6, "index after the late answer");

    // A second answer to the completed access, while the unit stays silent,
    // leaves the access to its timeout
    table_delay = NEVER;
    fork
      apb_transfer(1'b0, HISTOGRAM_DATA, 32'd0, 4'h0, data, error);
      late_answer_at(10, answered_tag, 1'b0, 32'hBAD0_0002, tag);
    join
    late_cycle = -1;
    check(error && data == 32'd0, $sformatf(
          "repeated answer taken: PSLVERR %0b data 0x%08h", error, data));
    check_equal(64'(last_access_cycle), 64'(access_begin_cycle + 65),
                "completion against a repeated answer");
    expect_register(HISTOGRAM_INDEX, 32'd6, "index after the repeated answer");

    // The access after that completes as usual
    table_delay = 3;
    expect_register(HISTOGRAM_DATA, 32'hDEAD_0006, "read after the late answers");
    write_register(HISTOGRAM_INDEX, 32'd0);
  endtask

  // ARMED COMMIT WHILE RUNNING
  task automatic test_commit();
    int          start_cycle;
    int          begin_cycle;
    int          taken_count;
    logic        error;
    logic [31:0] data;
    logic [15:0] count_before;
    $display("test: armed commit");
    write_register(SK_M, 32'd128);
    start_run(start_cycle);
    check(cfg.sk_m == 9'd128, "cfg loaded at start");
    count_before = stub_count;

    // Shadow writes during a run reach cfg only with a commit
    write_register(STOKES_SHIFT, 32'd3);
    wait_cycles(3);
    check(cfg.stokes_shift == 5'd17, "cfg changed during a run without a commit");

    // Late arm: the ingress has passed spectrum 1
    wait_until_cycle(frame_begin_cycle(start_cycle, 3) + 5);
    write_register(COMMIT_LO, 32'd1);
    write_register(CONTROL, CMD_ARM);
    check(!armed, "late arm armed");
    read_register(STATUS, data);
    check(data[S_LATE_ARM] && !data[S_COMMIT_PENDING], "late arm status");
    read_register(IRQ_STATUS, data);
    check(data[I_LATE_ARM], "late arm interrupt status");
    write_register(IRQ_STATUS, 32'h3FF);

    // Race: arm in the cycle before spectrum 6 begins is accepted
    write_register(COMMIT_LO, 32'd6);
    begin_cycle = frame_begin_cycle(start_cycle, 6);
    taken_count = taken_cycles.size();
    write_at_cycle(begin_cycle - 1, CONTROL, CMD_ARM, error);
    check(!error, "arm refused");
    check(cfg.stokes_shift == 5'd3, "cfg not loaded at arm");
    wait_cycles(2);
    check(taken_cycles.size() == taken_count + 1 && taken_cycles[$] == begin_cycle,
          "commit not taken at spectrum 6");
    read_register(STATUS, data);
    check(
        !data[S_LATE_ARM] && data[S_COMMIT_PENDING] && data[S_COMMIT_TAKEN] && !data[S_COMMIT_ARMED],
        $sformatf("status after take 0x%08h", data));

    // Shadows and a second arm are refused while pending
    write_register(SK_T_HI, 32'h1234, 1'b1);
    expect_register(SK_T_HI, 32'hFFFF, "shadow unchanged while pending");
    write_register(CONTROL, CMD_ARM, 1'b1);
    write_register(COMMIT_LO, 32'd50);  // not a shadow, allowed

    // Completion when the filterbank loads the new count
    wait_until_cycle(begin_cycle + PIPE_LATENCY + 3);
    check(filterbank_config_count == count_before + 16'd1, "stub filterbank count");
    read_register(STATUS, data);
    check(!data[S_COMMIT_PENDING] && !data[S_COMMIT_TAKEN],
          "commit still pending after completion");
    read_register(IRQ_STATUS, data);
    check(data[I_COMMIT_DONE], "commit done interrupt status");
    write_register(SK_T_HI, 32'h1234);
    expect_register(SK_T_HI, 32'h1234, "shadow writable after completion");

    // Race: arm in the cycle spectrum 56 begins is late for spectrum 56
    write_register(COMMIT_LO, 32'd56);
    begin_cycle = frame_begin_cycle(start_cycle, 56);
    write_at_cycle(begin_cycle, CONTROL, CMD_ARM, error);
    check(!error && !armed, "same-cycle arm was not refused");
    expect_status_bit(S_LATE_ARM, 1'b1, "LATE_ARM");

    stop_and_drain();
    write_register(SK_T_HI, 32'hFFFF);
    write_register(STOKES_SHIFT, 32'd17);
    write_register(SK_M, 32'd64);
    write_register(IRQ_STATUS, 32'h3FF);
  endtask

  // STOP AGAINST A PENDING COMMIT
  task automatic test_stop_commit();
    int          start_cycle;
    int          begin_cycle;
    int          taken_count;
    logic        error;
    logic [31:0] data;
    $display("test: stop against a pending commit");

    // Stop before the take cancels
    start_run(start_cycle);
    wait_start_loaded();
    write_register(COMMIT_LO, 32'd5);
    write_register(COMMIT_HI, 32'd0);
    write_register(CONTROL, CMD_ARM);
    check(armed && armed_spectrum == 48'd5, "arm at 5");
    taken_count = taken_cycles.size();
    write_register(CONTROL, CMD_STOP);
    check(!armed, "armed after stop");
    expect_status_bit(S_COMMIT_PENDING, 1'b0, "COMMIT_PENDING");
    write_register(SK_M, 32'd32);
    wait_idle();
    check(taken_cycles.size() == taken_count, "cancelled commit was taken");
    read_register(IRQ_STATUS, data);
    check(!data[I_COMMIT_DONE], "cancelled commit raised done");

    // Stop in the cycle of the take: the take wins
    start_run(start_cycle);
    wait_start_loaded();
    write_register(COMMIT_LO, 32'd3);
    write_register(CONTROL, CMD_ARM);
    begin_cycle = frame_begin_cycle(start_cycle, 3);
    fb_follow   = 1'b1;
    write_at_cycle(begin_cycle, CONTROL, CMD_STOP, error);
    check(taken_cycles[$] == begin_cycle, "take in the stop cycle");
    expect_status_bit(S_COMMIT_PENDING, 1'b1, "COMMIT_PENDING after take and stop");
    write_register(SK_M, 32'd16, 1'b1);
    wait_until_cycle(begin_cycle + PIPE_LATENCY + 3);
    expect_status_bit(S_COMMIT_PENDING, 1'b0,
                      "COMMIT_PENDING after spectrum reached the filterbank");
    read_register(IRQ_STATUS, data);
    check(data[I_COMMIT_DONE], "done after stop");
    wait_idle();
    write_register(IRQ_STATUS, 32'h3FF);

    // Taken, then the run ends before the spectrum reaches the filterbank
    start_run(start_cycle);
    wait_start_loaded();
    fb_follow = 1'b0;
    write_register(COMMIT_LO, 32'd4);
    write_register(CONTROL, CMD_ARM);
    wait_until_cycle(frame_begin_cycle(start_cycle, 4) + 2);
    write_register(CONTROL, CMD_STOP);
    expect_status_bit(S_COMMIT_PENDING, 1'b1, "COMMIT_PENDING while draining");
    wait_idle();
    expect_status_bit(S_COMMIT_PENDING, 1'b0, "COMMIT_PENDING once idle");
    read_register(IRQ_STATUS, data);
    check(data[I_COMMIT_DONE], "done when idle");
    write_register(IRQ_STATUS, 32'h3FF);
    fb_follow = 1'b1;
    write_register(SK_M, 32'd64);
  endtask

  // ARM WHILE STOPPED, THEN START
  task automatic test_arm_stopped();
    int          start_cycle;
    logic [31:0] data;
    $display("test: arm at spectrum 0 while stopped");
    write_register(COMMIT_LO, 32'd0);
    write_register(COMMIT_HI, 32'd0);
    write_register(INTEG_LENGTH, 32'd2048);
    write_register(CONTROL, CMD_ARM);
    read_register(STATUS, data);
    check(data[S_COMMIT_PENDING] && data[S_COMMIT_ARMED] && !data[S_LATE_ARM],
          "armed while stopped");
    check(cfg.integ_length == 17'd2048, "cfg at arm");
    write_register(INTEG_LENGTH, 32'd64, 1'b1);
    start_run(start_cycle);
    wait_cycles(2);
    check(taken_cycles[$] == start_cycle + 1, "commit taken on spectrum 0");
    wait_until_cycle(start_cycle + 1 + PIPE_LATENCY + 3);
    expect_status_bit(S_COMMIT_PENDING, 1'b0, "COMMIT_PENDING");
    write_register(INTEG_LENGTH, 32'd1024);
    stop_and_drain();
    write_register(IRQ_STATUS, 32'h3FF);
  endtask

  // START WHILE DRAINING
  task automatic test_start_pending();
    int start_cycle;
    int starts_before;
    $display("test: start while draining");
    start_run(start_cycle);
    wait_cycles(10);
    write_register(CONTROL, CMD_START, 1'b1);
    write_register(CONTROL, CMD_STOP);
    starts_before = start_cycles.size();
    write_register(CONTROL, CMD_START);
    expect_status_bit(S_START_PENDING, 1'b1, "START_PENDING");
    while (chain_busy || ingress_running) @(negedge clk);
    // First idle cycle is the current one, the pulse follows in the next
    begin
      int idle_cycle;
      idle_cycle = cycle;
      wait_cycles(3);
      check(start_cycles.size() == starts_before + 1 && start_cycles[$] == idle_cycle + 1,
            $sformatf("pending start at %0d, first idle cycle %0d", start_cycles[$], idle_cycle));
    end
    stop_and_drain();
  endtask

  // PPS
  localparam int PERIOD = 400;
  localparam int TOLERANCE = 3;

  task automatic test_pps();
    int          e;
    int          start_before;
    logic [31:0] data;
    $display("test: PPS checker, start on PPS, missing and doubled");
    write_register(PPS_TOLERANCE, TOLERANCE);
    write_register(PPS_PERIOD, PERIOD);
    write_register(CONTROL, CMD_START_PPS);
    expect_status_bit(S_PPS_START_ARMED, 1'b1, "PPS_START_ARMED");
    start_before = start_cycles.size();

    // Reference edge, then two good edges; the second is the first accepted
    e = cycle + 20;
    pps_pin_at(e);
    pps_pin_at(e + PERIOD);
    wait_cycles(3);
    check(start_cycles.size() == start_before, "start on an edge starts_before lock");
    expect_status_bit(S_PPS_LOCKED, 1'b0, "PPS_LOCKED");
    expect_register(PPS_COUNT, 32'd0, "no second starts_before lock");
    e = e + 2 * PERIOD + 1;  // within tolerance
    pps_pin_at(e);
    wait_cycles(2);
    check(start_cycles.size() == start_before + 1 && start_cycles[$] == e + 1, $sformatf(
          "PPS start at %0d, pin at %0d", start_cycles[$], e));
    read_register(STATUS, data);
    check(data[S_PPS_LOCKED] && data[S_RUN_ACTIVE] && !data[S_PPS_START_ARMED],
          "status after PPS start");
    expect_register(PPS_COUNT, 32'd1, "PPS_COUNT after first accepted edge");
    expect_register(PPS_LATCH_SPECTRUM_LO, 32'd0, "latched spectrum at start");
    expect_register(PPS_LATCH_SPECTRUM_HI, 32'h8000_0000, "latched spectrum valid");
    expect_register(PPS_LATCH_OFFSET, 32'd0, "latched offset at start");
    expect_register(PPS_LATCH_COUNT, 32'd1, "latched PPS count");

    // Next edge on time: latch the running position
    e = e + PERIOD;
    fork
      pps_pin_at(e);
      begin
        wait_until_cycle(e + 1);
        check(time_pps_count == 32'd2 && time_sample_offset == 32'd0, "time at accepted edge");
        @(negedge clk);
        check(time_pps_count == 32'd2 && time_sample_offset == 32'd8, "time after accepted edge");
      end
    join
    expect_register(PPS_LATCH_SPECTRUM_LO, 32'(PERIOD / FRAME_CYCLES), "latched spectrum");
    expect_register(PPS_LATCH_OFFSET, 32'((PERIOD % FRAME_CYCLES) * 8), "latched offset");
    expect_register(PPS_LATCH_COUNT, 32'd2, "latched PPS count");

    // Missing edge: flagged at expected + tolerance, then the time base flywheels
    write_register(IRQ_ENABLE, 32'h1 << I_PPS_MISSING);
    write_register(IRQ_STATUS, 32'h3FF);
    e = e + PERIOD;  // no pin
    wait_until_cycle(e + 1 + TOLERANCE);
    check(!irq, "irq starts_before the missing decision");
    @(negedge clk);
    check(irq, "irq after missing PPS");
    expect_register(STAT + 16'h24, 32'd1, "PPS missing counter");
    expect_register(PPS_COUNT, 32'd3, "flywheel second");
    // The next edge on the flywheel's time is accepted
    e = e + PERIOD + 2;
    pps_pin_at(e);
    wait_cycles(2);
    read_register(IRQ_STATUS, data);
    check(data[I_PPS_ACCEPTED] && data[I_PPS_MISSING], "edge after missing accepted");
    expect_register(PPS_COUNT, 32'd4, "PPS_COUNT after recovery");
    expect_register(STAT + 16'h24, 32'd1, "PPS missing counter after recovery");

    // Doubled edge ignored
    write_register(IRQ_STATUS, 32'h3FF);
    pps_pin_at(e + PERIOD / 2);
    wait_cycles(2);
    read_register(IRQ_STATUS, data);
    check(data[I_PPS_DOUBLED] && !data[I_PPS_ACCEPTED], "doubled edge flagged, not accepted");
    expect_register(STAT + 16'h28, 32'd1, "PPS doubled counter");
    expect_register(PPS_COUNT, 32'd4, "PPS_COUNT unchanged by doubled edge");
    e = e + PERIOD - 3;
    fork
      pps_pin_at(e);
      begin
        wait_until_cycle(e);
        check(time_sample_offset == 32'((PERIOD - 4) * 8), "time base ignored the doubled edge");
      end
    join
    wait_cycles(2);
    expect_register(PPS_COUNT, 32'd5, "edge after doubled accepted");
    write_register(IRQ_ENABLE, 32'd0);
    write_register(IRQ_STATUS, 32'h3FF);
    stop_and_drain();

    // Period 0 disables the checker
    write_register(PPS_PERIOD, 32'd0);
    expect_status_bit(S_PPS_LOCKED, 1'b0, "PPS_LOCKED with period 0");
    write_register(CONTROL, CMD_START_PPS, 1'b1);
  endtask

  // W1C, INTERRUPT, COUNTERS
  task automatic test_w1c_irq_stats();
    logic [31:0] data;
    logic        error;
    logic [ 9:0] status_before_halt;
    $display("test: W1C, interrupt, statistics");
    write_register(CONTROL, CMD_STATS_CLEAR);
    for (int i = 0; i < STAT_COUNTERS; i++) expect_register(STAT + 16'(4 * i), 32'd0, "cleared");
    write_register(IRQ_STATUS, 32'h3FF);
    write_register(FFT_OVERFLOW, 32'h1_FFFF);

    @(posedge clk) dma_irq[1] <= 1'b1;
    @(posedge clk) dma_irq[1] <= 1'b0;
    @(posedge clk) axi_error_event <= 1'b1;
    @(posedge clk) axi_error_event <= 1'b0;
    @(posedge clk) dropped_event[0] <= 1'b1;
    @(posedge clk) dropped_event[0] <= 1'b0;
    @(posedge clk) fft_overflow <= 17'h0_0005;
    @(posedge clk) fft_overflow <= 17'h1_0000;
    @(posedge clk) fft_overflow <= '0;
    wait_cycles(1);
    check(!irq, "irq while disabled");
    expect_register(IRQ_STATUS,
                    (32'h1 << I_RING1) | (32'h1 << I_AXI_ERROR) | (32'h1 << I_RECORD_DROPPED)
                    | (32'h1 << I_FFT_OVERFLOW),
                    "IRQ_STATUS");
    expect_register(FFT_OVERFLOW, 32'h1_0005, "FFT_OVERFLOW sticky");
    write_register(IRQ_ENABLE, 32'h1 << I_AXI_ERROR);
    check(irq, "irq with enable");
    write_register(IRQ_STATUS, 32'h1 << I_AXI_ERROR);
    check(!irq, "irq after W1C");
    expect_register(IRQ_STATUS,
                    (32'h1 << I_RING1) | (32'h1 << I_RECORD_DROPPED) | (32'h1 << I_FFT_OVERFLOW),
                    "W1C clears only written ones");
    write_register(FFT_OVERFLOW, 32'h0_0004);
    expect_register(FFT_OVERFLOW, 32'h1_0001, "FFT_OVERFLOW W1C");

    // The DMA's halt shows in STATUS bit 10 and no write clears it
    read_register(STATUS, data);
    check(!data[S_AXI_HALTED], "AXI_HALTED before the halt");
    status_before_halt = data[9:0];
    @(posedge clk) axi_halted <= 1'b1;
    expect_status_bit(S_AXI_HALTED, 1'b1, "AXI_HALTED");
    write_register(IRQ_STATUS, 32'h3FF);
    write_register(STATUS, 32'hFFFF_FFFF, 1'b1);
    expect_status_bit(S_AXI_HALTED, 1'b1, "AXI_HALTED after writes");
    read_register(STATUS, data);
    check(data[31:11] == '0 && data[9:0] == status_before_halt, $sformatf(
          "STATUS bits beside AXI_HALTED changed: 0x%08h", data));
    @(posedge clk) axi_halted <= 1'b0;

    // Event in the access cycle of the clear wins
    fork
      begin
        logic [31:0] unused;
        apb_transfer(1'b1, IRQ_STATUS, 32'h1 << I_RING0, 4'hF, unused, error);
      end
      begin
        wait_cycles(2);
        dma_irq[0] <= 1'b1;
        @(posedge clk) dma_irq[0] <= 1'b0;
      end
    join
    read_register(IRQ_STATUS, data);
    check(data[I_RING0], "event lost to a W1C in the same cycle");
    fork
      begin
        logic [31:0] unused;
        apb_transfer(1'b1, FFT_OVERFLOW, 32'h1_FFFF, 4'hF, unused, error);
      end
      begin
        wait_cycles(2);
        fft_overflow <= 17'h0_0100;
        @(posedge clk) fft_overflow <= '0;
      end
    join
    expect_register(FFT_OVERFLOW, 32'h0_0100, "overflow event against W1C");
    write_register(IRQ_ENABLE, 32'd0);
    write_register(IRQ_STATUS, 32'h3FF);

    // Counters: 1 fft overflow cycle with the sticky test above is 2
    @(posedge clk) zero_filled_event <= 1'b1;
    @(posedge clk) zero_filled_event <= 1'b0;
    @(posedge clk) zero_filled_event <= 1'b1;
    @(posedge clk) zero_filled_event <= 1'b0;
    @(posedge clk) overrange_event <= 5'd16;
    @(posedge clk) overrange_event <= 5'd3;
    @(posedge clk) overrange_event <= 5'd0;
    @(posedge clk) pattern_error_event <= 1'b1;
    @(posedge clk) pattern_error_event <= 1'b0;
    @(posedge clk) saturation_event <= 1'b1;
    @(posedge clk) saturation_event <= 1'b0;
    @(posedge clk) flagged_event <= 5'd7;
    @(posedge clk) flagged_event <= 5'd0;
    @(posedge clk) published_event <= 2'b11;
    @(posedge clk) published_event <= 2'b10;
    @(posedge clk) published_event <= 2'b00;
    @(posedge clk) dropped_event[1] <= 1'b1;
    @(posedge clk) dropped_event[1] <= 1'b0;
    // Stage pulses alone leave the spectrum counter alone
    @(posedge clk) spectrum_overflow <= 1'b1;
    @(posedge clk) spectrum_overflow <= 1'b0;
    fft_overflow <= 17'h0_0003;
    @(posedge clk) fft_overflow <= '0;
    spectrum_overflow <= 1'b1;
    @(posedge clk) spectrum_overflow <= 1'b0;
    wait_cycles(1);
    expect_register(STAT + 16'h04, 32'd1, "published 0");
    expect_register(STAT + 16'h08, 32'd2, "published 1");
    expect_register(STAT + 16'h0C, 32'd1, "dropped 0");
    expect_register(STAT + 16'h10, 32'd1, "dropped 1");
    expect_register(STAT + 16'h14, 32'd1, "axi errors");
    expect_register(STAT + 16'h18, 32'd2, "zero filled");
    expect_register(STAT + 16'h1C, 32'd19, "overrange");
    expect_register(STAT + 16'h20, 32'd1, "pattern errors");
    expect_register(STAT + 16'h2C, 32'd2, "fft overflow spectra");
    expect_register(STAT + 16'h30, 32'd1, "saturation spectra");
    expect_register(STAT + 16'h34, 32'd7, "flagged");

    // Clear against an event in the same cycle keeps the event
    fork
      begin
        logic [31:0] unused;
        apb_transfer(1'b1, CONTROL, CMD_STATS_CLEAR, 4'hF, unused, error);
      end
      begin
        wait_cycles(2);
        overrange_event <= 5'd4;
        @(posedge clk) overrange_event <= 5'd0;
      end
    join
    expect_register(STAT + 16'h1C, 32'd4, "clear against event");
    expect_register(STAT + 16'h04, 32'd0, "published 0 cleared");

    // Saturation at the top
    dut.u_stats.count[13] = 32'hFFFF_FFF0;
    @(posedge clk) flagged_event <= 5'd31;
    @(posedge clk) flagged_event <= 5'd0;
    wait_cycles(1);
    expect_register(STAT + 16'h34, 32'hFFFF_FFFF, "saturating counter");
    write_register(CONTROL, CMD_STATS_CLEAR);
  endtask

  // RESET IN MID-TRAFFIC
  task automatic test_reset_mid_traffic(input bit access_after_internal);
    int          start_cycle;
    int          rise_cycle;
    logic [31:0] data;
    logic        error;
    $display("test: reset in mid-traffic, access %s",
             access_after_internal ? "after internal release" : "after rst_n rises");
    write_register(SK_M, 32'd256);
    write_register(RING1 + 16'h00, 32'h1);
    start_run(start_cycle);
    wait_start_loaded();
    write_register(COMMIT_LO, 32'd40);
    write_register(CONTROL, CMD_ARM);
    wait_cycles(17);
    // Reset in the middle of a table access
    table_delay = 50;
    fork
      begin
        logic [31:0] unused;
        apb_transfer(1'b1, PFB_COEF_DATA, 32'h77, 4'hF, unused, error);
      end
      begin
        wait_cycles(6);
        rst_n <= 1'b0;
      end
    join_any
    disable fork;
    psel    <= 1'b0;
    penable <= 1'b0;
    table_delay = 3;
    wait_cycles(4);
    check(!pready, "PREADY during reset");
    // rst_n high from cycle rise_cycle, transfer set up then or one cycle later
    @(negedge clk);
    rise_cycle = cycle + 1;
    fork
      begin
        @(posedge clk);
        rst_n <= 1'b1;
      end
      begin
        if (access_after_internal) wait_cycles(1);
        apb_transfer(1'b1, SK_T_LO, 32'h0000_4321, 4'hF, data, error);
      end
    join
    check(!error, "first access after reset failed");
    // Internal reset releases in cycle rise_cycle + 2, PREADY can rise one cycle later
    check_equal(64'(last_access_cycle), 64'(rise_cycle + 3),
                "completion cycle of the first access");
    check(!pready_in_reset, "PREADY high while the internal reset was asserted");
    expect_register(SK_T_LO, 32'h4321, "first write after reset kept");
    expect_register(SK_M, 32'd64, "SK_M back to default");
    expect_register(RING1 + 16'h00, 32'd0, "ring disabled by reset");
    expect_register(STATUS, 32'd0, "stopped after reset");
    check(!armed, "commit armed after reset");
    write_register(SK_T_LO, 32'd0);
  endtask

  // START ON PPS AROUND THE EDGE
  // Returns the first pin cycle on the checker's grid at or after earliest.
  function automatic int pin_on_grid(input int pin, input int earliest);
    int next;
    next = pin;
    while (next < earliest) next += PERIOD;
    return next;
  endfunction

  task automatic test_pps_start_races();
    int          pin;
    int          starts_before;
    logic        error;
    logic [31:0] data;
    $display("test: start on PPS around the edge, STOP in the edge cycle, across a missing edge");
    write_register(PPS_TOLERANCE, TOLERANCE);
    write_register(PPS_PERIOD, PERIOD);
    pin = cycle + 20;
    pps_pin_at(pin);
    pps_pin_at(pin + PERIOD);
    pin = pin + 2 * PERIOD;
    pps_pin_at(pin);
    wait_cycles(2);
    expect_status_bit(S_PPS_LOCKED, 1'b1, "PPS_LOCKED");

    // Armed in the edge cycle itself: that edge is too early, the next one starts
    starts_before = start_cycles.size();
    pin = pin_on_grid(pin, cycle + 20);
    fork
      pps_pin_at(pin);
      write_at_cycle(pin + 1, CONTROL, CMD_START_PPS, error);
    join
    check(!error, "START_PPS refused");
    wait_cycles(2);
    check(start_cycles.size() == starts_before, "start on the edge of the arming cycle");
    expect_status_bit(S_PPS_START_ARMED, 1'b1, "PPS_START_ARMED after a too early edge");
    pin = pin + PERIOD;
    pps_pin_at(pin);
    wait_cycles(2);
    check(start_cycles.size() == starts_before + 1 && start_cycles[$] == pin + 1, $sformatf(
          "start at %0d, pin at %0d", start_cycles[$], pin));
    stop_and_drain();

    // Armed in the cycle before the edge cycle
    starts_before = start_cycles.size();
    pin = pin_on_grid(pin, cycle + 20);
    fork
      pps_pin_at(pin);
      write_at_cycle(pin, CONTROL, CMD_START_PPS, error);
    join
    wait_cycles(2);
    check(start_cycles.size() == starts_before + 1 && start_cycles[$] == pin + 1, $sformatf(
          "late arm start at %0d, pin at %0d", start_cycles[$], pin));
    expect_register(PPS_LATCH_SPECTRUM_LO, 32'd0, "latched spectrum at a late-armed start");
    expect_register(PPS_LATCH_SPECTRUM_HI, 32'h8000_0000, "latch valid at a late-armed start");
    expect_register(PPS_LATCH_OFFSET, 32'd0, "latched offset at a late-armed start");
    stop_and_drain();

    // STOP in the edge cycle cancels the start
    write_register(CONTROL, CMD_START_PPS);
    starts_before = start_cycles.size();
    pin = pin_on_grid(pin, cycle + 20);
    fork
      pps_pin_at(pin);
      write_at_cycle(pin + 1, CONTROL, CMD_STOP, error);
    join
    wait_cycles(2);
    check(start_cycles.size() == starts_before, "STOP in the edge cycle did not cancel the start");
    read_register(STATUS, data);
    check(data[2:0] == 3'b000, $sformatf("status after STOP in the edge cycle 0x%08h", data));
    read_register(PPS_LATCH_SPECTRUM_HI, data);
    check(!data[31], "latch valid without a run");
    stop_and_drain();

    // Across a missing edge: the flywheel edge one period later starts the run
    write_register(CONTROL, CMD_START_PPS);
    starts_before = start_cycles.size();
    pin = pin_on_grid(pin, cycle + 20);
    pps_pin_at(pin);
    wait_cycles(2);
    check(start_cycles.size() == starts_before + 1, "no start before the missing edge");
    stop_and_drain();
    write_register(CONTROL, CMD_START_PPS);
    starts_before = start_cycles.size();
    read_register(PPS_COUNT, data);
    begin
      int count_before;
      count_before = int'(data);
      pin = pin_on_grid(pin + PERIOD, cycle + 20);
      // No pin at this grid point, the next one is on time
      wait_until_cycle(pin + 1 + TOLERANCE + 2);
      check(start_cycles.size() == starts_before, "start without an edge");
      pin = pin + PERIOD + 2;
      pps_pin_at(pin);
      wait_cycles(2);
      check(start_cycles.size() == starts_before + 1 && start_cycles[$] == pin + 1, $sformatf(
            "start after a missing edge at %0d, pin at %0d", start_cycles[$], pin));
      expect_register(PPS_COUNT, 32'(count_before + 2), "PPS_COUNT across a missing edge");
      expect_register(PPS_LATCH_COUNT, 32'(count_before + 2),
                      "latched count across a missing edge");
      expect_register(PPS_LATCH_OFFSET, 32'd0, "latched offset after a missing edge");
    end
    stop_and_drain();
    write_register(PPS_PERIOD, 32'd0);
    write_register(IRQ_STATUS, 32'h3FF);
    write_register(CONTROL, CMD_STATS_CLEAR);
  endtask

  // PPS PHASE JUMP
  // Edges that jump half a period stay outside the window of a locked
  // checker, so each period brings one missing and one doubled edge and the
  // time base keeps the old phase. A PPS_PERIOD write unlocks the checker,
  // and the third edge on the new phase is the first accepted.
  task automatic test_pps_phase_jump();
    int          pin;
    int          reference;
    int          jumped;
    int          count_before;
    logic [31:0] data;
    $display("test: PPS phase jump while locked, relock by a PPS_PERIOD write");
    write_register(PPS_TOLERANCE, TOLERANCE);
    write_register(PPS_PERIOD, PERIOD);
    write_register(CONTROL, CMD_STATS_CLEAR);
    pin = cycle + 20;
    pps_pin_at(pin);
    pps_pin_at(pin + PERIOD);
    pps_pin_at(pin + 2 * PERIOD);
    reference = pin + 2 * PERIOD + 1;
    wait_cycles(2);
    expect_status_bit(S_PPS_LOCKED, 1'b1, "PPS_LOCKED before the jump");
    read_register(PPS_COUNT, data);
    count_before = int'(data);
    write_register(IRQ_STATUS, 32'h3FF);

    for (int k = 1; k <= 3; k++) begin
      jumped = reference + k * PERIOD + PERIOD / 2;
      fork
        pps_pin_at(jumped - 1);
        begin
          wait_until_cycle(reference + k * PERIOD + TOLERANCE);
          check(time_pps_count == 32'(count_before + k - 1), $sformatf(
                "jump %0d: count before the missing decision", k));
          @(negedge clk);
          check(
              time_pps_count == 32'(count_before + k) && time_sample_offset == 32'(8 * (TOLERANCE + 1)),
              $sformatf("jump %0d: flywheel second after the missing decision", k));
          wait_until_cycle(jumped + 1);
          check(time_sample_offset == 32'(8 * (PERIOD / 2 + 1)), $sformatf(
                "jump %0d: time base moved by the doubled edge", k));
        end
      join
    end
    read_register(IRQ_STATUS, data);
    check(data[I_PPS_MISSING] && data[I_PPS_DOUBLED] && !data[I_PPS_ACCEPTED], $sformatf(
          "IRQ_STATUS after the jump 0x%08h", data));
    expect_register(STAT + 16'h24, 32'd3, "missing edges after the jump");
    expect_register(STAT + 16'h28, 32'd3, "doubled edges after the jump");
    expect_status_bit(S_PPS_LOCKED, 1'b1, "PPS_LOCKED after the jump");

    // Relock on the new phase
    write_register(PPS_PERIOD, PERIOD);
    check(last_access_cycle < reference + 4 * PERIOD, "PPS_PERIOD write too late");
    expect_status_bit(S_PPS_LOCKED, 1'b0, "PPS_LOCKED after the PPS_PERIOD write");
    expect_register(PPS_COUNT, 32'(count_before + 3), "PPS_COUNT after the PPS_PERIOD write");
    write_register(IRQ_STATUS, 32'h3FF);
    for (int k = 4; k <= 6; k++) begin
      jumped = reference + k * PERIOD + PERIOD / 2;
      fork
        pps_pin_at(jumped - 1);
        begin
          wait_until_cycle(jumped - 1);
          check(
              time_pps_count == 32'(count_before + 3) && time_sample_offset == 32'(8 * (
              jumped - 1 - reference - 3 * PERIOD)),
              $sformatf("relock edge %0d: free-running time base", k));
          @(negedge clk);
          if (k == 6) begin
            check(time_pps_count == 32'(count_before + 4) && time_sample_offset == 32'd0,
                  "time at the first accepted edge on the new phase");
          end
        end
      join
      wait_cycles(2);
      read_register(IRQ_STATUS, data);
      check(data[I_PPS_ACCEPTED] == (k == 6) && !data[I_PPS_MISSING] && !data[I_PPS_DOUBLED],
            $sformatf("relock edge %0d: IRQ_STATUS 0x%08h", k, data));
      expect_status_bit(S_PPS_LOCKED, k == 6, $sformatf("PPS_LOCKED after relock edge %0d", k));
    end
    expect_register(STAT + 16'h24, 32'd3, "missing edges after the relock");
    expect_register(STAT + 16'h28, 32'd3, "doubled edges after the relock");
    write_register(PPS_PERIOD, 32'd0);
    write_register(IRQ_STATUS, 32'h3FF);
    write_register(CONTROL, CMD_STATS_CLEAR);
  endtask

  // PPS TOLERANCE WRITES
  // A PPS_TOLERANCE write with access cycle a sets the window from a+2, a
  // window ends in the first cycle at or past reference + P + T, and a missing
  // edge moves the reference by exactly P.
  typedef struct {
    int from_cycle;  // first cycle of the second on the time port
    int count;
    int origin;      // cycle of offset 0
  } pps_second_t;

  function automatic int missing_decision(input int reference, input int period,
                                          input int tolerance_before, input int tolerance_after,
                                          input int write_cycle);
    int end_before;
    int end_after;
    end_before = reference + period + tolerance_before;
    end_after  = reference + period + tolerance_after;
    if (write_cycle + 2 > end_before) return end_before;
    return (end_after > write_cycle + 2) ? end_after : write_cycle + 2;
  endfunction

  // Compares the time of every pin beat from first_cycle to last_cycle with
  // the latest second that has begun by then
  task automatic expect_time_base(input int first_cycle, input int last_cycle,
                                  input pps_second_t seconds[$], input string name);
    int                 wrong = 0;
    pps_second_t        second;
    logic        [31:0] count;
    logic        [31:0] offset;
    check(cycle < first_cycle, $sformatf("%s: time base check starts late", name));
    for (int c = first_cycle; c <= last_cycle; c++) begin
      wait_until_cycle(c);
      second = seconds[0];
      foreach (seconds[i]) if (seconds[i].from_cycle <= c) second = seconds[i];
      count  = 32'(second.count);
      offset = 32'(8 * (c - second.origin));
      if (time_pps_count !== count || time_sample_offset !== offset) begin
        if (wrong == 0) begin
          $display("ERROR cycle %0d: %s: time %0d + %0d, expected %0d + %0d", cycle, name,
                   time_pps_count, time_sample_offset, count, offset);
        end
        wrong++;
      end
    end
    check(wrong == 0, $sformatf("%s: time base wrong in %0d cycles", name, wrong));
  endtask

  // Locks the checker on edges at first_edge and one and two periods later,
  // and returns the reference and the count
  task automatic pps_lock(input int period, input int tolerance, input int first_edge,
                          output int reference, output int count);
    logic [31:0] data;
    write_register(PPS_TOLERANCE, tolerance);
    write_register(PPS_PERIOD, period);
    for (int k = 0; k < 3; k++) pps_pin_at(first_edge + k * period - 1);
    wait_cycles(2);
    expect_status_bit(S_PPS_LOCKED, 1'b1, "PPS_LOCKED before the tolerance write");
    read_register(PPS_COUNT, data);
    reference = first_edge + 2 * period;
    count     = int'(data);
  endtask

  // The pin misses one edge and PPS_TOLERANCE is lowered past the window end
  // before the old tolerance decides it
  task automatic test_pps_tolerance_lowered();
    localparam int LONG_PERIOD = 1150;
    localparam int LONG_TOLERANCE = 285;
    localparam int LOWERED_TOLERANCE = 116;
    int                 e0;
    int                 reference;
    int                 write_cycle;
    int                 decision;
    int                 last_edge;
    int                 expected_count;
    int                 count_before;  // PPS_COUNT holds across PPS_PERIOD writes
    logic               error;
    logic        [31:0] data;
    pps_second_t        seconds                                                   [$];
    $display("test: PPS_TOLERANCE lowered past the window end of a missing edge");
    write_register(PPS_PERIOD, 32'd0);
    write_register(PPS_TOLERANCE, LONG_TOLERANCE);
    write_register(PPS_PERIOD, LONG_PERIOD);
    write_register(CONTROL, CMD_STATS_CLEAR);
    read_register(PPS_COUNT, data);
    count_before = int'(data);
    e0 = cycle + 20;
    for (int k = 0; k < 4; k++) pps_pin_at(e0 + k * LONG_PERIOD - 1);
    wait_cycles(2);
    expect_status_bit(S_PPS_LOCKED, 1'b1, "PPS_LOCKED after four edges");
    expect_register(PPS_COUNT, 32'(count_before + 2), "PPS_COUNT after four edges");

    reference = e0 + 3 * LONG_PERIOD;
    write_cycle = e0 + 4768;
    decision =
        missing_decision(reference, LONG_PERIOD, LONG_TOLERANCE, LOWERED_TOLERANCE, write_cycle);
    last_edge = e0 + 12650;
    seconds.push_back('{reference, count_before + 2, reference});
    seconds.push_back('{decision + 1, count_before + 3, reference + LONG_PERIOD});
    for (int edge_cycle = e0 + 5750; edge_cycle <= last_edge; edge_cycle += LONG_PERIOD) begin
      seconds.push_back('{edge_cycle, seconds[$].count + 1, edge_cycle});
    end
    fork
      expect_time_base(e0 + 4000, last_edge + 10, seconds, "lowered tolerance");
      begin
        write_at_cycle(write_cycle, PPS_TOLERANCE, LOWERED_TOLERANCE, error);
        check(!error, "PPS_TOLERANCE write refused");
        wait_until_cycle(e0 + 4886);
        expect_register(STAT + 16'h24, 32'd1, "missing edges by reference + P + 285");
        expected_count = count_before + 3;
        for (int edge_cycle = e0 + 5750; edge_cycle <= last_edge; edge_cycle += LONG_PERIOD) begin
          pps_pin_at(edge_cycle - 1);
          wait_cycles(2);
          read_register(PPS_COUNT, data);
          expected_count++;
          check_equal(64'(data), 64'(expected_count), $sformatf(
                      "PPS_COUNT after the edge at e0 + %0d", edge_cycle - e0));
        end
      end
    join
    expect_register(PPS_COUNT, 32'(count_before + 10), "PPS_COUNT after e0 + 12650");
    expect_register(STAT + 16'h24, 32'd1, "missing edges after e0 + 12650");
    expect_register(STAT + 16'h28, 32'd0, "doubled edges after e0 + 12650");
    expect_status_bit(S_PPS_LOCKED, 1'b1, "PPS_LOCKED after e0 + 12650");
    write_register(PPS_PERIOD, 32'd0);
    write_register(IRQ_STATUS, 32'h3FF);
    write_register(CONTROL, CMD_STATS_CLEAR);
  endtask

  // A missing edge against PPS_TOLERANCE writes around its decision, raised
  // and lowered, with and without an edge in the decision cycle
  typedef struct {
    int tolerance;
    int write_offset;  // access cycle from reference + P + the old tolerance
    bit edge_at_decision;
  } pps_write_case_t;

  task automatic test_pps_tolerance_at_missing();
    localparam int WIDE_TOLERANCE = 20;
    pps_write_case_t cases       [$];
    int              reference;
    int              count;
    int              write_cycle;
    int              decision;
    int              next_edge;
    logic            error;
    pps_second_t     seconds     [$];
    string           name;
    $display("test: PPS_TOLERANCE writes around a missing decision");
    cases = '{
        '{5, -1, 1'b0},
        '{40, -1, 1'b0},
        '{5, 0, 1'b0},
        '{40, 0, 1'b0},
        '{40, -2, 1'b0},
        '{5, -2, 1'b0},
        '{5, -10, 1'b1}
    };
    foreach (cases[i]) begin
      name = $sformatf("tolerance %0d written at %0d", cases[i].tolerance, cases[i].write_offset);
      write_register(CONTROL, CMD_STATS_CLEAR);
      pps_lock(PERIOD, WIDE_TOLERANCE, cycle + 20, reference, count);
      write_cycle = reference + PERIOD + WIDE_TOLERANCE + cases[i].write_offset;
      decision =
          missing_decision(reference, PERIOD, WIDE_TOLERANCE, cases[i].tolerance, write_cycle);
      next_edge = reference + 2 * PERIOD;
      seconds.delete();
      seconds.push_back('{reference, count, reference});
      seconds.push_back('{decision + 1, count + 1, reference + PERIOD});
      seconds.push_back('{next_edge, count + 2, next_edge});
      fork
        expect_time_base(reference + PERIOD - 50, next_edge + 10, seconds, name);
        begin
          fork
            write_at_cycle(write_cycle, PPS_TOLERANCE, cases[i].tolerance, error);
            if (cases[i].edge_at_decision) pps_pin_at(decision - 1);
          join
          check(!error, $sformatf("%s: write refused", name));
          pps_pin_at(next_edge - 1);
        end
      join
      expect_register(STAT + 16'h24, 32'd1, $sformatf("%s: missing edges", name));
      expect_register(STAT + 16'h28, 32'(cases[i].edge_at_decision), $sformatf(
                      "%s: doubled edges", name));
      expect_register(PPS_COUNT, 32'(count + 2), $sformatf("%s: PPS_COUNT", name));
    end
    write_register(PPS_PERIOD, 32'd0);
    write_register(IRQ_STATUS, 32'h3FF);
    write_register(CONTROL, CMD_STATS_CLEAR);
  endtask

  // ARM AGAINST THE START'S PARAMETER SET
  // A start sets START_LOADING from the cycle after its pulse. It clears at the
  // end of the first cycle in which the filterbank count equals the start's
  // count, or the chain is idle and the ingress count equals it. Every ARM in
  // the pulse cycle or while the flag is set fails and changes nothing.
  task automatic expect_arm_without_effect(input logic [4:0] stokes_before, input string name);
    logic [31:0] data;
    check(!armed, {name, ": commit armed"});
    check(cfg.stokes_shift == stokes_before, {name, ": cfg changed"});
    read_register(STATUS, data);
    check(!data[S_COMMIT_PENDING] && !data[S_LATE_ARM], $sformatf("%s: status 0x%08h", name, data));
    read_register(IRQ_STATUS, data);
    check(!data[I_LATE_ARM], {name, ": LATE_ARM interrupt"});
  endtask

  task automatic test_start_loading();
    int          start_cycle;
    int          clear_cycle;
    int          idle_cycle;
    int          pin;
    int          starts_before;
    logic        error;
    logic [31:0] data;
    logic [15:0] start_count;
    logic [ 4:0] stokes_before;
    $display("test: ARM refused until the start's parameter set is loaded");
    write_register(IRQ_STATUS, 32'h3FF);
    write_register(COMMIT_LO, 32'd30);
    write_register(COMMIT_HI, 32'd0);
    write_register(STOKES_SHIFT, 32'd9);

    // START, then ARM while loading and in the clear cycle
    start_run(start_cycle);
    start_count = start_counts[$] + 16'd1;
    clear_cycle = frame_begin_cycle(start_cycle, 0) + PIPE_LATENCY + 1;
    check(cfg.stokes_shift == 5'd9, "cfg at start");
    expect_status_bit(S_START_LOADING, 1'b1, "START_LOADING after START");
    write_register(STOKES_SHIFT, 32'd5);
    write_register(CONTROL, CMD_ARM, 1'b1);
    expect_arm_without_effect(5'd9, "ARM while START_LOADING");
    wait_until_cycle(clear_cycle - 3);
    check(filterbank_config_count != start_count, "stub filterbank loaded before the clear cycle");
    write_at_cycle(clear_cycle, CONTROL, CMD_ARM, error);
    check(error, "ARM in the clear cycle accepted");
    check(filterbank_config_count == start_count, "stub filterbank count after the clear cycle");
    expect_arm_without_effect(5'd9, "ARM in the clear cycle");
    expect_status_bit(S_START_LOADING, 1'b0, "START_LOADING after the clear cycle");
    stop_and_drain();

    // The cycle after the clear cycle takes an ARM
    start_run(start_cycle);
    clear_cycle = frame_begin_cycle(start_cycle, 0) + PIPE_LATENCY + 1;
    write_register(STOKES_SHIFT, 32'd7);
    check(cfg.stokes_shift == 5'd5, "cfg at the second start");
    write_at_cycle(clear_cycle + 1, CONTROL, CMD_ARM, error);
    check(!error && armed && armed_spectrum == 48'd30, "ARM after the clear cycle refused");
    check(cfg.stokes_shift == 5'd7, "cfg not loaded by the accepted ARM");
    stop_and_drain();
    write_register(IRQ_STATUS, 32'h3FF);

    // START_PPS: ARM in the pulse cycle, then while loading
    write_register(STOKES_SHIFT, 32'd12);
    write_register(PPS_TOLERANCE, TOLERANCE);
    write_register(PPS_PERIOD, PERIOD);
    write_register(CONTROL, CMD_START_PPS);
    starts_before = start_cycles.size();
    pin = cycle + 20;
    pps_pin_at(pin);
    pps_pin_at(pin + PERIOD);
    pin = pin + 2 * PERIOD;
    fork
      pps_pin_at(pin);
      write_at_cycle(pin + 1, CONTROL, CMD_ARM, error);
    join
    check(start_cycles.size() == starts_before + 1 && start_cycles[$] == pin + 1, $sformatf(
          "PPS start at %0d, pin at %0d", start_cycles[$], pin));
    check(error, "ARM in the PPS start pulse cycle accepted");
    expect_arm_without_effect(5'd12, "ARM in the PPS start pulse cycle");
    expect_status_bit(S_START_LOADING, 1'b1, "START_LOADING after START_PPS");
    write_register(STOKES_SHIFT, 32'd13);
    write_register(CONTROL, CMD_ARM, 1'b1);
    expect_arm_without_effect(5'd12, "ARM while START_LOADING after START_PPS");
    wait_start_loaded();
    write_register(CONTROL, CMD_ARM);
    check(armed && cfg.stokes_shift == 5'd13, "ARM after START_PPS loaded");
    stop_and_drain();
    write_register(PPS_PERIOD, 32'd0);
    write_register(IRQ_STATUS, 32'h3FF);

    // START that waited in START_PENDING
    start_run(start_cycle);
    wait_cycles(10);
    write_register(CONTROL, CMD_STOP);
    starts_before = start_cycles.size();
    write_register(CONTROL, CMD_START);
    expect_status_bit(S_START_PENDING, 1'b1, "START_PENDING");
    while (start_cycles.size() == starts_before) @(negedge clk);
    stokes_before = cfg.stokes_shift;
    write_register(STOKES_SHIFT, 32'd14);
    write_register(CONTROL, CMD_ARM, 1'b1);
    expect_arm_without_effect(stokes_before, "ARM after a pending START");
    expect_status_bit(S_START_LOADING, 1'b1, "START_LOADING after a pending START");
    stop_and_drain();
    write_register(IRQ_STATUS, 32'h3FF);

    // STOP before any spectrum reaches the filterbank: the flag clears with
    // the first idle cycle, seen by polling STATUS across it
    fb_follow = 1'b0;
    start_run(start_cycle);
    start_count = start_counts[$] + 16'd1;
    write_register(CONTROL, CMD_STOP);
    first_idle_cycle = -1;
    watch_idle = 1'b1;
    while (first_idle_cycle < 0 || last_access_cycle <= first_idle_cycle + 1) begin
      read_register(STATUS, data);
      idle_cycle = first_idle_cycle;
      check(data[S_START_LOADING] == (idle_cycle < 0 || last_access_cycle <= idle_cycle), $sformatf(
            "START_LOADING at access %0d, idle from %0d", last_access_cycle, idle_cycle));
    end
    watch_idle = 1'b0;
    check(ingress_config_count == start_count, "ingress count after a short run");
    write_register(CONTROL, CMD_ARM);
    check(armed, "ARM after a short run refused");
    write_register(CONTROL, CMD_STOP);
    fb_follow = 1'b1;
    write_register(IRQ_STATUS, 32'h3FF);

    // A commit armed while stopped and taken in the warm-up: the first frame
    // that reaches the filterbank carries the count after the start's
    fb_skip = 3;
    write_register(COMMIT_LO, 32'd1);
    write_register(STOKES_SHIFT, 32'd15);
    write_register(CONTROL, CMD_ARM);
    check(armed, "ARM while stopped refused");
    start_run(start_cycle);
    start_count = start_counts[$];
    expect_status_bit(S_START_LOADING, 1'b1, "START_LOADING with a warm-up commit");
    wait_start_loaded();
    check(filterbank_config_count != start_count + 16'd1,
          "stub filterbank saw the start's own count");
    expect_status_bit(S_COMMIT_PENDING, 1'b0, "COMMIT_PENDING after the warm-up commit");
    write_register(COMMIT_LO, 32'd30);
    write_register(CONTROL, CMD_ARM);
    check(armed, "ARM after the warm-up commit refused");
    stop_and_drain();
    fb_skip = 0;
    write_register(IRQ_STATUS, 32'h3FF);

    // Reset with the flag set
    start_run(start_cycle);
    expect_status_bit(S_START_LOADING, 1'b1, "START_LOADING before reset");
    rst_n <= 1'b0;
    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(6);
    expect_register(STATUS, 32'd0, "STATUS after reset with START_LOADING");
    write_register(CONTROL, CMD_ARM);
    check(armed, "ARM after reset refused");
    write_register(CONTROL, CMD_STOP);
    write_register(IRQ_STATUS, 32'h3FF);
  endtask

  // TABLE ACCESS BOUND
  // Access cycle a puts the request on the port from a+1. An answer in cycle
  // a+64 or earlier completes the access one cycle later, and without one the
  // access fails in cycle a+65. The stub answers in cycle a+2+table_delay.
  task automatic expect_table_bound(input string state_name, input int first_cycle = -1);
    logic [31:0] data;
    logic        error;
    int          begin_cycle;
    int          requests_before;

    // Unit that never answers
    table_delay = NEVER;
    requests_before = table_requests;
    apb_transfer(1'b0, HISTOGRAM_DATA, 32'd0, 4'h0, data, error);
    begin_cycle = first_cycle >= 0 ? first_cycle : access_begin_cycle;
    check(error && data == 32'd0, $sformatf(
          "%s: silent unit, PSLVERR %0b data 0x%08h", state_name, error, data));
    check_equal(64'(last_access_cycle), 64'(begin_cycle + 65), $sformatf(
                "%s: completion of an unanswered access", state_name));
    check_equal(64'(last_request_cycle), 64'(begin_cycle + 64), $sformatf(
                "%s: last request cycle", state_name));
    check(table_requests == requests_before + 1, $sformatf("%s: one request", state_name));
    expect_register(HISTOGRAM_INDEX, 32'd0, $sformatf("%s: index after a timeout", state_name));

    // Answer in the last cycle of the bound
    table_delay = 62;
    apb_transfer(1'b1, FB_GAIN_DATA, 32'h0012_0034, 4'hF, data, error);
    check(!error, $sformatf("%s: answer in the last cycle refused", state_name));
    check_equal(64'(last_access_cycle), 64'(access_begin_cycle + 65), $sformatf(
                "%s: completion of a last-cycle answer", state_name));
    expect_register(FB_GAIN_INDEX, 32'd1, $sformatf(
                    "%s: index after a last-cycle answer", state_name));

    // Answer one cycle too late is ignored
    table_delay = 63;
    apb_transfer(1'b0, PFB_COEF_DATA, 32'd0, 4'h0, data, error);
    check(error && data == 32'd0, $sformatf("%s: late answer taken", state_name));
    check_equal(64'(last_access_cycle), 64'(access_begin_cycle + 65), $sformatf(
                "%s: completion against a late answer", state_name));

    // Ordinary answer
    table_delay = 3;
    apb_transfer(1'b0, PFB_COEF_DATA, 32'd0, 4'h0, data, error);
    check(!error && data == 32'hDEAD_0000, $sformatf("%s: ordinary read 0x%08h", state_name, data));
    check_equal(64'(last_access_cycle), 64'(access_begin_cycle + 6), $sformatf(
                "%s: completion of an ordinary read", state_name));
    write_register(PFB_COEF_INDEX, 32'd0);
    write_register(FB_GAIN_INDEX, 32'd0);
    write_register(HISTOGRAM_INDEX, 32'd0);
  endtask

  task automatic test_table_bound_stopped();
    $display("test: table access bound while stopped");
    expect_table_bound("stopped");
  endtask

  task automatic test_table_bound_running();
    int start_cycle;
    $display("test: table access bound while running");
    start_run(start_cycle);
    expect_table_bound("running");
    check(ingress_running, "run ended during the table test");
    stop_and_drain();
  endtask

  // The first access is set up in the cycle rst_n rises and may complete no
  // earlier than three cycles later, so its bound counts from there.
  task automatic test_table_bound_after_reset();
    int rise_cycle;
    $display("test: table access bound just after reset");
    @(posedge clk) rst_n <= 1'b0;
    wait_cycles(4);
    @(negedge clk);
    rise_cycle = cycle + 1;
    fork
      begin
        @(posedge clk);
        rst_n <= 1'b1;
      end
      expect_table_bound("after reset", rise_cycle + 3);
    join
  endtask

  // TRANSIENT SEARCH: CANDIDATE ENTRIES
  function automatic kfs_search_entry_t random_entry();
    kfs_search_entry_t entry;
    entry.reserved = 1'($urandom);
    entry.width    = 3'($urandom);
    entry.sigma    = 28'($urandom);
    entry.score    = $urandom;
    entry.merged   = 8'($urandom);
    entry.trial    = 8'($urandom);
    entry.spectrum = {16'($urandom), $urandom};
    return entry;
  endfunction

  // Register words of an entry, laid out as the interface note gives them
  function automatic logic [31:0] entry_word(input kfs_search_entry_t entry, input int word);
    unique case (word)
      0: return entry.spectrum[31:0];
      1: return {entry.merged, entry.trial, entry.spectrum[47:32]};
      2: return entry.score;
      default: return {1'b0, entry.width, entry.sigma};
    endcase
  endfunction

  // Push in the cycle after the next clock edge, returning that cycle
  task automatic push_candidate(input kfs_search_entry_t entry, output int push_cycle);
    @(posedge clk);
    push_request <= 1'b1;
    push_entry   <= entry;
    @(negedge clk);
    push_cycle = cycle;
    @(posedge clk);
    push_request <= 1'b0;
  endtask

  task automatic push_at_cycle(input int target, input kfs_search_entry_t entry);
    int push_cycle;
    wait_until_cycle(target - 1);
    push_candidate(entry, push_cycle);
    check_equal(64'(push_cycle), 64'(target), "push cycle");
  endtask

  // Reads words 0 to 2, which must not pop, then word 3, which pops
  task automatic expect_entry(input kfs_search_entry_t entry, input string name);
    logic [31:0] data;
    int          pops_before;
    pops_before = pop_cycles.size();
    for (int word = 0; word < 4; word++) begin
      read_register(CANDIDATE_DATA0 + 16'(4 * word), data);
      check_equal(64'(data), 64'(entry_word(entry, word)), $sformatf("%s word %0d", name, word));
      if (word < 3) begin
        check(pop_cycles.size() == pops_before, $sformatf("%s: word %0d popped", name, word));
      end
    end
    check(pop_cycles.size() == pops_before + 1 && pop_cycles[$] == last_access_cycle, $sformatf(
          "%s: word 3 read in cycle %0d, pops %p", name, last_access_cycle, pop_cycles));
  endtask

  task automatic test_candidates();
    kfs_search_entry_t        entries     [$];
    kfs_search_entry_t        entry;
    logic              [31:0] data;
    int                       push_cycle;
    int                       pops_before;
    $display("test: candidate queue registers, pop timing and drops");
    write_register(CONTROL, CMD_STATS_CLEAR);
    write_register(IRQ_STATUS, 32'hFFF);

    // The entry type holds word w in bits [32w+31:32w]
    entry = random_entry();
    entry.reserved = 1'b0;
    check_equal(64'(entry[63:0]), {entry_word(entry, 1), entry_word(entry, 0)},
                "entry words 0 and 1 in the package type");
    check_equal(64'(entry[127:64]), {entry_word(entry, 3), entry_word(entry, 2)},
                "entry words 2 and 3 in the package type");

    // Empty queue: every word reads 0, the word 3 read still signals its access
    for (int word = 0; word < 4; word++) begin
      expect_register(CANDIDATE_DATA0 + 16'(4 * word), 32'd0, "empty queue word");
    end
    check(pop_cycles[$] == last_access_cycle, "no pop pulse for a word 3 read of an empty queue");
    expect_register(CANDIDATE_LEVEL, 32'd0, "level of an empty queue");

    // Entries in order, bit 31 of word 3 reads 0 whatever the unit drives
    for (int i = 0; i < 3; i++) begin
      entry = random_entry();
      entry.reserved = 1'(i == 0);
      entries.push_back(entry);
      push_candidate(entry, push_cycle);
    end
    wait_cycles(1);
    expect_register(CANDIDATE_LEVEL, 32'd3, "level after three pushes");
    read_register(IRQ_STATUS, data);
    check(data[I_CANDIDATE] && !data[I_SEARCH_REFUSED], $sformatf(
          "IRQ_STATUS after pushes 0x%08h", data));
    for (int i = 0; i < 3; i++) begin
      expect_entry(entries[i], $sformatf("entry %0d", i));
      expect_register(CANDIDATE_LEVEL, 32'(2 - i), "level after a pop");
    end
    entries.delete();

    // Pops on consecutive accesses
    for (int i = 0; i < 4; i++) begin
      entry = random_entry();
      entries.push_back(entry);
      push_candidate(entry, push_cycle);
    end
    wait_cycles(1);
    pops_before = pop_cycles.size();
    for (int i = 0; i < 4; i++) begin
      logic error;
      apb_transfer(1'b0, CANDIDATE_DATA3, 32'd0, 4'h0, data, error);
      check(!error, "word 3 read refused");
      check_equal(64'(data), 64'(entry_word(entries[i], 3)), $sformatf(
                  "consecutive pop %0d word 3", i));
      check(pop_cycles.size() == pops_before + i + 1 && pop_cycles[$] == last_access_cycle,
            $sformatf("consecutive pop %0d in cycle %0d", i, last_access_cycle));
    end
    expect_register(CANDIDATE_LEVEL, 32'd0, "level after consecutive pops");
    entries.delete();

    // A full queue drops a push without a pop and counts it
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      entry = random_entry();
      entries.push_back(entry);
      push_candidate(entry, push_cycle);
    end
    wait_cycles(1);
    expect_register(CANDIDATE_LEVEL, 32'(QUEUE_DEPTH), "level of a full queue");
    write_register(IRQ_STATUS, 32'hFFF);
    push_candidate(random_entry(), push_cycle);
    wait_cycles(1);
    expect_register(CANDIDATE_LEVEL, 32'(QUEUE_DEPTH), "level after a drop");
    expect_register(STAT_CANDIDATES_DROPPED, 32'd1, "drop counted");
    read_register(IRQ_STATUS, data);
    check(!data[I_CANDIDATE], "a dropped push set IRQ_STATUS.CANDIDATE");

    // A drop in the access cycle of a counter read shows in the next read
    fork
      read_at_cycle(cycle + 4, STAT_CANDIDATES_DROPPED, data);
      push_at_cycle(cycle + 4, random_entry());
    join
    check_equal(64'(data), 64'd1, "counter read in the cycle of a drop");
    expect_register(STAT_CANDIDATES_DROPPED, 32'd2, "drop in the read cycle counted after it");

    // A push and a pop in one cycle on a full queue: accepted, nothing dropped
    entry = random_entry();
    fork
      read_at_cycle(cycle + 4, CANDIDATE_DATA3, data);
      push_at_cycle(cycle + 4, entry);
    join
    check_equal(64'(data), 64'(entry_word(entries[0], 3)), "pop and push on a full queue");
    void'(entries.pop_front());
    entries.push_back(entry);
    expect_register(CANDIDATE_LEVEL, 32'(QUEUE_DEPTH), "level after a pop and a push");
    expect_register(STAT_CANDIDATES_DROPPED, 32'd2, "pop and push on a full queue dropped");
    read_register(IRQ_STATUS, data);
    check(data[I_CANDIDATE], "accepted push with a pop did not set IRQ_STATUS.CANDIDATE");
    foreach (entries[i]) expect_entry(entries[i], $sformatf("full queue entry %0d", i));
    expect_register(CANDIDATE_LEVEL, 32'd0, "level after draining");
    entries.delete();

    // A push and a pop in one cycle on an empty queue: the read returns 0
    entry = random_entry();
    fork
      read_at_cycle(cycle + 4, CANDIDATE_DATA3, data);
      push_at_cycle(cycle + 4, entry);
    join
    check_equal(64'(data), 64'd0, "pop of an empty queue with a push");
    expect_register(CANDIDATE_LEVEL, 32'd1, "level after a push into an empty queue");
    expect_entry(entry, "entry pushed with an empty pop");

    // STATS_CLEAR clears the drop counter with the others
    write_register(CONTROL, CMD_STATS_CLEAR);
    expect_register(STAT_CANDIDATES_DROPPED, 32'd0, "drop counter after STATS_CLEAR");
    write_register(IRQ_STATUS, 32'hFFF);
  endtask

  // TRANSIENT SEARCH: STATUS AND INTERRUPT BITS
  task automatic test_search_status();
    logic [31:0] data;
    $display("test: SEARCH_STATUS");
    for (int reason = 0; reason < 8; reason++) begin
      for (int admitted = 0; admitted < 2; admitted++) begin
        @(posedge clk);
        search_reason <= kfs_search_reason_e'(reason);
        searching     <= 1'(admitted);
        read_register(SEARCH_STATUS, data);
        check_equal(64'(data), {57'd0, 3'(reason), 2'd0, reason != 0, 1'(admitted)}, $sformatf(
                    "SEARCH_STATUS reason %0d searching %0d", reason, admitted));
      end
    end
    @(posedge clk);
    search_reason <= SEARCH_ADMITTED;
    searching     <= 1'b0;
  endtask

  // An event pulse in cycle t sets its bit from t+1, and irq follows in t+1
  task automatic pulse_refused(output int event_cycle);
    @(posedge clk);
    refused_event <= 1'b1;
    @(negedge clk);
    event_cycle = cycle;
    @(posedge clk);
    refused_event <= 1'b0;
  endtask

  task automatic test_search_irq();
    logic [31:0] data;
    logic        error;
    int          event_cycle;
    int          push_cycle;
    $display("test: SEARCH_REFUSED and CANDIDATE interrupt bits");
    write_register(IRQ_STATUS, 32'hFFF);
    write_register(IRQ_ENABLE, (32'h1 << I_SEARCH_REFUSED) | (32'h1 << I_CANDIDATE));
    check(!irq, "irq with no status");

    fork
      pulse_refused(event_cycle);
      begin
        do @(negedge clk); while (!refused_event);
        check(!irq, "irq in the cycle of the refusal event");
        @(negedge clk);
        check(irq, "irq in the cycle after the refusal event");
      end
    join
    expect_register(IRQ_STATUS, 32'h1 << I_SEARCH_REFUSED, "IRQ_STATUS after a refusal");
    write_register(IRQ_STATUS, 32'h1 << I_CANDIDATE);
    expect_register(IRQ_STATUS, 32'h1 << I_SEARCH_REFUSED, "W1C of the other bit");
    write_register(IRQ_STATUS, 32'h1 << I_SEARCH_REFUSED);
    check(!irq, "irq after the W1C of SEARCH_REFUSED");
    expect_register(IRQ_STATUS, 32'd0, "IRQ_STATUS after W1C");

    push_candidate(random_entry(), push_cycle);
    @(negedge clk);
    check(cycle == push_cycle + 1 && irq, "irq in the cycle after a push");
    expect_register(IRQ_STATUS, 32'h1 << I_CANDIDATE, "IRQ_STATUS after a push");

    // Enable gates the line only
    write_register(IRQ_ENABLE, 32'h1 << I_SEARCH_REFUSED);
    check(!irq, "irq with CANDIDATE disabled");
    write_register(IRQ_ENABLE, 32'h1 << I_CANDIDATE);
    check(irq, "irq with CANDIDATE enabled again");

    // Event against W1C in one cycle: the bit stays set
    fork
      write_at_cycle(cycle + 4, IRQ_STATUS, 32'h1 << I_CANDIDATE, error);
      push_at_cycle(cycle + 4, random_entry());
    join
    expect_register(IRQ_STATUS, 32'h1 << I_CANDIDATE, "push against W1C of CANDIDATE");
    fork
      write_at_cycle(cycle + 4, IRQ_STATUS, 32'hFFF, error);
      begin
        wait_until_cycle(cycle + 3);
        pulse_refused(event_cycle);
      end
    join
    check_equal(64'(event_cycle), 64'(last_access_cycle), "refusal event in the W1C cycle");
    expect_register(IRQ_STATUS, 32'h1 << I_SEARCH_REFUSED, "refusal against W1C of all bits");
    write_register(IRQ_STATUS, 32'hFFF);
    write_register(IRQ_ENABLE, 32'd0);
    for (int i = 0; i < 2; i++) read_register(CANDIDATE_DATA3, data);
    expect_register(CANDIDATE_LEVEL, 32'd0, "level after the interrupt test");
  endtask

  // TRANSIENT SEARCH: CURVE WINDOW AND CHANNEL COUNT
  // The stub search unit refuses a curve write unless ctrl_dedisp_stopped is
  // high in the request's first cycle, as the unit note states. Whether an
  // access is refused is predicted from the model of STATUS bits 0 to 4.
  task automatic curve_count_write(input logic [31:0] value, input string name, output logic error,
                                   input int target = -1);
    logic [31:0] count_before;
    logic [31:0] unused;
    read_register(SEARCH_CURVE_COUNT, count_before);
    if (target >= 0) wait_until_cycle(target - 2);
    apb_transfer(1'b1, SEARCH_CURVE_COUNT, value, 4'hF, unused, error);
    @(negedge clk);
    if (target >= 0) check_equal(64'(last_access_cycle), 64'(target), {name, ": access cycle"});
    check(error == !stopped_idle_at(last_access_cycle), $sformatf(
          "%s: SEARCH_CURVE_COUNT write in cycle %0d PSLVERR %0b", name, last_access_cycle, error));
    expect_register(SEARCH_CURVE_COUNT, error ? count_before : value & 32'h1FFF, {
                    name, ": SEARCH_CURVE_COUNT after the write"});
    check_equal(64'(curve_count), {32'd0, error ? count_before : value & 32'h1FFF}, {
                name, ": ctrl_dedisp_curve_count"});
  endtask

  task automatic curve_write(input logic [31:0] value, input string name, output logic error,
                             input int target = -1);
    logic [31:0] index_before;
    logic [31:0] index_after;
    logic [31:0] unused;
    read_register(SEARCH_CURVE_INDEX, index_before);
    if (target >= 0) wait_until_cycle(target - 2);
    apb_transfer(1'b1, SEARCH_CURVE_DATA, value, 4'hF, unused, error);
    @(negedge clk);
    if (target >= 0) check_equal(64'(access_begin_cycle), 64'(target), {name, ": access cycle"});
    check_equal(64'(curve_first_cycle), 64'(access_begin_cycle + 1), {name, ": first request cycle"
                });
    check(curve_stopped_seen == stopped_idle_at(access_begin_cycle), $sformatf(
          "%s: ctrl_dedisp_stopped %0b in the request's first cycle", name, curve_stopped_seen));
    check(error == !stopped_idle_at(access_begin_cycle), $sformatf(
          "%s: curve write PSLVERR %0b", name, error));
    read_register(SEARCH_CURVE_INDEX, index_after);
    check_equal(64'(index_after), {32'd0, error ? index_before : index_before + 32'd1}, {
                name, ": curve index after the write"});
    if (!error) begin
      check_equal(64'(table_memory[3][int'(index_before)]), 64'(value), {
                  name, ": curve entry at the unit"});
    end
  endtask

  // Access phase in cycle target, busy_hold set for that cycle and the next
  task automatic curve_access_at(input int target, input bit data_window, input bit busy_now,
                                 input bit busy_next, input string name, output logic error);
    fork
      begin
        if (data_window) curve_write(32'h0000_1234, name, error, target);
        else curve_count_write(32'd77, name, error, target);
      end
      begin
        wait_until_cycle(target - 1);
        @(posedge clk);
        busy_hold <= busy_now;
        @(posedge clk);
        busy_hold <= busy_next;
        @(posedge clk);
        busy_hold <= 1'b0;
      end
    join
  endtask

  // A unit that answers with the current tag for another window must not
  // complete the access
  task automatic cross_answer(input kfs_table_id_e unit, input int delay);
    do @(negedge clk); while (!table_req.valid);
    late_answer       = '0;
    late_answer.done  = 1'b1;
    late_answer.tag   = table_req.tag;
    late_answer.rdata = 32'hBAD0_0003;
    late_unit         = unit;
    late_cycle        = cycle + delay;
  endtask

  task automatic test_search_curve_access();
    int          start_cycle;
    int          starts_before;
    int          other_writes  [3];
    logic [31:0] data;
    logic        error;
    $display("test: SEARCH_CURVE window, SEARCH_CURVE_COUNT and the stopped rule");
    curve_rule = 1'b1;
    table_memory[3].delete();
    for (int unit = 0; unit < 3; unit++) other_writes[unit] = table_memory[unit].size();

    // Stopped and idle: writes accepted, the window routes to the search unit
    curve_count_write(32'hFFFF_F0A5, "stopped", error);
    check(!error, "count write refused while stopped");
    write_register(SEARCH_CURVE_INDEX, 32'd40);
    curve_write(32'hFFFF_ABCD, "stopped, first entry", error);
    check(!error, "curve write refused while stopped");
    curve_write(32'h0000_0042, "stopped, second entry", error);
    write_register(SEARCH_CURVE_INDEX, 32'd40);
    expect_register(SEARCH_CURVE_DATA, 32'hFFFF_ABCD, "curve read back");
    check(table_memory[3].size() == 2, "curve writes at the search unit");
    for (int unit = 0; unit < 3; unit++) begin
      check(table_memory[unit].size() == other_writes[unit], $sformatf(
            "curve write reached unit %0d", unit));
    end

    // Running: count and curve writes refused, curve reads answered
    start_run(start_cycle);
    curve_count_write(32'd9, "running", error);
    check(error, "count write accepted while running");
    curve_write(32'h0000_0001, "running", error);
    check(error, "curve write accepted while running");
    expect_register(SEARCH_CURVE_DATA, 32'h0000_0042, "curve read while running");

    // Draining after a STOP, then a pending START
    write_register(CONTROL, CMD_STOP);
    curve_count_write(32'd10, "draining", error);
    check(error, "count write accepted while draining");
    curve_write(32'h0000_0002, "draining", error);
    check(error, "curve write accepted while draining");
    starts_before = start_cycles.size();
    write_register(CONTROL, CMD_START);
    expect_status_bit(S_START_PENDING, 1'b1, "START_PENDING");
    curve_count_write(32'd11, "start pending", error);
    check(error, "count write accepted with a START pending");
    write_register(CONTROL, CMD_STOP);
    wait_idle();
    check(start_cycles.size() == starts_before, "pending START was not cancelled");
    curve_count_write(32'd12, "idle after a STOP", error);
    check(!error, "count write refused once idle");
    curve_write(32'h0000_0003, "idle after a STOP", error);
    check(!error, "curve write refused once idle");

    // A waiting START_PPS counts as not stopped
    write_register(PPS_PERIOD, PERIOD);
    write_register(CONTROL, CMD_START_PPS);
    curve_count_write(32'd13, "START_PPS armed", error);
    check(error, "count write accepted with START_PPS armed");
    curve_write(32'h0000_0004, "START_PPS armed", error);
    check(error, "curve write accepted with START_PPS armed");
    write_register(CONTROL, CMD_STOP);
    write_register(PPS_PERIOD, 32'd0);
    curve_count_write(32'd14, "after the START_PPS is cancelled", error);

    // The chain idle or busy in the access cycle decides, not the cycle after
    curve_access_at(cycle + 12, 1'b0, 1'b0, 1'b1, "count, idle then busy", error);
    check(!error && curve_count == 13'd77, "count write with the chain idle in its access cycle");
    curve_count_write(32'd14, "restore", error);
    curve_access_at(cycle + 12, 1'b0, 1'b1, 1'b0, "count, busy then idle", error);
    check(error && curve_count == 13'd14, "count write with the chain busy in its access cycle");
    curve_access_at(cycle + 12, 1'b1, 1'b0, 1'b1, "curve, idle then busy", error);
    check(!error, "curve write with the chain idle in its access cycle");
    curve_access_at(cycle + 12, 1'b1, 1'b1, 1'b0, "curve, busy then idle", error);
    check(error, "curve write with the chain busy in its access cycle");

    // Answers from the wrong unit are ignored, a silent search unit times out
    table_delay = NEVER;
    fork
      apb_transfer(1'b0, SEARCH_CURVE_DATA, 32'd0, 4'h0, data, error);
      cross_answer(TABLE_HISTOGRAM, 3);
    join
    check(error && data == 32'd0 && last_access_cycle == access_begin_cycle + 65, $sformatf(
          "curve read completed by another unit: PSLVERR %0b data 0x%08h", error, data));
    fork
      apb_transfer(1'b0, HISTOGRAM_DATA, 32'd0, 4'h0, data, error);
      cross_answer(TABLE_SEARCH_CURVE, 3);
    join
    check(error && data == 32'd0 && last_access_cycle == access_begin_cycle + 65, $sformatf(
          "histogram read completed by the search unit: PSLVERR %0b data 0x%08h", error, data));
    late_cycle  = -1;
    table_delay = 3;
    write_register(HISTOGRAM_INDEX, 32'd0);
    write_register(SEARCH_CURVE_INDEX, 32'd0);
    curve_count_write(32'd0, "restore", error);
    curve_rule = 1'b0;
  endtask

  // TRANSIENT SEARCH: SHADOWS AND COMMIT
  task automatic test_search_commit();
    int          start_cycle;
    logic [31:0] data;
    logic        error;
    $display("test: search shadows committed with the rest");
    write_register(SEARCH_CONTROL, 32'h1203_0571);
    check(
        cfg.search_enable && cfg.search_widths == 4'd7 && cfg.search_shift == 4'd5
          && cfg.search_groups == 5'd3 && cfg.search_hold == 8'h12,
        "cfg follows SEARCH_CONTROL while stopped");

    start_run(start_cycle);
    write_register(SEARCH_CONTROL, 32'h4510_0A20);
    write_register(SEARCH_K0, 32'hFF12_3456);
    write_register(SEARCH_DK, 32'h0001_BEEF);
    write_register(SEARCH_THRESHOLD, 32'h0003_0A00);
    wait_cycles(2);
    check(
        cfg.search_enable && cfg.search_widths == 4'd7 && cfg.search_k0 == 24'd0
          && cfg.search_dk == 16'd16 && cfg.search_threshold == 16'h0800,
        "cfg changed by search writes during a run");
    wait_start_loaded();
    write_register(COMMIT_LO, 32'd200);
    write_register(COMMIT_HI, 32'd0);
    write_register(CONTROL, CMD_ARM);
    check(armed, "ARM refused");
    check(
        !cfg.search_enable && cfg.search_widths == 4'd2 && cfg.search_shift == 4'd10
          && cfg.search_groups == 5'd16 && cfg.search_hold == 8'h45 && cfg.search_k0 == 24'h12_3456
          && cfg.search_dk == 16'hBEEF && cfg.search_threshold == 16'h0A00,
        "search fields not loaded at the ARM");

    // Shadows are locked while the commit is pending, the count is not a shadow
    write_register(SEARCH_CONTROL, 32'd0, 1'b1);
    write_register(SEARCH_K0, 32'd0, 1'b1);
    write_register(SEARCH_DK, 32'd0, 1'b1);
    write_register(SEARCH_THRESHOLD, 32'd0, 1'b1);
    expect_register(SEARCH_CONTROL, 32'h4510_0A20, "SEARCH_CONTROL while pending");
    expect_register(SEARCH_K0, 32'h0012_3456, "SEARCH_K0 while pending");
    expect_register(SEARCH_DK, 32'h0000_BEEF, "SEARCH_DK while pending");
    expect_register(SEARCH_THRESHOLD, 32'h0000_0A00, "SEARCH_THRESHOLD while pending");
    stop_and_drain();
    wait_cycles(4);
    read_register(STATUS, data);
    check(!data[S_COMMIT_PENDING], "commit pending after the drain");
    write_register(SEARCH_CONTROL, SEARCH_CONTROL_RESET);
    write_register(SEARCH_K0, 32'd0);
    write_register(SEARCH_DK, SEARCH_DK_RESET);
    write_register(SEARCH_THRESHOLD, SEARCH_THRESHOLD_RESET);
    write_register(IRQ_STATUS, 32'hFFF);
    error = 1'b0;
  endtask

  // TRANSIENT SEARCH: RESET
  // The first access after a reset is a word 3 read, which pops in its own
  // access cycle, three cycles after rst_n rises, and not before.
  task automatic test_search_reset();
    int          rise_cycle;
    int          push_cycle;
    int          pops_before;
    logic [31:0] data;
    logic        error;
    $display("test: search registers across a reset, pop in the first access after it");
    curve_count_write(32'd55, "before reset", error);
    write_register(SEARCH_CURVE_INDEX, 32'd9);
    write_register(SEARCH_K0, 32'd99);
    push_candidate(random_entry(), push_cycle);
    push_candidate(random_entry(), push_cycle);
    pulse_refused(push_cycle);
    @(posedge clk) rst_n <= 1'b0;
    wait_cycles(4);
    pops_before = pop_cycles.size();
    @(negedge clk);
    rise_cycle = cycle + 1;
    fork
      begin
        @(posedge clk);
        rst_n <= 1'b1;
      end
      apb_transfer(1'b0, CANDIDATE_DATA3, 32'd0, 4'h0, data, error);
    join
    check(!error && data == 32'd0, "first word 3 read after reset");
    check_equal(64'(last_access_cycle), 64'(rise_cycle + 3), "first access after reset");
    check(pop_cycles.size() == pops_before + 1 && pop_cycles[$] == rise_cycle + 3, $sformatf(
          "pop pulses %p after a reset released in cycle %0d", pop_cycles, rise_cycle + 2));
    expect_register(SEARCH_CURVE_COUNT, 32'd0, "SEARCH_CURVE_COUNT after reset");
    check(curve_count == 13'd0, "ctrl_dedisp_curve_count after reset");
    expect_register(SEARCH_CURVE_INDEX, 32'd0, "SEARCH_CURVE_INDEX after reset");
    expect_register(SEARCH_K0, 32'd0, "SEARCH_K0 after reset");
    expect_register(IRQ_STATUS, 32'd0, "IRQ_STATUS after reset");
    expect_register(CANDIDATE_LEVEL, 32'd0, "CANDIDATE_LEVEL after reset");
    expect_register(STAT_CANDIDATES_DROPPED, 32'd0, "STAT_CANDIDATES_DROPPED after reset");
  endtask

  // READS RIGHT AFTER A CHANGE
  // A read returns the value of its access cycle. A register held at setup is
  // read back to back after its write, so the read's setup phase is the first
  // cycle with the new value. A register selected at setup changes here at
  // the end of the read's setup cycle, by an event in that cycle or an input
  // from the access cycle on, so a read that returned the setup cycle's value
  // fails.
  task automatic drive_inputs_at(input int target, input bit busy, input bit halted,
                                 input bit search_on, input kfs_search_reason_e reason,
                                 input logic [31:0] head);
    wait_until_cycle(target - 1);
    @(posedge clk);
    busy_hold     <= busy;
    axi_halted    <= halted;
    searching     <= search_on;
    search_reason <= reason;
    dma_head[1]   <= head;
  endtask

  task automatic test_read_after_change();
    rw_register_t             list        [$];
    kfs_search_entry_t        entries     [$];
    logic              [31:0] value;
    logic              [31:0] first;
    logic              [31:0] data;
    logic              [31:0] expected;
    int                       read_cycle;
    int                       target;
    int                       start_cycle;
    int                       pops_before;
    int                       base;
    int                       pin;
    int                       edge_cycle;
    $display("test: reads in the cycle after a change");

    // Held at setup: written, then read back to back
    list = '{
        '{SK_T_LO, 32'hFFFF},
        '{COMMIT_LO, 32'hFFFF_FFFF},
        '{IRQ_ENABLE, 32'h0000_0FFF},
        '{RING0 + 16'h10, 32'hFFFF_FFFF},
        '{PPS_TOLERANCE, 32'hFFFF},
        '{SEARCH_THRESHOLD, 32'hFFFF},
        '{SEARCH_CURVE_COUNT, 32'h1FFF},
        '{FB_GAIN_INDEX, 32'h000F_FFFF}
    };
    foreach (list[i]) begin
      value = $urandom();
      apb_then_read(1'b1, list[i].address, value, list[i].address, first, data, read_cycle);
      check_equal(64'(data), 64'(value & list[i].mask), $sformatf(
                  "0x%04h read right after its write", list[i].address));
      write_register(list[i].address, reset_value(list[i].address));
    end
    write_register(FB_GAIN_INDEX, 32'd5);
    apb_then_read(1'b0, FB_GAIN_DATA, 32'd0, FB_GAIN_INDEX, first, data, read_cycle);
    check_equal(64'(data), 64'd6, "FB_GAIN_INDEX read right after a data access");
    write_register(FB_GAIN_INDEX, 32'd0);

    // STATUS, SEARCH_STATUS and RINGr_HEAD follow inputs that change at the
    // start of the access cycle, both ways
    target = cycle + 8;
    fork
      read_at_cycle(target, STATUS, data);
      drive_inputs_at(target, 1'b1, 1'b1, 1'b0, SEARCH_REFUSED_RATE, 32'h0000_7770);
    join
    expected = (32'h1 << S_CHAIN_BUSY) | (32'h1 << S_AXI_HALTED);
    check_equal(64'(data & expected), 64'(expected),
                "STATUS in the first cycle of CHAIN_BUSY and AXI_HALTED");
    target = cycle + 8;
    fork
      read_at_cycle(target, SEARCH_STATUS, data);
      drive_inputs_at(target, 1'b0, 1'b0, 1'b1, SEARCH_ADMITTED, 32'h0000_4560);
    join
    check_equal(64'(data), 64'h1, "SEARCH_STATUS in the first cycle of a new state");
    target = cycle + 8;
    fork
      read_at_cycle(target, RING1 + 16'h14, data);
      drive_inputs_at(target, 1'b1, 1'b0, 1'b0, SEARCH_REFUSED_RATE, 32'h0000_7770);
    join
    check_equal(64'(data), 64'h7770, "RING1_HEAD in the first cycle of a new head");
    target = cycle + 8;
    fork
      read_at_cycle(target, SEARCH_STATUS, data);
      drive_inputs_at(target, 1'b0, 1'b0, 1'b0, SEARCH_ADMITTED, 32'h0000_7770);
    join
    check_equal(64'(data), 64'h0, "SEARCH_STATUS in the first cycle after it clears");
    target = cycle + 8;
    fork
      read_at_cycle(target, RING1 + 16'h14, data);
      drive_inputs_at(target, 1'b0, 1'b0, 1'b0, SEARCH_ADMITTED, 32'h0000_4560);
    join
    check_equal(64'(data), 64'h4560, "RING1_HEAD in the first cycle of the old head");
    read_register(STATUS, data);
    check(!data[S_CHAIN_BUSY] && !data[S_AXI_HALTED], "STATUS after the inputs fall");

    // IRQ_STATUS, FFT_OVERFLOW and a counter count an event of the setup cycle
    write_register(IRQ_STATUS, 32'hFFF);
    write_register(FFT_OVERFLOW, 32'h1_FFFF);
    write_register(CONTROL, CMD_STATS_CLEAR);
    target = cycle + 8;
    fork
      read_at_cycle(target, IRQ_STATUS, data);
      begin
        wait_until_cycle(target - 2);
        @(posedge clk) dma_irq[1] <= 1'b1;
        @(posedge clk) dma_irq[1] <= 1'b0;
      end
    join
    expected = 32'h1 << I_RING1;
    check_equal(64'(data), 64'(expected), "IRQ_STATUS with the event in the setup cycle");
    target = cycle + 8;
    fork
      read_at_cycle(target, FFT_OVERFLOW, data);
      begin
        wait_until_cycle(target - 2);
        @(posedge clk) fft_overflow <= 17'h0_0040;
        @(posedge clk) fft_overflow <= '0;
      end
    join
    check_equal(64'(data), 64'h40, "FFT_OVERFLOW with the pulse in the setup cycle");
    target = cycle + 8;
    fork
      read_at_cycle(target, STAT + 16'h1C, data);
      begin
        wait_until_cycle(target - 2);
        @(posedge clk) overrange_event <= 5'd9;
        @(posedge clk) overrange_event <= 5'd4;
        @(posedge clk) overrange_event <= 5'd0;
      end
    join
    check_equal(64'(data), 64'd9, "STAT_OVERRANGE with events in the setup and access cycles");
    expect_register(STAT + 16'h1C, 32'd13, "STAT_OVERRANGE after both events");
    write_register(IRQ_STATUS, 32'hFFF);
    write_register(FFT_OVERFLOW, 32'h1_FFFF);

    // Queue: a push in the setup cycle is seen, and reads right after pops
    expect_register(CANDIDATE_LEVEL, 32'd0, "level before the queue reads");
    for (int i = 0; i < 4; i++) entries.push_back(random_entry());
    target = cycle + 8;
    fork
      read_at_cycle(target, CANDIDATE_DATA1, data);
      push_at_cycle(target - 1, entries[0]);
    join
    check_equal(64'(data), 64'(entry_word(entries[0], 1)),
                "CANDIDATE_DATA1 with a push into the empty queue in the setup cycle");
    target = cycle + 8;
    fork
      read_at_cycle(target, CANDIDATE_LEVEL, data);
      push_at_cycle(target - 1, entries[1]);
    join
    check_equal(64'(data), 64'd2, "CANDIDATE_LEVEL with a push in the setup cycle");
    push_at_cycle(cycle + 2, entries[2]);
    push_at_cycle(cycle + 2, entries[3]);
    pops_before = pop_cycles.size();
    apb_then_read(1'b0, CANDIDATE_DATA3, 32'd0, CANDIDATE_LEVEL, first, data, read_cycle);
    check_equal(64'(first), 64'(entry_word(entries[0], 3)), "first pop");
    check_equal(64'(data), 64'd3, "CANDIDATE_LEVEL read right after a pop");
    apb_then_read(1'b0, CANDIDATE_DATA3, 32'd0, CANDIDATE_DATA3, first, data, read_cycle);
    check_equal(64'(first), 64'(entry_word(entries[1], 3)), "pop before a back-to-back pop");
    check_equal(64'(data), 64'(entry_word(entries[2], 3)), "back-to-back pop");
    check(pop_cycles.size() == pops_before + 3 && pop_cycles[$] == pop_cycles[$-1] + 2, $sformatf(
          "pops %p on back-to-back reads", pop_cycles));
    apb_then_read(1'b0, CANDIDATE_DATA3, 32'd0, CANDIDATE_DATA0, first, data, read_cycle);
    check_equal(64'(first), 64'(entry_word(entries[3], 3)), "last pop");
    check_equal(64'(data), 64'd0, "CANDIDATE_DATA0 read right after the last pop");

    // CONFIG_COUNT: the stub ingress takes the start's count at the end of the
    // start pulse cycle, which is the setup cycle of a back-to-back read
    expected = {fb_count, stub_count + 16'd1};
    apb_then_read(1'b1, CONTROL, CMD_START, CONFIG_COUNT, first, data, read_cycle);
    start_cycle = read_cycle - 1;
    check(start_cycles[$] == start_cycle, "start pulse after the START access");
    check_equal(64'(data), 64'(expected), "CONFIG_COUNT read right after a start");

    // PPS count, lock and latch, each read in the cycle after its change
    write_register(CONTROL, CMD_STATS_CLEAR);
    write_register(PPS_TOLERANCE, TOLERANCE);
    write_register(PPS_PERIOD, PERIOD);
    read_register(PPS_COUNT, data);
    base = int'(data);
    pin  = cycle + 20;
    pps_pin_at(pin);
    pps_pin_at(pin + PERIOD);
    pin = pin + 2 * PERIOD;
    fork
      pps_pin_at(pin);
      read_at_cycle(pin + 2, STATUS, data);
    join
    check(data[S_PPS_LOCKED], "PPS_LOCKED in the cycle after the locking edge");

    // An edge accepted in the access cycle counts
    pin = pin + PERIOD;
    edge_cycle = pin + 1;
    fork
      pps_pin_at(pin);
      begin
        wait_until_cycle(edge_cycle - 4);
        apb_then_read(1'b0, PPS_COUNT, 32'd0, PPS_COUNT, first, data, read_cycle);
        check_equal(64'(read_cycle), 64'(edge_cycle), "PPS_COUNT read in the edge cycle");
      end
    join
    check_equal(64'(first), 64'(base + 1), "PPS_COUNT two cycles before an accepted edge");
    check_equal(64'(data), 64'(base + 2), "PPS_COUNT in the cycle of an accepted edge");

    // The latch of an edge is read in the cycle after it
    for (int field = 0; field < 3; field++) begin
      logic [15:0] address;
      int          position;
      pin = pin + PERIOD;
      edge_cycle = pin + 1;
      position = edge_cycle - start_cycle;
      unique case (field)
        0: begin
          address  = PPS_LATCH_SPECTRUM_LO;
          expected = 32'(position / FRAME_CYCLES);
        end
        1: begin
          address  = PPS_LATCH_OFFSET;
          expected = 32'(8 * (position % FRAME_CYCLES));
        end
        default: begin
          address  = PPS_LATCH_COUNT;
          expected = 32'(base + 5);
        end
      endcase
      fork
        pps_pin_at(pin);
        read_at_cycle(edge_cycle + 1, address, data);
      join
      check_equal(64'(data), 64'(expected), $sformatf(
                  "0x%04h in the cycle after an accepted edge", address));
    end

    // The count after a missing decision, and the missing counter
    edge_cycle = edge_cycle + PERIOD + TOLERANCE;
    wait_until_cycle(edge_cycle - 3);
    apb_then_read(1'b0, PPS_COUNT, 32'd0, PPS_COUNT, first, data, read_cycle);
    check_equal(64'(read_cycle), 64'(edge_cycle + 1), "PPS_COUNT read after a missing decision");
    check_equal(64'(first), 64'(base + 5), "PPS_COUNT before a missing decision");
    check_equal(64'(data), 64'(base + 6), "PPS_COUNT in the cycle after a missing decision");
    edge_cycle = edge_cycle + PERIOD;
    read_at_cycle(edge_cycle + 1, STAT + 16'h24, data);
    check_equal(64'(data), 64'd2, "STAT_PPS_MISSING in the cycle after a missing decision");

    apb_then_read(1'b1, CONTROL, CMD_STOP, STATUS, first, data, read_cycle);
    check(data[2:0] == 3'b000, $sformatf("STATUS read right after a STOP 0x%08h", data));
    wait_idle();
    write_register(PPS_PERIOD, 32'd0);
    write_register(PPS_TOLERANCE, 32'd0);
    write_register(IRQ_STATUS, 32'hFFF);
    write_register(CONTROL, CMD_STATS_CLEAR);
  endtask

  // POWER-ON RESET EDGE
  // An asynchronous reset acts in simulation only on its edge. From random
  // initial state the internal reset may already read low at time 0, so it is
  // forced through one falling edge before the first clock edge.
  initial begin
    force rst_sync_n = 1'b1;
    #0.2;
    force rst_sync_n = 1'b0;
    #0.6;
    release rst_sync_n;
  end

  // SEQUENCE
  initial begin
    // A falling edge is needed for the asynchronous resets to act
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    start_cycles.delete();
    stop_cycles.delete();
    taken_cycles.delete();
    histogram_start_cycles.delete();

    test_reset_values();
    test_read_write();
    test_errors();
    test_tables();
    test_table_late_answer();
    test_commit();
    test_stop_commit();
    test_arm_stopped();
    test_start_pending();
    test_pps();
    test_pps_start_races();
    test_pps_phase_jump();
    test_pps_tolerance_lowered();
    test_pps_tolerance_at_missing();
    test_w1c_irq_stats();
    test_start_loading();
    test_reset_mid_traffic(1'b0);
    test_reset_mid_traffic(1'b1);
    test_table_bound_stopped();
    test_table_bound_running();
    test_table_bound_after_reset();
    test_candidates();
    test_search_status();
    test_search_irq();
    test_search_curve_access();
    test_search_commit();
    test_read_after_change();
    test_search_reset();

    check(pop_cycles == data3_access_cycles, $sformatf(
          "pop pulses %0d, word 3 reads %0d", pop_cycles.size(), data3_access_cycles.size()));

    if (errors == 0) begin
      $display("PASS tb_kfs_ctrl");
      $finish;
    end else begin
      $display("FAIL tb_kfs_ctrl: %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    wait (cycle == WATCHDOG_CYCLES);
    $display("FAIL tb_kfs_ctrl: watchdog at cycle %0d", cycle);
    $fatal(1);
  end

endmodule

bind kfs_ctrl kfs_ctrl_checker u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .apb_psel      (apb_psel),
    .apb_penable   (apb_penable),
    .apb_pwrite    (apb_pwrite),
    .apb_paddr     (apb_paddr),
    .apb_pwdata    (apb_pwdata),
    .apb_pready    (apb_pready),
    .apb_pslverr   (apb_pslverr),
    .commit_armed  (commit_armed),
    .commit_pending(commit_pending),
    .commit_taken  (commit_taken),
    .arm_accept    (u_run.arm_accept),
    .run_active    (run_active),
    .shadow        (shadow_q),
    .cfg           (ctrl_units_cfg),
    .start         (ctrl_ingress_start),
    .stop          (ctrl_ingress_stop),
    .table_req     (ctrl_units_table_req),
    .table_answer  (u_table.response.done)
);
