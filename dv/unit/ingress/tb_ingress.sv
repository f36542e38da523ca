// Ingress unit testbench, cycle by cycle against the Python model.
module tb_ingress;
  import kfs_pkg::*;

  parameter int unsigned LOG2_POINTS = 10;

  localparam int unsigned FRAME_CYCLES = 1 << (LOG2_POINTS - 3);
  localparam int unsigned MAX_CYCLES = 64 * FRAME_CYCLES + 20000;

  logic                                    clk;
  logic                                    rst_n;

  kfs_sample_lanes_t                       adc_x_data;
  logic                                    adc_x_valid;
  kfs_sample_lanes_t                       adc_y_data;
  logic                                    adc_y_valid;
  kfs_cfg_t                                cfg;
  kfs_ingress_live_t                       live;
  logic                                    ctrl_ingress_start;
  logic                                    ctrl_ingress_stop;
  logic                                    ctrl_ingress_commit_armed;
  logic              [     SPECTRUM_W-1:0] ctrl_ingress_commit_spectrum;
  logic              [    PPS_COUNT_W-1:0] ctrl_ingress_pps_count;
  logic              [SAMPLE_OFFSET_W-1:0] ctrl_ingress_sample_offset;
  logic                                    ingress_ctrl_running;
  logic              [     SPECTRUM_W-1:0] ingress_ctrl_spectrum;
  logic                                    ingress_ctrl_commit_taken;
  logic              [ CONFIG_COUNT_W-1:0] ingress_ctrl_config_count;
  logic                                    ingress_ctrl_spectrum_event;
  logic                                    ingress_ctrl_zero_filled_event;
  logic              [                4:0] ingress_ctrl_overrange_event;
  logic                                    ingress_ctrl_pattern_error_event;
  kfs_table_req_t                          table_req;
  kfs_table_rsp_t                          table_rsp;
  logic                                    noise_diode;
  kfs_frame_t                              ingress_pfb_frame;
  kfs_sample_lanes_t                       ingress_pfb_x;
  kfs_sample_lanes_t                       ingress_pfb_y;

  kfs_ingress #(
      .LOG2_POINTS(LOG2_POINTS)
  ) dut (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .adc_x_data                      (adc_x_data),
      .adc_x_valid                     (adc_x_valid),
      .adc_y_data                      (adc_y_data),
      .adc_y_valid                     (adc_y_valid),
      .cfg                             (cfg),
      .live                            (live),
      .ctrl_ingress_start              (ctrl_ingress_start),
      .ctrl_ingress_stop               (ctrl_ingress_stop),
      .ctrl_ingress_commit_armed       (ctrl_ingress_commit_armed),
      .ctrl_ingress_commit_spectrum    (ctrl_ingress_commit_spectrum),
      .ctrl_ingress_pps_count          (ctrl_ingress_pps_count),
      .ctrl_ingress_sample_offset      (ctrl_ingress_sample_offset),
      .ingress_ctrl_running            (ingress_ctrl_running),
      .ingress_ctrl_spectrum           (ingress_ctrl_spectrum),
      .ingress_ctrl_commit_taken       (ingress_ctrl_commit_taken),
      .ingress_ctrl_config_count       (ingress_ctrl_config_count),
      .ingress_ctrl_spectrum_event     (ingress_ctrl_spectrum_event),
      .ingress_ctrl_zero_filled_event  (ingress_ctrl_zero_filled_event),
      .ingress_ctrl_overrange_event    (ingress_ctrl_overrange_event),
      .ingress_ctrl_pattern_error_event(ingress_ctrl_pattern_error_event),
      .table_req                       (table_req),
      .table_rsp                       (table_rsp),
      .noise_diode                     (noise_diode),
      .ingress_pfb_frame               (ingress_pfb_frame),
      .ingress_pfb_x                   (ingress_pfb_x),
      .ingress_pfb_y                   (ingress_pfb_y)
  );

  bind kfs_ingress kfs_ingress_checker #(.LOG2_POINTS(LOG2_POINTS)) u_checker (.*);

  // CLOCK AND WATCHDOG
  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycle_count;
  int unsigned errors;

  initial begin
    cycle_count = 0;
    forever begin
      @(posedge clk);
      cycle_count++;
      if (cycle_count > MAX_CYCLES) begin
        $display("FAIL: watchdog after %0d cycles", cycle_count);
        $finish(1);
      end
    end
  end

  task automatic fail(input int cycle, input string message);
    errors++;
    if (errors < 30) $display("ERROR at model cycle %0d: %s", cycle, message);
  endtask

  // STIMULUS AND EXPECTED VALUES
  typedef struct {
    logic [63:0] x_data;
    logic [63:0] y_data;
    logic [47:0] value[25];
  } stimulus_t;

  typedef struct {logic [63:0] value[23];} expected_t;

  localparam int unsigned E_VALID = 0;
  localparam int unsigned E_START = 1;
  localparam int unsigned E_END = 2;
  localparam int unsigned E_X = 3;
  localparam int unsigned E_Y = 4;
  localparam int unsigned E_SPECTRUM = 5;
  localparam int unsigned E_PPS = 6;
  localparam int unsigned E_OFFSET = 7;
  localparam int unsigned E_CONFIG = 8;
  localparam int unsigned E_DIODE = 9;
  localparam int unsigned E_ZERO_STATUS = 10;
  localparam int unsigned E_TRANSITION = 11;
  localparam int unsigned E_ZERO = 12;
  localparam int unsigned E_RUNNING = 13;
  localparam int unsigned E_NEXT = 14;
  localparam int unsigned E_COMMIT = 15;
  localparam int unsigned E_COUNT = 16;
  localparam int unsigned E_NOISE_DIODE = 17;
  localparam int unsigned E_PATTERN = 18;
  localparam int unsigned E_OVERRANGE = 19;
  localparam int unsigned E_DONE = 20;
  localparam int unsigned E_ERROR = 21;
  localparam int unsigned E_RDATA = 22;

  stimulus_t stimulus[$];
  expected_t expected[$];

  task automatic load_vectors();
    string     dir;
    int        fd;
    stimulus_t s;
    expected_t e;
    int        fields;
    if (!$value$plusargs("vec=%s", dir)) dir = ".";
    fd = $fopen({dir, "/stimulus.hex"}, "r");
    if (fd == 0) $fatal(1, "FAIL: no vectors in %s", dir);
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%h %h", s.x_data, s.y_data);
      if (fields != 2) break;
      for (int i = 0; i < 25; i++) fields = $fscanf(fd, "%h", s.value[i]);
      stimulus.push_back(s);
    end
    $fclose(fd);
    fd = $fopen({dir, "/expected.hex"}, "r");
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%h", e.value[0]);
      if (fields != 1) break;
      for (int i = 1; i < 23; i++) fields = $fscanf(fd, "%h", e.value[i]);
      expected.push_back(e);
    end
    $fclose(fd);
    if (stimulus.size() != expected.size() || stimulus.size() == 0) begin
      $fatal(1, "FAIL: %0d stimulus and %0d expected cycles", stimulus.size(), expected.size());
    end
    $display("vectors: %0d cycles", stimulus.size());
  endtask

  localparam int unsigned CFG_W = $bits(kfs_cfg_t);

  logic [CFG_W-1:0] cfg_random;

  task automatic apply(input stimulus_t s);
    adc_x_data = s.x_data;
    adc_y_data = s.y_data;
    adc_x_valid = s.value[0][0];
    adc_y_valid = s.value[1][0];
    ctrl_ingress_start = s.value[2][0];
    ctrl_ingress_stop = s.value[3][0];
    ctrl_ingress_commit_armed = s.value[4][0];
    ctrl_ingress_commit_spectrum = s.value[5];
    ctrl_ingress_pps_count = s.value[6][31:0];
    ctrl_ingress_sample_offset = s.value[7][31:0];
    // Every field the ingress does not use is random, whatever the width of the set
    for (int word = 0; word < (CFG_W + 31) / 32; word++)
      cfg_random = {cfg_random[CFG_W-33:0], $urandom};
    cfg = cfg_random;
    cfg.source_enable = s.value[8][0];
    cfg.source_tone_step = s.value[9][31:0];
    cfg.source_tone_amplitude = s.value[10][7:0];
    cfg.source_noise_amplitude = s.value[11][7:0];
    cfg.diode_enable = s.value[12][0];
    cfg.diode_period = s.value[13][15:0];
    cfg.diode_on = s.value[14][15:0];
    cfg.diode_settle = s.value[15][7:0];
    live.align_check_enable = s.value[16][0];
    live.overrange_level = s.value[17][7:0];
    live.histogram_start = s.value[18][0];
    live.histogram_cycles = s.value[19][31:0];
    if (!table_req.valid && s.value[20][0]) table_req.tag = TABLE_TAG_W'($urandom);
    table_req.valid = s.value[20][0];
    table_req.write = s.value[21][0];
    table_req.table_id = kfs_table_id_e'(s.value[22][1:0]);
    table_req.index = s.value[23][TABLE_INDEX_W-1:0];
    table_req.wdata = $urandom;
    rst_n = !s.value[24][0];
  endtask

  task automatic check(input int v, input expected_t e);
    logic [63:0] value[23];
    value = e.value;
    if (ingress_pfb_frame.valid !== value[E_VALID][0]
        || ingress_pfb_frame.frame_start !== value[E_START][0]
        || ingress_pfb_frame.frame_end !== value[E_END][0]) begin
      fail(v, $sformatf(
           "frame bits %b%b%b",
           ingress_pfb_frame.valid,
           ingress_pfb_frame.frame_start,
           ingress_pfb_frame.frame_end
           ));
    end
    if (value[E_VALID][0] && (ingress_pfb_x !== value[E_X] || ingress_pfb_y !== value[E_Y])) begin
      fail(v, $sformatf(
           "samples %h %h, expected %h %h", ingress_pfb_x, ingress_pfb_y, value[E_X], value[E_Y]));
    end
    if (value[E_START][0]
        && (ingress_pfb_frame.tag.spectrum !== value[E_SPECTRUM][SPECTRUM_W-1:0]
            || ingress_pfb_frame.tag.pps_count !== value[E_PPS][31:0]
            || ingress_pfb_frame.tag.sample_offset !== value[E_OFFSET][31:0]
            || ingress_pfb_frame.tag.config_count !== value[E_CONFIG][15:0]
            || ingress_pfb_frame.tag.diode_on !== value[E_DIODE][0])) begin
      fail(v, $sformatf(
           "tag %p, expected spectrum %0d count %0d diode %0d",
           ingress_pfb_frame.tag,
           value[E_SPECTRUM],
           value[E_CONFIG],
           value[E_DIODE]
           ));
    end
    if (value[E_END][0]
        && (ingress_pfb_frame.status.zero_filled !== value[E_ZERO_STATUS][0]
            || ingress_pfb_frame.status.diode_transition !== value[E_TRANSITION][0]
            || ingress_pfb_frame.status.fft_overflow !== 1'b0
            || ingress_pfb_frame.status.saturation_count !== '0)) begin
      fail(v, $sformatf(
           "status %p, expected zero_filled %0d transition %0d",
           ingress_pfb_frame.status,
           value[E_ZERO_STATUS],
           value[E_TRANSITION]
           ));
    end
    if (ingress_ctrl_spectrum_event !== value[E_END][0]) fail(v, "spectrum event");
    if (ingress_ctrl_zero_filled_event !== (value[E_VALID][0] & value[E_ZERO][0])) begin
      fail(v, "zero-filled event");
    end
    if (ingress_ctrl_running !== value[E_RUNNING][0]) begin
      fail(v, $sformatf("running %b", ingress_ctrl_running));
    end
    if (ingress_ctrl_spectrum !== value[E_NEXT][SPECTRUM_W-1:0]) begin
      fail(v, $sformatf("spectrum output %0d, expected %0d", ingress_ctrl_spectrum, value[E_NEXT]));
    end
    if (ingress_ctrl_commit_taken !== value[E_COMMIT][0]) fail(v, "commit taken");
    if (ingress_ctrl_config_count !== value[E_COUNT][15:0]) begin
      fail(v, $sformatf("config count %0d, expected %0d", ingress_ctrl_config_count, value[E_COUNT]
           ));
    end
    if (noise_diode !== value[E_NOISE_DIODE][0]) fail(v, $sformatf("noise diode %b", noise_diode));
    if (ingress_ctrl_pattern_error_event !== value[E_PATTERN][0]) fail(v, "pattern error event");
    if (ingress_ctrl_overrange_event !== value[E_OVERRANGE][4:0]) begin
      fail(v, $sformatf(
           "overrange %0d, expected %0d", ingress_ctrl_overrange_event, value[E_OVERRANGE]));
    end
    if (table_rsp.done !== value[E_DONE][0] || table_rsp.error !== value[E_ERROR][0]) begin
      fail(v, $sformatf("table done %b error %b", table_rsp.done, table_rsp.error));
    end
    if (table_rsp.done && table_rsp.tag !== table_req.tag) begin
      fail(v, $sformatf("table answer tag %0d, request tag %0d", table_rsp.tag, table_req.tag));
    end
    if (value[E_DONE][0] && !value[E_ERROR][0] && table_rsp.rdata !== value[E_RDATA][31:0]) begin
      fail(v, $sformatf("table rdata %0d, expected %0d", table_rsp.rdata, value[E_RDATA]));
    end
  endtask

  // SEQUENCE
  int unsigned beats;
  int unsigned spectra;
  int unsigned done_count;

  initial begin
    stimulus_t idle;
    errors     = 0;
    beats      = 0;
    spectra    = 0;
    done_count = 0;
    load_vectors();
    idle = stimulus[0];
    apply(idle);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int v = 0; v < stimulus.size(); v++) begin
      @(negedge clk);
      apply(stimulus[v]);
      #1;
      check(v, expected[v]);
      beats += 32'(ingress_pfb_frame.valid);
      spectra += 32'(ingress_pfb_frame.frame_end);
      done_count += 32'(table_rsp.done);
    end
    if (spectra == 0 || done_count == 0) fail(0, "scenario exercised nothing");
    if (errors == 0) begin
      $display(
          "PASS: tb_ingress LOG2_POINTS=%0d, %0d cycles, %0d beats, %0d spectra, %0d table answers",
          LOG2_POINTS, stimulus.size(), beats, spectra, done_count);
      $finish(0);
    end else begin
      $display("FAIL: tb_ingress LOG2_POINTS=%0d, %0d errors", LOG2_POINTS, errors);
      $finish(1);
    end
  end

endmodule
