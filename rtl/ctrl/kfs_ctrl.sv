// Control unit with the APB register map, run control, counters and interrupt.
module kfs_ctrl
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    input  logic pps,
    output logic irq,

    // To the units
    output kfs_cfg_t                                ctrl_units_cfg,
    output kfs_ingress_live_t                       ctrl_ingress_live,
    output kfs_ring_cfg_t     [          RINGS-1:0] ctrl_dma_ring,
    output logic                                    ctrl_ingress_start,
    output logic                                    ctrl_ingress_stop,
    output logic                                    ctrl_ingress_commit_armed,
    output logic              [     SPECTRUM_W-1:0] ctrl_ingress_commit_spectrum,
    output logic              [    PPS_COUNT_W-1:0] ctrl_ingress_pps_count,
    output logic              [SAMPLE_OFFSET_W-1:0] ctrl_ingress_sample_offset,
    output kfs_table_req_t                          ctrl_units_table_req,

    // From the units
    input logic                                      ingress_ctrl_running,
    input logic           [    SPECTRUM_W-1:0]       ingress_ctrl_spectrum,
    input logic                                      ingress_ctrl_commit_taken,
    input logic           [CONFIG_COUNT_W-1:0]       ingress_ctrl_config_count,
    input logic                                      ingress_ctrl_spectrum_event,
    input logic                                      ingress_ctrl_zero_filled_event,
    input logic           [               4:0]       ingress_ctrl_overrange_event,
    input logic                                      ingress_ctrl_pattern_error_event,
    input kfs_table_rsp_t                            ingress_ctrl_table_rsp,
    input kfs_table_rsp_t                            pfb_ctrl_table_rsp,
    input kfs_table_rsp_t                            filterbank_ctrl_table_rsp,
    input logic           [FFT_STAGES_MAX-1:0]       fft_ctrl_overflow,
    input logic                                      fft_ctrl_spectrum_overflow,
    input logic                                      stokes_ctrl_saturation_event,
    input logic           [               4:0]       sk_ctrl_flagged_event,
    input logic           [CONFIG_COUNT_W-1:0]       filterbank_ctrl_config_count,
    input logic           [         RINGS-1:0][31:0] dma_ctrl_head,
    input logic           [         RINGS-1:0]       dma_ctrl_irq,
    input logic           [         RINGS-1:0]       dma_ctrl_published_event,
    input logic           [         RINGS-1:0]       dma_ctrl_dropped_event,
    input logic                                      dma_ctrl_axi_error_event,
    input logic                                      dma_ctrl_axi_halted,
    input logic                                      chain_busy,

    // Transient search
    output logic                      ctrl_dedisp_stopped,
    output logic               [12:0] ctrl_dedisp_curve_count,
    output logic                      ctrl_dedisp_pop,
    input  kfs_table_rsp_t            dedisp_ctrl_table_rsp,
    input  kfs_search_entry_t         dedisp_ctrl_head,
    input  logic               [ 6:0] dedisp_ctrl_level,
    input  logic                      dedisp_ctrl_candidate_event,
    input  logic                      dedisp_ctrl_dropped_event,
    input  logic                      dedisp_ctrl_refused_event,
    input  logic                      dedisp_ctrl_searching,
    input  kfs_search_reason_e        dedisp_ctrl_reason
);

  // ADDRESS MAP
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CONTROL = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT_LO = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT_HI = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] ADDR_CONFIG_COUNT = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] ADDR_FFT_OVERFLOW = 16'h0028;

  localparam logic [APB_ADDR_W-1:0] ADDR_FFT_SHIFT = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] ADDR_STOKES_SHIFT = 16'h0104;
  localparam logic [APB_ADDR_W-1:0] ADDR_SK_M = 16'h0108;
  localparam logic [APB_ADDR_W-1:0] ADDR_SK_S2_SHIFT = 16'h010C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SK_T_LO = 16'h0110;
  localparam logic [APB_ADDR_W-1:0] ADDR_SK_T_HI = 16'h0114;
  localparam logic [APB_ADDR_W-1:0] ADDR_INTEG_LENGTH = 16'h0118;
  localparam logic [APB_ADDR_W-1:0] ADDR_FB_CONTROL = 16'h011C;
  localparam logic [APB_ADDR_W-1:0] ADDR_FB_TIME_SUM = 16'h0120;
  localparam logic [APB_ADDR_W-1:0] ADDR_DIODE_CONTROL = 16'h0124;
  localparam logic [APB_ADDR_W-1:0] ADDR_DIODE_PERIOD = 16'h0128;
  localparam logic [APB_ADDR_W-1:0] ADDR_DIODE_ON = 16'h012C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SOURCE_CONTROL = 16'h0130;
  localparam logic [APB_ADDR_W-1:0] ADDR_SOURCE_TONE_STEP = 16'h0134;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEARCH_CONTROL = 16'h0138;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEARCH_K0 = 16'h013C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEARCH_DK = 16'h0140;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEARCH_THRESHOLD = 16'h0144;

  localparam logic [APB_ADDR_W-1:0] ADDR_INGRESS_CONTROL = 16'h0200;
  localparam logic [APB_ADDR_W-1:0] ADDR_HISTOGRAM_CYCLES = 16'h0204;
  localparam logic [APB_ADDR_W-1:0] ADDR_HISTOGRAM_CONTROL = 16'h0208;

  localparam logic [APB_ADDR_W-1:0] ADDR_RING_BASE = 16'h0300;  // ring r at + 0x40 r
  localparam logic [3:0] RING_CONTROL = 4'h0;
  localparam logic [3:0] RING_BASE_LO = 4'h1;
  localparam logic [3:0] RING_BASE_HI = 4'h2;
  localparam logic [3:0] RING_SIZE = 4'h3;
  localparam logic [3:0] RING_TAIL = 4'h4;
  localparam logic [3:0] RING_HEAD = 4'h5;
  localparam logic [3:0] RING_IRQ_COUNT = 4'h6;
  localparam logic [3:0] RING_IRQ_TIMEOUT = 4'h7;

  localparam logic [APB_ADDR_W-1:0] ADDR_STAT_BASE = 16'h0400;

  localparam logic [APB_ADDR_W-1:0] ADDR_PPS_PERIOD = 16'h0500;
  localparam logic [APB_ADDR_W-1:0] ADDR_PPS_TOLERANCE = 16'h0504;
  localparam logic [APB_ADDR_W-1:0] ADDR_PPS_LATCH_SPECTRUM_LO = 16'h0508;
  localparam logic [APB_ADDR_W-1:0] ADDR_PPS_LATCH_SPECTRUM_HI = 16'h050C;
  localparam logic [APB_ADDR_W-1:0] ADDR_PPS_LATCH_OFFSET = 16'h0510;
  localparam logic [APB_ADDR_W-1:0] ADDR_PPS_LATCH_COUNT = 16'h0514;
  localparam logic [APB_ADDR_W-1:0] ADDR_PPS_COUNT = 16'h0518;

  localparam logic [APB_ADDR_W-1:0] ADDR_TABLE_BASE = 16'h0600;  // index, data per window

  localparam logic [APB_ADDR_W-1:0] ADDR_SEARCH_STATUS = 16'h0700;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEARCH_CURVE_COUNT = 16'h0704;
  localparam logic [APB_ADDR_W-1:0] ADDR_CANDIDATE_LEVEL = 16'h0708;
  localparam logic [APB_ADDR_W-1:0] ADDR_CANDIDATE_DATA0 = 16'h0710;
  localparam logic [APB_ADDR_W-1:0] ADDR_CANDIDATE_DATA1 = 16'h0714;
  localparam logic [APB_ADDR_W-1:0] ADDR_CANDIDATE_DATA2 = 16'h0718;
  localparam logic [APB_ADDR_W-1:0] ADDR_CANDIDATE_DATA3 = 16'h071C;

  // IDENTIFICATION AND DEFAULTS
  localparam logic [31:0] ID_VALUE = 32'h4B46_0100;
  localparam int unsigned STAT_COUNTERS = 15;
  localparam int unsigned IRQ_W = 12;
  localparam int unsigned TABLE_WINDOWS = 4;
  localparam int unsigned TABLE_TIMEOUT = 64;  // request cycles before a table access fails

  localparam int unsigned IRQ_RING0 = 0;
  localparam int unsigned IRQ_RING1 = 1;
  localparam int unsigned IRQ_COMMIT_DONE = 2;
  localparam int unsigned IRQ_LATE_ARM = 3;
  localparam int unsigned IRQ_PPS_MISSING = 4;
  localparam int unsigned IRQ_PPS_DOUBLED = 5;
  localparam int unsigned IRQ_PPS_ACCEPTED = 6;
  localparam int unsigned IRQ_AXI_ERROR = 7;
  localparam int unsigned IRQ_RECORD_DROPPED = 8;
  localparam int unsigned IRQ_FFT_OVERFLOW = 9;
  localparam int unsigned IRQ_SEARCH_REFUSED = 10;
  localparam int unsigned IRQ_CANDIDATE = 11;

  localparam int unsigned COMMAND_START = 0;
  localparam int unsigned COMMAND_START_PPS = 1;
  localparam int unsigned COMMAND_STOP = 2;
  localparam int unsigned COMMAND_ARM = 3;
  localparam int unsigned COMMAND_STATS_CLEAR = 8;

  localparam logic [FFT_STAGES_MAX-1:0] FFT_SHIFT_DEFAULT = 17'h15554;

  localparam kfs_cfg_t CFG_DEFAULT = '{
      fft_shift: FFT_SHIFT_DEFAULT,
      stokes_shift: 5'd17,
      sk_m: 9'd64,
      sk_s2_shift: 5'd10,
      sk_t_lo: 16'h0000,
      sk_t_hi: 16'hFFFF,
      integ_length: 17'd1024,
      fb_enable: 1'b0,
      fb_channel_log2: 3'd0,
      fb_time_sum: 9'd1,
      fb_bits: 2'd0,
      fb_shift: 5'd0,
      diode_enable: 1'b0,
      diode_period: 16'd64,
      diode_on: 16'd32,
      diode_settle: 8'd0,
      source_enable: 1'b0,
      source_tone_step: 32'd0,
      source_tone_amplitude: 8'd0,
      source_noise_amplitude: 8'd0,
      search_enable: 1'b0,
      search_widths: 4'd8,
      search_shift: 4'd8,
      search_groups: 5'd4,
      search_hold: 8'd8,
      search_k0: 24'd0,
      search_dk: 16'd16,
      search_threshold: 16'h0800
  };

  localparam kfs_ring_cfg_t RING_DEFAULT = '{
      enable: 1'b0,
      base: '0,
      size: '0,
      tail: 32'd0,
      irq_count: 16'd1,
      irq_timeout: 32'd0
  };

  // APB ACCESS
  logic alive_q;  // low through reset, so PREADY stays low until the internal reset releases
  logic access;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign access = apb_psel & apb_penable;

  // REGISTER STATE
  kfs_cfg_t                                                  shadow_q;
  kfs_cfg_t                                                  shadow_d;
  kfs_ingress_live_t                                         live_q;
  kfs_ring_cfg_t     [         RINGS-1:0]                    ring_q;
  logic              [              31:0]                    commit_low_q;
  logic              [   SPECTRUM_W-33:0]                    commit_high_q;
  logic              [    SPECTRUM_W-1:0]                    commit_spectrum;
  logic              [         IRQ_W-1:0]                    irq_status_q;
  logic              [         IRQ_W-1:0]                    irq_enable_q;
  logic              [FFT_STAGES_MAX-1:0]                    fft_overflow_q;
  logic              [              31:0]                    pps_period_q;
  logic              [              15:0]                    pps_tolerance_q;
  logic              [ TABLE_WINDOWS-1:0][TABLE_INDEX_W-1:0] table_index_q;
  logic              [              12:0]                    curve_count_q;
  logic                                                      stopped_idle;
  logic                                                      stopped_idle_q;

  logic                                                      run_active;
  logic                                                      start_pending;
  logic                                                      pps_start_armed;
  logic                                                      commit_armed;
  logic                                                      commit_pending;
  logic                                                      commit_taken;
  logic                                                      start_loading;
  logic                                                      arm_blocked;
  logic                                                      late_arm;
  logic                                                      arm_refused;
  logic                                                      commit_complete;

  assign commit_spectrum = {commit_high_q, commit_low_q};

  // PPS, COUNTERS, TABLES
  logic                                      pps_accept;
  logic                                      pps_missing;
  logic                                      pps_doubled;
  logic                                      pps_locked;
  logic          [     SPECTRUM_W-1:0]       latch_spectrum;
  logic          [SAMPLE_OFFSET_W-1:0]       latch_offset;
  logic          [    PPS_COUNT_W-1:0]       latch_pps_count;
  logic                                      latch_valid;
  logic                                      pps_period_write;
  logic          [    PPS_COUNT_W-1:0]       pps_count_now;  // count of this cycle's pin beat

  logic          [  STAT_COUNTERS-1:0][ 4:0] stat_increment;
  logic          [  STAT_COUNTERS-1:0][31:0] stat_count;
  logic                                      stats_clear;

  logic                                      table_request;
  logic                                      table_done;
  logic                                      table_error;
  logic          [     APB_DATA_W-1:0]       table_rdata;
  kfs_table_id_e                             table_id;
  logic          [                1:0]       table_window;

  // SETUP DECODE
  // The address is classified in the setup phase and held through the access
  // phase, because a decode behind the port in the access cycle misses 384 MHz.
  // APB4 keeps PADDR, PWRITE, PWDATA and PSTRB stable from setup to completion.
  // The decode also loads in access cycles before the release, because a
  // setup phase during reset is otherwise lost.
  typedef struct packed {
    logic       mapped;
    logic       read_only;
    logic       shadow_hit;
    logic       geometry_hit;
    logic       ring_hit;
    logic       stat_hit;
    logic       table_hit;
    logic       table_path;
    logic       strobe_error;
    logic       write;
    logic       control_hit;
    logic       irq_status_hit;
    logic       fft_overflow_hit;
    logic       pps_period_hit;
    logic       curve_count_hit;
    logic       candidate_pop_hit;
    logic [3:0] command;
    logic       command_several;
  } kfs_ctrl_decode_t;

  logic             [APB_ADDR_W-1:0] setup_address;
  logic                              setup_load;
  logic                              setup_ring_hit;
  logic             [           3:0] setup_ring_offset;
  logic                              setup_stat_hit;
  logic                              setup_table_hit;
  logic                              setup_strobe_error;
  logic                              mapped;
  logic                              read_only;
  logic                              shadow_hit;
  logic                              geometry_hit;
  kfs_ctrl_decode_t                  decode_d;
  kfs_ctrl_decode_t                  decode_q;
  logic             [APB_ADDR_W-1:0] address_q;

  assign setup_address = apb_paddr;
  assign setup_load = apb_psel & (~apb_penable | ~alive_q);
  assign setup_ring_hit = (setup_address[15:7] == ADDR_RING_BASE[15:7]) && (setup_address[5] == 1'b0);
  assign setup_ring_offset = {1'b0, setup_address[4:2]};
  assign setup_stat_hit = (setup_address[15:6] == ADDR_STAT_BASE[15:6])
                        && (setup_address[5:2] < STAT_COUNTERS[3:0]);
  assign setup_table_hit = (setup_address[15:5] == ADDR_TABLE_BASE[15:5]);
  assign setup_strobe_error = apb_pwrite & (apb_pstrb != 4'hF);

  always_comb begin
    mapped       = 1'b1;
    read_only    = 1'b0;
    shadow_hit   = 1'b0;
    geometry_hit = 1'b0;

    if (setup_address[1:0] != 2'b00) begin
      mapped = 1'b0;
    end else if (setup_ring_hit) begin
      unique case (setup_ring_offset)
        RING_BASE_LO, RING_BASE_HI, RING_SIZE: geometry_hit = 1'b1;
        RING_HEAD: read_only = 1'b1;
        default: ;
      endcase
    end else if (setup_stat_hit) begin
      read_only = 1'b1;
    end else if (!setup_table_hit) begin
      unique case (setup_address)
        ADDR_ID, ADDR_BUILD, ADDR_STATUS, ADDR_CONFIG_COUNT: read_only = 1'b1;
        ADDR_CONTROL, ADDR_COMMIT_LO, ADDR_COMMIT_HI, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_FFT_OVERFLOW:
        ;

        ADDR_FFT_SHIFT, ADDR_STOKES_SHIFT, ADDR_SK_M, ADDR_SK_S2_SHIFT, ADDR_SK_T_LO, ADDR_SK_T_HI,
        ADDR_INTEG_LENGTH, ADDR_FB_CONTROL, ADDR_FB_TIME_SUM, ADDR_DIODE_CONTROL, ADDR_DIODE_PERIOD,
        ADDR_DIODE_ON, ADDR_SOURCE_CONTROL, ADDR_SOURCE_TONE_STEP, ADDR_SEARCH_CONTROL,
        ADDR_SEARCH_K0, ADDR_SEARCH_DK, ADDR_SEARCH_THRESHOLD:
        shadow_hit = 1'b1;

        ADDR_INGRESS_CONTROL, ADDR_HISTOGRAM_CYCLES, ADDR_HISTOGRAM_CONTROL: ;

        ADDR_PPS_PERIOD, ADDR_PPS_TOLERANCE: ;
        ADDR_PPS_LATCH_SPECTRUM_LO, ADDR_PPS_LATCH_SPECTRUM_HI, ADDR_PPS_LATCH_OFFSET:
        read_only = 1'b1;
        ADDR_PPS_LATCH_COUNT: begin
          read_only = 1'b1;
        end
        ADDR_PPS_COUNT: begin
          read_only = 1'b1;
        end

        ADDR_SEARCH_CURVE_COUNT: ;
        ADDR_SEARCH_STATUS, ADDR_CANDIDATE_LEVEL, ADDR_CANDIDATE_DATA0, ADDR_CANDIDATE_DATA1,
        ADDR_CANDIDATE_DATA2, ADDR_CANDIDATE_DATA3:
        read_only = 1'b1;
        default: mapped = 1'b0;
      endcase
    end
  end

  always_comb begin
    decode_d.mapped = mapped;
    decode_d.read_only = read_only;
    decode_d.shadow_hit = shadow_hit;
    decode_d.geometry_hit = geometry_hit;
    decode_d.ring_hit = setup_ring_hit;
    decode_d.stat_hit = setup_stat_hit;
    decode_d.table_hit = setup_table_hit;
    decode_d.table_path       = setup_table_hit & setup_address[2] & ~setup_strobe_error
                              & (setup_address[1:0] == 2'b00);
    decode_d.strobe_error = setup_strobe_error;
    decode_d.write = apb_pwrite;
    decode_d.control_hit = (setup_address == ADDR_CONTROL);
    decode_d.irq_status_hit = (setup_address == ADDR_IRQ_STATUS);
    decode_d.fft_overflow_hit = (setup_address == ADDR_FFT_OVERFLOW);
    decode_d.pps_period_hit = apb_pwrite & ~setup_strobe_error & (setup_address == ADDR_PPS_PERIOD);
    decode_d.curve_count_hit = (setup_address == ADDR_SEARCH_CURVE_COUNT);
    decode_d.candidate_pop_hit = (setup_address == ADDR_CANDIDATE_DATA3) & ~apb_pwrite;
    decode_d.command = apb_pwdata[3:0];
    decode_d.command_several = (apb_pwdata[3:0] & (apb_pwdata[3:0] - 4'd1)) != 4'd0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_q  <= '0;
      address_q <= '0;
    end else if (setup_load) begin
      decode_q  <= decode_d;
      address_q <= setup_address;
    end
  end

  // ACCESS FIELDS
  logic       ring_select;
  logic [3:0] ring_offset;
  logic [3:0] stat_select;
  logic       table_data;
  logic       table_path;

  assign ring_select  = address_q[6];
  assign ring_offset  = {1'b0, address_q[4:2]};
  assign stat_select  = address_q[5:2];
  assign table_window = address_q[4:3];
  assign table_data   = address_q[2];
  assign table_path   = decode_q.table_path;

  always_comb begin
    unique case (table_window)
      2'd0: table_id = TABLE_PFB_COEF;
      2'd1: table_id = TABLE_FB_GAIN;
      2'd2: table_id = TABLE_HISTOGRAM;
      2'd3: table_id = TABLE_SEARCH_CURVE;
    endcase
  end

  // READ SELECT
  // A register that only an APB write changes is read in the setup phase,
  // because no write completes between setup and access. Status, interrupt
  // status, counters, the PPS time base, the table answer and the values from
  // other units can change in that cycle, so they are read in the access
  // cycle through a one-hot select taken at setup.
  typedef struct packed {
    logic             status;
    logic             config_count;
    logic             irq_status;
    logic             fft_overflow;
    logic [RINGS-1:0] ring_head;
    logic             latch_spectrum_low;
    logic             latch_spectrum_high;
    logic             latch_offset;
    logic             latch_count;
    logic             pps_count;
    logic             search_status;
    logic             candidate_level;
    logic [3:0]       candidate;
  } kfs_ctrl_read_select_t;

  logic                         setup_ring_select;
  logic                  [31:0] setup_data;
  kfs_ctrl_read_select_t        setup_select;
  logic                  [31:0] held_data_q;
  kfs_ctrl_read_select_t        read_select_q;

  assign setup_ring_select = setup_address[6];

  always_comb begin
    setup_data   = '0;
    setup_select = '0;

    if (setup_address[1:0] != 2'b00) begin
      setup_data = '0;
    end else if (setup_ring_hit) begin
      unique case (setup_ring_offset)
        RING_CONTROL:   setup_data = {31'd0, ring_q[setup_ring_select].enable};
        RING_BASE_LO:   setup_data = {ring_q[setup_ring_select].base[31:12], 12'd0};
        RING_BASE_HI:   setup_data = ring_q[setup_ring_select].base[63:32];
        RING_SIZE:      setup_data = {ring_q[setup_ring_select].size, 12'd0};
        RING_TAIL:      setup_data = ring_q[setup_ring_select].tail;
        RING_HEAD:      setup_select.ring_head[setup_ring_select] = 1'b1;
        RING_IRQ_COUNT: setup_data = {16'd0, ring_q[setup_ring_select].irq_count};
        default:        setup_data = ring_q[setup_ring_select].irq_timeout;
      endcase
    end else if (setup_table_hit && !decode_d.table_path) begin
      setup_data = {{(32 - TABLE_INDEX_W) {1'b0}}, table_index_q[setup_address[4:3]]};
    end else begin
      unique case (setup_address)
        ADDR_ID:           setup_data = ID_VALUE;
        ADDR_BUILD:        setup_data = LOG2_POINTS;
        ADDR_CONTROL:      setup_data = '0;
        ADDR_STATUS:       setup_select.status = 1'b1;
        ADDR_COMMIT_LO:    setup_data = commit_low_q;
        ADDR_COMMIT_HI:    setup_data = {16'd0, commit_high_q};
        ADDR_CONFIG_COUNT: setup_select.config_count = 1'b1;
        ADDR_IRQ_STATUS:   setup_select.irq_status = 1'b1;
        ADDR_IRQ_ENABLE:   setup_data = {{(32 - IRQ_W) {1'b0}}, irq_enable_q};
        ADDR_FFT_OVERFLOW: setup_select.fft_overflow = 1'b1;

        ADDR_FFT_SHIFT: setup_data = {15'd0, shadow_q.fft_shift};
        ADDR_STOKES_SHIFT: setup_data = {27'd0, shadow_q.stokes_shift};
        ADDR_SK_M: setup_data = {23'd0, shadow_q.sk_m};
        ADDR_SK_S2_SHIFT: setup_data = {27'd0, shadow_q.sk_s2_shift};
        ADDR_SK_T_LO: setup_data = {16'd0, shadow_q.sk_t_lo};
        ADDR_SK_T_HI: setup_data = {16'd0, shadow_q.sk_t_hi};
        ADDR_INTEG_LENGTH: setup_data = {15'd0, shadow_q.integ_length};
        ADDR_FB_CONTROL:
        setup_data = {
          11'd0,
          shadow_q.fb_shift,
          6'd0,
          shadow_q.fb_bits,
          1'b0,
          shadow_q.fb_channel_log2,
          3'd0,
          shadow_q.fb_enable
        };
        ADDR_FB_TIME_SUM: setup_data = {23'd0, shadow_q.fb_time_sum};
        ADDR_DIODE_CONTROL:
        setup_data = {16'd0, shadow_q.diode_settle, 7'd0, shadow_q.diode_enable};
        ADDR_DIODE_PERIOD: setup_data = {16'd0, shadow_q.diode_period};
        ADDR_DIODE_ON: setup_data = {16'd0, shadow_q.diode_on};
        ADDR_SOURCE_CONTROL:
        setup_data = {
          8'd0,
          shadow_q.source_noise_amplitude,
          shadow_q.source_tone_amplitude,
          7'd0,
          shadow_q.source_enable
        };
        ADDR_SOURCE_TONE_STEP: setup_data = shadow_q.source_tone_step;
        ADDR_SEARCH_CONTROL:
        setup_data = {
          shadow_q.search_hold,
          3'd0,
          shadow_q.search_groups,
          4'd0,
          shadow_q.search_shift,
          shadow_q.search_widths,
          3'd0,
          shadow_q.search_enable
        };
        ADDR_SEARCH_K0: setup_data = {8'd0, shadow_q.search_k0};
        ADDR_SEARCH_DK: setup_data = {16'd0, shadow_q.search_dk};
        ADDR_SEARCH_THRESHOLD: setup_data = {16'd0, shadow_q.search_threshold};

        ADDR_INGRESS_CONTROL:
        setup_data = {16'd0, live_q.overrange_level, 7'd0, live_q.align_check_enable};
        ADDR_HISTOGRAM_CYCLES: setup_data = live_q.histogram_cycles;
        ADDR_HISTOGRAM_CONTROL: setup_data = '0;

        ADDR_PPS_PERIOD: setup_data = pps_period_q;
        ADDR_PPS_TOLERANCE: setup_data = {16'd0, pps_tolerance_q};
        ADDR_PPS_LATCH_SPECTRUM_LO: setup_select.latch_spectrum_low = 1'b1;
        ADDR_PPS_LATCH_SPECTRUM_HI: setup_select.latch_spectrum_high = 1'b1;
        ADDR_PPS_LATCH_OFFSET: setup_select.latch_offset = 1'b1;
        ADDR_PPS_LATCH_COUNT: setup_select.latch_count = 1'b1;
        ADDR_PPS_COUNT: setup_select.pps_count = 1'b1;

        ADDR_SEARCH_STATUS: setup_select.search_status = 1'b1;
        ADDR_SEARCH_CURVE_COUNT: setup_data = {19'd0, curve_count_q};
        ADDR_CANDIDATE_LEVEL: setup_select.candidate_level = 1'b1;
        ADDR_CANDIDATE_DATA0: setup_select.candidate[0] = 1'b1;
        ADDR_CANDIDATE_DATA1: setup_select.candidate[1] = 1'b1;
        ADDR_CANDIDATE_DATA2: setup_select.candidate[2] = 1'b1;
        ADDR_CANDIDATE_DATA3: setup_select.candidate[3] = 1'b1;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_data_q   <= '0;
      read_select_q <= '0;
    end else if (setup_load) begin
      held_data_q   <= setup_data;
      read_select_q <= setup_select;
    end
  end

  // READ DATA
  logic [31:0] status_word;
  logic [31:0] access_data;

  assign status_word = {
    20'd0,
    start_loading,
    dma_ctrl_axi_halted,
    pps_locked,
    late_arm,
    commit_taken,
    commit_armed,
    commit_pending,
    chain_busy,
    ingress_ctrl_running,
    pps_start_armed,
    start_pending,
    run_active
  };

  always_comb begin
    access_data = '0;
    if (read_select_q.status) begin
      access_data |= status_word;
    end
    if (read_select_q.config_count) begin
      access_data |= {filterbank_ctrl_config_count, ingress_ctrl_config_count};
    end
    if (read_select_q.irq_status) begin
      access_data |= {{(32 - IRQ_W) {1'b0}}, irq_status_q};
    end
    if (read_select_q.fft_overflow) begin
      access_data |= {15'd0, fft_overflow_q};
    end
    for (int r = 0; r < RINGS; r++) begin
      if (read_select_q.ring_head[r]) begin
        access_data |= dma_ctrl_head[r];
      end
    end
    if (decode_q.stat_hit && address_q[1:0] == 2'b00) begin
      access_data |= stat_count[stat_select];
    end
    if (read_select_q.latch_spectrum_low) begin
      access_data |= latch_spectrum[31:0];
    end
    if (read_select_q.latch_spectrum_high) begin
      access_data |= {latch_valid, 15'd0, latch_spectrum[SPECTRUM_W-1:32]};
    end
    if (read_select_q.latch_offset) begin
      access_data |= latch_offset;
    end
    if (read_select_q.latch_count) begin
      access_data |= latch_pps_count;
    end
    if (read_select_q.pps_count) begin
      access_data |= pps_count_now;
    end
    if (read_select_q.search_status) begin
      access_data |= {
        25'd0,
        dedisp_ctrl_reason,
        2'd0,
        dedisp_ctrl_reason != SEARCH_ADMITTED,
        dedisp_ctrl_searching
      };
    end
    if (read_select_q.candidate_level) begin
      access_data |= {25'd0, dedisp_ctrl_level};
    end
    if (read_select_q.candidate[0]) begin
      access_data |= dedisp_ctrl_head.spectrum[31:0];
    end
    if (read_select_q.candidate[1]) begin
      access_data |= {
        dedisp_ctrl_head.merged, dedisp_ctrl_head.trial, dedisp_ctrl_head.spectrum[SPECTRUM_W-1:32]
      };
    end
    if (read_select_q.candidate[2]) begin
      access_data |= dedisp_ctrl_head.score;
    end
    if (read_select_q.candidate[3]) begin
      access_data |= {1'b0, dedisp_ctrl_head.width, dedisp_ctrl_head.sigma};
    end
    if (table_path) begin
      access_data |= table_rdata;
    end
  end

  // COMMAND CHECKS
  logic [3:0] command;
  logic       control_error;
  logic       run_busy;

  assign run_busy = run_active | start_pending | pps_start_armed;
  assign command  = decode_q.command;

  always_comb begin
    control_error = decode_q.command_several;
    if (command[COMMAND_START] && run_busy) begin
      control_error = 1'b1;
    end
    if (command[COMMAND_START_PPS] && (run_busy || (pps_period_q == '0))) begin
      control_error = 1'b1;
    end
    // An ARM in the start cycle would load the bank before any unit has taken
    // the start's count, so it is refused like one during START_LOADING.
    if (command[COMMAND_ARM] && (commit_pending || arm_blocked)) begin
      control_error = 1'b1;
    end
  end

  // RESPONSE
  logic access_error;
  logic write_enable;

  always_comb begin
    access_error = ~decode_q.mapped;
    if (decode_q.write) begin
      if (decode_q.strobe_error || decode_q.read_only) begin
        access_error = 1'b1;
      end
      if (decode_q.shadow_hit && commit_pending) begin
        access_error = 1'b1;
      end
      if (decode_q.geometry_hit && ring_q[ring_select].enable) begin
        access_error = 1'b1;
      end
      if (decode_q.control_hit && control_error) begin
        access_error = 1'b1;
      end
      if (decode_q.curve_count_hit && !stopped_idle) begin
        access_error = 1'b1;
      end
    end
    if (table_path) begin
      access_error = table_error;
    end
  end

  assign apb_pready = alive_q & (~table_path | table_done);
  assign apb_prdata = held_data_q | access_data;
  assign apb_pslverr = access & apb_pready & access_error;
  assign write_enable = access & alive_q & decode_q.write & ~table_path & ~access_error;

  assign table_request = access & alive_q & table_path;

  // Protection bits carry no meaning for this slave, and bit 31 of a
  // candidate entry is reserved and reads 0
  logic unused_inputs;
  assign unused_inputs = ^apb_pprot ^ dedisp_ctrl_head.reserved;

  // SETUP COMMANDS
  // APB4 follows every setup phase with its access phase, and a register
  // access completes in its first access cycle once the reset has released.
  // A STOP and a PPS_PERIOD write act on the start pulse and the PPS checker
  // in that cycle, so their strobes are taken from the registered setup
  // rather than from PSEL and PENABLE, which arrive too late for both.
  logic setup_seen_q;  // the cycle before held a setup phase
  logic command_cycle;
  logic stop_command;  // a STOP write, which is refused only for its format

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_seen_q <= 1'b0;
    end else begin
      setup_seen_q <= setup_load;
    end
  end

  assign command_cycle = setup_seen_q & alive_q;
  assign stop_command = decode_q.write & decode_q.control_hit & command[COMMAND_STOP]
                      & ~decode_q.strobe_error & ~decode_q.command_several;

  // WRITE STROBES
  logic control_write;
  logic start_write;
  logic start_pps_write;
  logic stop_write;
  logic arm_write;

  assign control_write   = write_enable & decode_q.control_hit;
  assign start_write     = control_write & command[COMMAND_START];
  assign start_pps_write = control_write & command[COMMAND_START_PPS];
  assign stop_write      = command_cycle & stop_command;
  assign arm_write       = control_write & command[COMMAND_ARM];
  assign stats_clear     = control_write & apb_pwdata[COMMAND_STATS_CLEAR];

  // TRANSIENT SEARCH
  // Stopped and idle is STATUS bits 0 to 4 all clear. The curve table sees the
  // registered copy in the first cycle of its request, which is the access
  // cycle's value.
  assign stopped_idle    = ~run_busy & ~ingress_ctrl_running & ~chain_busy;
  assign ctrl_dedisp_pop = access & alive_q & decode_q.candidate_pop_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_idle_q <= 1'b0;
      curve_count_q  <= '0;
    end else begin
      stopped_idle_q <= stopped_idle;
      if (write_enable && decode_q.curve_count_hit) begin
        curve_count_q <= apb_pwdata[12:0];
      end
    end
  end

  assign ctrl_dedisp_stopped     = stopped_idle_q;
  assign ctrl_dedisp_curve_count = curve_count_q;

  // SHADOW BANK
  always_comb begin
    shadow_d = shadow_q;
    if (write_enable) begin
      unique case (address_q)
        ADDR_FFT_SHIFT:        shadow_d.fft_shift = apb_pwdata[FFT_STAGES_MAX-1:0];
        ADDR_STOKES_SHIFT:     shadow_d.stokes_shift = apb_pwdata[4:0];
        ADDR_SK_M:             shadow_d.sk_m = apb_pwdata[8:0];
        ADDR_SK_S2_SHIFT:      shadow_d.sk_s2_shift = apb_pwdata[4:0];
        ADDR_SK_T_LO:          shadow_d.sk_t_lo = apb_pwdata[15:0];
        ADDR_SK_T_HI:          shadow_d.sk_t_hi = apb_pwdata[15:0];
        ADDR_INTEG_LENGTH:     shadow_d.integ_length = apb_pwdata[16:0];
        ADDR_FB_CONTROL: begin
          shadow_d.fb_enable       = apb_pwdata[0];
          shadow_d.fb_channel_log2 = apb_pwdata[6:4];
          shadow_d.fb_bits         = apb_pwdata[9:8];
          shadow_d.fb_shift        = apb_pwdata[20:16];
        end
        ADDR_FB_TIME_SUM:      shadow_d.fb_time_sum = apb_pwdata[8:0];
        ADDR_DIODE_CONTROL: begin
          shadow_d.diode_enable = apb_pwdata[0];
          shadow_d.diode_settle = apb_pwdata[15:8];
        end
        ADDR_DIODE_PERIOD:     shadow_d.diode_period = apb_pwdata[15:0];
        ADDR_DIODE_ON:         shadow_d.diode_on = apb_pwdata[15:0];
        ADDR_SOURCE_CONTROL: begin
          shadow_d.source_enable          = apb_pwdata[0];
          shadow_d.source_tone_amplitude  = apb_pwdata[15:8];
          shadow_d.source_noise_amplitude = apb_pwdata[23:16];
        end
        ADDR_SOURCE_TONE_STEP: shadow_d.source_tone_step = apb_pwdata;
        ADDR_SEARCH_CONTROL: begin
          shadow_d.search_enable = apb_pwdata[0];
          shadow_d.search_widths = apb_pwdata[7:4];
          shadow_d.search_shift  = apb_pwdata[11:8];
          shadow_d.search_groups = apb_pwdata[20:16];
          shadow_d.search_hold   = apb_pwdata[31:24];
        end
        ADDR_SEARCH_K0:        shadow_d.search_k0 = apb_pwdata[23:0];
        ADDR_SEARCH_DK:        shadow_d.search_dk = apb_pwdata[15:0];
        ADDR_SEARCH_THRESHOLD: shadow_d.search_threshold = apb_pwdata[15:0];
        default:               ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= CFG_DEFAULT;
    end else begin
      shadow_q <= shadow_d;
    end
  end

  // HOST REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_low_q <= '0;
      commit_high_q <= '0;
      irq_enable_q <= '0;
      pps_period_q <= '0;
      pps_tolerance_q <= '0;
      live_q <= '{
          align_check_enable: 1'b0,
          overrange_level: 8'd127,
          histogram_start: 1'b0,
          histogram_cycles: 32'd65536
      };
    end else begin
      live_q.histogram_start <= 1'b0;
      if (write_enable) begin
        unique case (address_q)
          ADDR_COMMIT_LO: commit_low_q <= apb_pwdata;
          ADDR_COMMIT_HI: commit_high_q <= apb_pwdata[SPECTRUM_W-33:0];
          ADDR_IRQ_ENABLE: irq_enable_q <= apb_pwdata[IRQ_W-1:0];
          ADDR_PPS_PERIOD: pps_period_q <= apb_pwdata;
          ADDR_PPS_TOLERANCE: pps_tolerance_q <= apb_pwdata[15:0];
          ADDR_INGRESS_CONTROL: begin
            live_q.align_check_enable <= apb_pwdata[0];
            live_q.overrange_level    <= apb_pwdata[15:8];
          end
          ADDR_HISTOGRAM_CYCLES: live_q.histogram_cycles <= apb_pwdata;
          ADDR_HISTOGRAM_CONTROL: live_q.histogram_start <= apb_pwdata[0];
          default: ;
        endcase
      end
    end
  end

  // Decoded apart from write_enable, because the ARM refusal reads the PPS
  // accept and would otherwise close a loop. PPS_PERIOD fails only on strobes,
  // so the setup decode holds the whole condition.
  assign pps_period_write = command_cycle & decode_q.pps_period_hit;

  // RING REGISTERS
  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    logic ring_write;

    assign ring_write = write_enable & decode_q.ring_hit & (ring_select == r[0]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_q[r] <= RING_DEFAULT;
      end else if (ring_write) begin
        unique case (ring_offset)
          RING_CONTROL: ring_q[r].enable <= apb_pwdata[0];
          RING_BASE_LO: ring_q[r].base[31:12] <= apb_pwdata[31:12];
          RING_BASE_HI: ring_q[r].base[63:32] <= apb_pwdata;
          RING_SIZE: ring_q[r].size <= apb_pwdata[31:12];
          RING_TAIL: ring_q[r].tail <= apb_pwdata;
          RING_IRQ_COUNT: ring_q[r].irq_count <= apb_pwdata[15:0];
          RING_IRQ_TIMEOUT: ring_q[r].irq_timeout <= apb_pwdata;
          default: ;
        endcase
      end
    end
  end

  // TABLE WINDOWS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_index_q <= '0;
    end else begin
      for (int w = 0; w < TABLE_WINDOWS; w++) begin
        if (write_enable && decode_q.table_hit && !table_data && (table_window == w[1:0])) begin
          table_index_q[w] <= apb_pwdata[TABLE_INDEX_W-1:0];
        end else if (access && table_path && table_done && !table_error && (table_window == w[1:0])) begin
          table_index_q[w] <= table_index_q[w] + 1'b1;
        end
      end
    end
  end

  kfs_ctrl_table #(
      .TIMEOUT_CYCLES(TABLE_TIMEOUT)
  ) u_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .request       (table_request),
      .write         (decode_q.write),
      .table_id      (table_id),
      .index         (table_index_q[table_window]),
      .wdata         (apb_pwdata),
      .done          (table_done),
      .error         (table_error),
      .rdata         (table_rdata),
      .table_req     (ctrl_units_table_req),
      .ingress_rsp   (ingress_ctrl_table_rsp),
      .pfb_rsp       (pfb_ctrl_table_rsp),
      .filterbank_rsp(filterbank_ctrl_table_rsp),
      .dedisp_rsp    (dedisp_ctrl_table_rsp)
  );

  // RUN AND COMMIT
  kfs_ctrl_run #(
      .CFG_RESET(CFG_DEFAULT)
  ) u_run (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .start_write            (start_write),
      .start_pps_write        (start_pps_write),
      .stop_write             (stop_write),
      .arm_write              (arm_write),
      .commit_spectrum        (commit_spectrum),
      .shadow                 (shadow_q),
      .shadow_next            (shadow_d),
      .pps_accept             (pps_accept),
      .chain_busy             (chain_busy),
      .ingress_running        (ingress_ctrl_running),
      .ingress_spectrum       (ingress_ctrl_spectrum),
      .ingress_commit_taken   (ingress_ctrl_commit_taken),
      .ingress_config_count   (ingress_ctrl_config_count),
      .filterbank_config_count(filterbank_ctrl_config_count),
      .cfg                    (ctrl_units_cfg),
      .start                  (ctrl_ingress_start),
      .stop                   (ctrl_ingress_stop),
      .commit_armed           (commit_armed),
      .commit_armed_spectrum  (ctrl_ingress_commit_spectrum),
      .run_active             (run_active),
      .start_pending          (start_pending),
      .pps_start_armed        (pps_start_armed),
      .commit_pending         (commit_pending),
      .commit_taken           (commit_taken),
      .start_loading          (start_loading),
      .arm_blocked            (arm_blocked),
      .late_arm               (late_arm),
      .arm_refused            (arm_refused),
      .commit_complete        (commit_complete)
  );

  assign ctrl_ingress_commit_armed = commit_armed;

  // PPS
  kfs_ctrl_pps #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_pps (
      .clk               (clk),
      .rst_n             (rst_n),
      .pps               (pps),
      .period            (pps_period_q),
      .tolerance         (pps_tolerance_q),
      .period_write      (pps_period_write),
      .start             (ctrl_ingress_start),
      .run_active        (run_active),
      .accept            (pps_accept),
      .missing           (pps_missing),
      .doubled           (pps_doubled),
      .locked            (pps_locked),
      .time_pps_count    (pps_count_now),
      .time_sample_offset(ctrl_ingress_sample_offset),
      .latch_spectrum    (latch_spectrum),
      .latch_offset      (latch_offset),
      .latch_pps_count   (latch_pps_count),
      .latch_valid       (latch_valid)
  );

  // STATISTICS
  always_comb begin
    stat_increment     = '0;
    stat_increment[0]  = {4'd0, ingress_ctrl_spectrum_event};
    stat_increment[1]  = {4'd0, dma_ctrl_published_event[0]};
    stat_increment[2]  = {4'd0, dma_ctrl_published_event[1]};
    stat_increment[3]  = {4'd0, dma_ctrl_dropped_event[0]};
    stat_increment[4]  = {4'd0, dma_ctrl_dropped_event[1]};
    stat_increment[5]  = {4'd0, dma_ctrl_axi_error_event};
    stat_increment[6]  = {4'd0, ingress_ctrl_zero_filled_event};
    stat_increment[7]  = ingress_ctrl_overrange_event;
    stat_increment[8]  = {4'd0, ingress_ctrl_pattern_error_event};
    stat_increment[9]  = {4'd0, pps_missing};
    stat_increment[10] = {4'd0, pps_doubled};
    stat_increment[11] = {4'd0, fft_ctrl_spectrum_overflow};
    stat_increment[12] = {4'd0, stokes_ctrl_saturation_event};
    stat_increment[13] = sk_ctrl_flagged_event;
    stat_increment[14] = {4'd0, dedisp_ctrl_dropped_event};
  end

  kfs_ctrl_stats #(
      .COUNTERS   (STAT_COUNTERS),
      .INCREMENT_W(5)
  ) u_stats (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (stats_clear),
      .increment(stat_increment),
      .count    (stat_count)
  );

  // INTERRUPT AND STICKY STATUS
  // A W1C write and a new event in one cycle leave the bit set.
  logic [IRQ_W-1:0] irq_event;
  logic [IRQ_W-1:0] irq_clear;
  logic [FFT_STAGES_MAX-1:0] overflow_clear;

  always_comb begin
    irq_event                     = '0;
    irq_event[IRQ_RING0]          = dma_ctrl_irq[0];
    irq_event[IRQ_RING1]          = dma_ctrl_irq[1];
    irq_event[IRQ_COMMIT_DONE]    = commit_complete;
    irq_event[IRQ_LATE_ARM]       = arm_refused;
    irq_event[IRQ_PPS_MISSING]    = pps_missing;
    irq_event[IRQ_PPS_DOUBLED]    = pps_doubled;
    irq_event[IRQ_PPS_ACCEPTED]   = pps_accept;
    irq_event[IRQ_AXI_ERROR]      = dma_ctrl_axi_error_event;
    irq_event[IRQ_RECORD_DROPPED] = |dma_ctrl_dropped_event;
    irq_event[IRQ_FFT_OVERFLOW]   = |fft_ctrl_overflow;
    irq_event[IRQ_SEARCH_REFUSED] = dedisp_ctrl_refused_event;
    irq_event[IRQ_CANDIDATE]      = dedisp_ctrl_candidate_event;
  end

  assign irq_clear = (write_enable && decode_q.irq_status_hit) ? apb_pwdata[IRQ_W-1:0] : '0;
  assign overflow_clear = (write_enable && decode_q.fft_overflow_hit) ? apb_pwdata[FFT_STAGES_MAX-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q   <= '0;
      fft_overflow_q <= '0;
    end else begin
      irq_status_q   <= (irq_status_q & ~irq_clear) | irq_event;
      fft_overflow_q <= (fft_overflow_q & ~overflow_clear) | fft_ctrl_overflow;
    end
  end


  // OUTPUTS
  assign irq                    = |(irq_status_q & irq_enable_q);
  assign ctrl_ingress_pps_count = pps_count_now;
  assign ctrl_ingress_live      = live_q;
  assign ctrl_dma_ring          = ring_q;

endmodule
