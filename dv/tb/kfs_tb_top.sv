// Top-level testbench: scenario playback against kfs_top with host-side models.
`timescale 1ps / 1ps
module kfs_tb_top
  import kfs_pkg::*;
  import kfs_tb_pkg::*;
  import kfs_tb_regs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = 10
);

  localparam int unsigned HALF_PERIOD = 1302;  // ps, 384 MHz
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned STARTUP_CYCLES = 16;
  localparam int unsigned PPS_HIGH_CYCLES = 4;
  localparam longint FRAME_CYCLES = longint'(2 ** LOG2_POINTS) / LANES;
  localparam longint WATCHDOG_CYCLES = 32 * FRAME_CYCLES > 200000 ? 32 * FRAME_CYCLES : 200000;

  // CLOCK AND SAMPLE STROBE
  // Models drive on the falling edge and sample 1 ps before the rising edge,
  // so combinational outputs such as PREADY are settled when read.
  logic clk = 1'b0;
  logic sample = 1'b0;

  always #(HALF_PERIOD) clk = ~clk;

  initial begin
    #(HALF_PERIOD - 1);
    forever begin
      sample = 1'b1;
      #1;
      sample = 1'b0;
      #(2 * HALF_PERIOD - 1);
    end
  end

  longint raw_cycle = 0;
  longint cycle_origin = 0;

  always @(posedge clk) raw_cycle <= raw_cycle + 1;

  // INTERFACES
  kfs_apb_if apb_if (
      .clk   (clk),
      .sample(sample)
  );
  kfs_axi_if axi_if (
      .clk   (clk),
      .sample(sample)
  );
  kfs_pins_if pins_if (
      .clk   (clk),
      .sample(sample)
  );

  assign pins_if.cycle = raw_cycle - cycle_origin;
  assign axi_if.rst_n = pins_if.rst_n;
  assign axi_if.rst_sync_n = dut.rst_sync_n;
  assign pins_if.rst_sync_n = dut.rst_sync_n;

  // DESIGN
  logic                  unused_arvalid;
  logic [  AXI_ID_W-1:0] unused_arid;
  logic [AXI_ADDR_W-1:0] unused_araddr;
  logic [           7:0] unused_arlen;
  logic [           2:0] unused_arsize;
  logic [           1:0] unused_arburst;
  logic                  unused_arlock;
  logic [           3:0] unused_arcache;
  logic [           2:0] unused_arprot;
  logic [           3:0] unused_arqos;
  logic                  unused_rready;

  assign axi_if.arvalid = unused_arvalid;

  kfs_top #(
      .LOG2_POINTS(LOG2_POINTS)
  ) dut (
      .clk          (clk),
      .rst_n        (pins_if.rst_n),
      .adc_x_data   (pins_if.adc_x_data),
      .adc_x_valid  (pins_if.adc_x_valid),
      .adc_y_data   (pins_if.adc_y_data),
      .adc_y_valid  (pins_if.adc_y_valid),
      .apb_psel     (apb_if.psel),
      .apb_penable  (apb_if.penable),
      .apb_pwrite   (apb_if.pwrite),
      .apb_paddr    (apb_if.paddr),
      .apb_pwdata   (apb_if.pwdata),
      .apb_pstrb    (apb_if.pstrb),
      .apb_pprot    (apb_if.pprot),
      .apb_prdata   (apb_if.prdata),
      .apb_pready   (apb_if.pready),
      .apb_pslverr  (apb_if.pslverr),
      .m_axi_awvalid(axi_if.awvalid),
      .m_axi_awready(axi_if.awready),
      .m_axi_awid   (axi_if.awid),
      .m_axi_awaddr (axi_if.awaddr),
      .m_axi_awlen  (axi_if.awlen),
      .m_axi_awsize (axi_if.awsize),
      .m_axi_awburst(axi_if.awburst),
      .m_axi_awlock (axi_if.awlock),
      .m_axi_awcache(axi_if.awcache),
      .m_axi_awprot (axi_if.awprot),
      .m_axi_awqos  (axi_if.awqos),
      .m_axi_wvalid (axi_if.wvalid),
      .m_axi_wready (axi_if.wready),
      .m_axi_wdata  (axi_if.wdata),
      .m_axi_wstrb  (axi_if.wstrb),
      .m_axi_wlast  (axi_if.wlast),
      .m_axi_bvalid (axi_if.bvalid),
      .m_axi_bready (axi_if.bready),
      .m_axi_bid    (axi_if.bid),
      .m_axi_bresp  (axi_if.bresp),
      .m_axi_arvalid(unused_arvalid),
      .m_axi_arready(1'b0),
      .m_axi_arid   (unused_arid),
      .m_axi_araddr (unused_araddr),
      .m_axi_arlen  (unused_arlen),
      .m_axi_arsize (unused_arsize),
      .m_axi_arburst(unused_arburst),
      .m_axi_arlock (unused_arlock),
      .m_axi_arcache(unused_arcache),
      .m_axi_arprot (unused_arprot),
      .m_axi_arqos  (unused_arqos),
      .m_axi_rvalid (1'b0),
      .m_axi_rready (unused_rready),
      .m_axi_rid    ('0),
      .m_axi_rdata  ('0),
      .m_axi_rresp  ('0),
      .m_axi_rlast  (1'b0),
      .pps          (pins_if.pps),
      .noise_diode  (pins_if.noise_diode),
      .irq          (pins_if.irq)
  );

  // MODELS
  kfs_tb_config config_file;
  kfs_tb_random reset_noise;
  kfs_apb_host apb;
  kfs_axi_slave axi;
  kfs_scoreboard scoreboard;
  kfs_host host;

  string case_dir;
  string test_name = "scenario";
  longint run_cycles;
  longint poll_interval = 64;
  longint watchdog_cycles = WATCHDOG_CYCLES;
  longint scenario_next_cycle = -1;  // cycle of the next scenario APB access
  bit scenario_waiting = 0;
  bit run_over = 0;
  bit host_enabled = 1;
  int unsigned apb_line_count = 0;
  int unsigned apb_lines_played = 0;
  bit apb_on_time = 0;  // every scenario access starts as the model schedules it

  // Scenario resets, cycle and length
  longint reset_at[$];
  longint reset_length[$];
  string reset_access[$];  // access after each reset: rise, release or none
  bit reset_response = 0;  // AXI response offered after each reset

  // AXI stall windows, cycle and length
  longint stall_at[$];
  longint stall_length[$];
  int unsigned expected_peak = 0;

  // AXI faults: cycle of the request, kind and the last cycle the model allows
  longint fault_at[$];
  string fault_kind[$];
  longint fault_latest[$];
  longint axi_error_events = 0;
  longint published_after_halt = 0;
  longint expected_setting_requests = 0;
  longint expected_held_starts = 0;  // ring starts that must wait for held records

  // PIN DEFAULTS
  task automatic drive_idle_adc();
    pins_if.adc_x_valid = 1'b0;
    pins_if.adc_y_valid = 1'b0;
    pins_if.adc_x_data  = '0;
    pins_if.adc_y_data  = '0;
  endtask

  task automatic drive_random_adc();
    pins_if.adc_x_valid = 1'b1;
    pins_if.adc_y_valid = 1'b1;
    pins_if.adc_x_data  = {reset_noise.next(), reset_noise.next()};
    pins_if.adc_y_data  = {reset_noise.next(), reset_noise.next()};
  endtask

  // ADC PLAYER
  // Line k is driven for scenario cycle k. Past the last line both lanes are invalid.
  task automatic play_adc();
    int fd;
    string path = {case_dir, "/adc.hex"};
    logic [3:0] valid_bits;
    logic [63:0] x_word;
    logic [63:0] y_word;
    longint line_count = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error({"cannot open ", path});
      return;
    end
    while (!run_over) begin
      if ($fscanf(fd, "%h %h %h", valid_bits, x_word, y_word) == 3) begin
        pins_if.adc_x_valid = valid_bits[1];
        pins_if.adc_y_valid = valid_bits[0];
        pins_if.adc_x_data  = x_word;
        pins_if.adc_y_data  = y_word;
        line_count++;
      end else begin
        drive_idle_adc();
      end
      @(negedge clk);
    end
    $fclose(fd);
  endtask

  // PPS PLAYER
  task automatic play_pps();
    int fd;
    longint rise[$];
    longint value;
    string path = {case_dir, "/pps.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error({"cannot open ", path});
      return;
    end
    while ($fscanf(fd, "%d", value) == 1) rise.push_back(value);
    $fclose(fd);
    foreach (rise[i]) begin
      while (pins_if.cycle < rise[i] && !run_over) @(negedge clk);
      if (run_over) return;
      pins_if.pps = 1'b1;
      repeat (PPS_HIGH_CYCLES) @(negedge clk);
      pins_if.pps = 1'b0;
    end
  endtask

  // APB PLAYER
  typedef struct {
    longint                cycle;
    bit                    write;
    logic [APB_ADDR_W-1:0] address;
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] mask;
    bit                    error;
    logic [3:0]            strobe;
    string                 text;
  } apb_line_t;

  function automatic bit load_apb(string path, ref apb_line_t lines[$]);
    int fd;
    string text;
    string words[$];
    apb_line_t line;
    longint number;
    logic [127:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    while ($fgets(
        text, fd
    ) > 0) begin
      split_words(text, words);
      if (words.size() == 0) continue;
      line.text  = trim(text);
      line.error = 0;
      line.mask  = '1;
      if (words.size() >= 4 && parse_number(
              words[0], number
          ) && (words[1] == "W" || words[1] == "R") && parse_hex(
              words[2], value
          )) begin
        line.cycle   = number;
        line.write   = words[1] == "W";
        line.address = value[APB_ADDR_W-1:0];
        void'(parse_hex(words[3], value));
        line.data = value[APB_DATA_W-1:0];
        if (!line.write) begin
          if (words.size() < 5 || !parse_hex(words[4], value)) begin
            tb_error({path, ": read without mask: ", line.text});
            continue;
          end
          line.mask = value[APB_DATA_W-1:0];
        end
        // Trailing fields: E for an expected PSLVERR, S<hex> for the write strobes
        line.strobe = 4'hF;
        for (int i = line.write ? 4 : 5; i < words.size(); i++) begin
          if (words[i] == "E") begin
            line.error = 1;
          end else if (line.write && words[i].len() == 2 && words[i][0] == "S" && parse_hex(
                  words[i].substr(1, 1), value
              )) begin
            line.strobe = value[3:0];
          end else begin
            tb_error({path, ": unknown field: ", line.text});
          end
        end
        lines.push_back(line);
      end else begin
        tb_error({path, ": bad line: ", line.text});
      end
    end
    $fclose(fd);
    return 1;
  endfunction

  task automatic play_apb();
    apb_line_t lines[$];
    logic [APB_DATA_W-1:0] rdata;
    bit slverr;
    bit timed_out;
    longint start;
    longint previous_access = -1;
    if (!load_apb({case_dir, "/apb.txt"}, lines)) begin
      tb_error({"cannot open ", case_dir, "/apb.txt"});
      return;
    end
    apb_line_count = lines.size();
    foreach (lines[i]) begin
      scenario_next_cycle = lines[i].cycle;
      while (pins_if.cycle < lines[i].cycle && !run_over) @(negedge clk);
      if (run_over) return;
      scenario_waiting = 1;
      apb.acquire();
      scenario_waiting = 0;
      if (run_over) begin
        apb.release_bus();
        return;
      end
      // A line starts in its own cycle or in the cycle after the previous access
      start = pins_if.cycle;
      if (apb_on_time && start != (lines[i].cycle > previous_access ? lines[i].cycle
                                   : previous_access + 1))
        tb_error($sformatf(
                 "APB line '%s' started in cycle %0d, after the previous access in cycle %0d",
                 lines[i].text,
                 start,
                 previous_access
                 ));
      apb.write_strobe = lines[i].strobe;
      apb.transfer(lines[i].write, lines[i].address, lines[i].data, rdata, slverr, timed_out);
      apb.write_strobe = 4'hF;
      previous_access  = start + 1 + apb.last_wait;
      if (lines[i].write && !slverr && !timed_out)
        host.register_write(lines[i].address, lines[i].data, lines[i].strobe, pins_if.cycle);
      apb.release_bus();
      apb.scenario_completions++;
      apb_lines_played++;
      if (timed_out) begin
        tb_error($sformatf("APB line '%s': PREADY never rose", lines[i].text));
        continue;
      end
      if (slverr != lines[i].error)
        tb_error($sformatf(
                 "APB line '%s' at cycle %0d: PSLVERR %0b, expected %0b",
                 lines[i].text,
                 pins_if.cycle,
                 slverr,
                 lines[i].error
                 ));
      if (!lines[i].write && ((rdata ^ lines[i].data) & lines[i].mask) != 0)
        tb_error($sformatf(
                 "APB line '%s' at cycle %0d: read 0x%08h, expected 0x%08h mask 0x%08h",
                 lines[i].text,
                 pins_if.cycle,
                 rdata,
                 lines[i].data,
                 lines[i].mask
                 ));
    end
    scenario_next_cycle = -1;
  endtask

  // HOST POLLING
  task automatic run_host();
    while (!run_over) begin
      repeat (poll_interval) @(negedge clk);
      if (run_over) break;
      if (!host_enabled || pins_if.rst_n !== 1'b1 || pins_if.rst_sync_n !== 1'b1) continue;
      // Scenario accesses go first, so they keep their cycles
      if (scenario_waiting
          || (scenario_next_cycle >= 0 && scenario_next_cycle < pins_if.cycle + 32))
        continue;
      host.poll(pins_if.cycle);
    end
  endtask

  // RESETS FROM THE SCENARIO
  // The ADC keeps playing through the reset. The host loses its ring state
  // with the block, and the memory is cleared so that no stale line can pass
  // for a record written after the reset.
  task automatic play_resets();
    longint rise;
    foreach (reset_at[i]) begin
      string access = i < reset_access.size() ? reset_access[i] : "none";
      // Counters of the stretch before the last reset, read in the cycles before it
      if (i == reset_at.size() - 1 && file_exists(
              {case_dir, "/expected_stats_before_reset.txt"}
          )) begin
        while (pins_if.cycle < reset_at[i] - 200 && !run_over) @(negedge clk);
        if (run_over) return;
        tb_note($sformatf("counters before the reset read from cycle %0d", pins_if.cycle));
        check_stats({case_dir, "/expected_stats_before_reset.txt"});
        if (pins_if.cycle >= reset_at[i])
          tb_error($sformatf("counter reads before the reset end in cycle %0d", pins_if.cycle));
      end
      while (pins_if.cycle < reset_at[i] && !run_over) @(negedge clk);
      if (run_over) return;
      if (axi.halted) axi.check_bursts_complete("before the reset of a halted block");
      // The bus is taken first, so no host access is in flight when the reset ends
      if (access != "none") apb.acquire();
      tb_note($sformatf("reset asserted at cycle %0d for %0d cycles", pins_if.cycle, reset_length[i]
              ));
      host_enabled  = 0;
      pins_if.rst_n = 1'b0;
      repeat (reset_length[i]) @(negedge clk);
      if (reset_response) begin
        axi.reset_offer = 1;
        axi_if.bvalid   = 1'b1;
        axi_if.bresp    = 2'b00;
      end
      pins_if.rst_n = 1'b1;
      rise = pins_if.cycle;
      host.restart();
      axi.memory.delete();
      for (int r = 0; r < RINGS; r++) scoreboard.header_drops[r] = 0;

      // rst_n high from cycle R: internal release in R+2, so an access
      // started in R or R+2 completes in R+3
      if (access == "rise") begin
        probe_write_read("access in the first cycle after rst_n rises", probe_address(),
                         32'h5A5A_3000, rise + 3, rise + 3);
      end else if (access == "release") begin
        while (pins_if.rst_sync_n !== 1'b1) @(negedge clk);
        if (pins_if.cycle != rise + 2)
          tb_error(
              $sformatf(
              "internal reset released in cycle %0d, rst_n rose in cycle %0d", pins_if.cycle, rise
              ));
        probe_write_read("access in the first cycle after the internal reset releases",
                         probe_address(), 32'h5A5A_4000, rise + 3, rise + 3);
      end else if (access != "none") begin
        tb_error({"tb.cfg: unknown reset_access ", access});
      end
      if (access != "none") apb.release_bus();
      while (pins_if.rst_sync_n !== 1'b1) @(negedge clk);
      host_enabled = 1;
    end
  endtask

  // AXI STALLS FROM THE SCENARIO
  task automatic play_stalls();
    foreach (stall_at[i]) begin
      while (pins_if.cycle < stall_at[i] && !run_over) @(negedge clk);
      if (run_over) return;
      tb_note($sformatf(
              "AWREADY and WREADY held low from cycle %0d for %0d cycles",
              pins_if.cycle,
              stall_length[i]
              ));
      axi.stalled = 1;
      repeat (stall_length[i]) @(negedge clk);
      axi.stalled = 0;
    end
  endtask

  // AXI FAULTS FROM THE SCENARIO
  task automatic play_faults();
    foreach (fault_at[i]) begin
      while (pins_if.cycle < fault_at[i] && !run_over) @(negedge clk);
      if (run_over) return;
      tb_note($sformatf("AXI fault %s requested at cycle %0d", fault_kind[i], pins_if.cycle));
      axi.fault_at.push_back(axi.cycle);
      axi.fault_kind.push_back(fault_kind[i]);
      axi.fault_latest.push_back(
          fault_latest[i] < 0 ? -1 : axi.cycle + fault_latest[i] - pins_if.cycle);
    end
  endtask

  // Nothing is published once the slave has broken the protocol, and each error
  // response and the protocol error that halts give one error event in the next cycle
  always @(posedge sample) begin
    if (pin_checks_on && pins_if.rst_n === 1'b1 && pins_if.rst_sync_n === 1'b1) begin
      if (axi.event_due.size() > 0 && axi.event_due[0] < axi.cycle) begin
        tb_error($sformatf(
                 "no AXI error event in slave cycle %0d, the cycle after an error response",
                 axi.event_due[0]
                 ));
        void'(axi.event_due.pop_front());
      end
      // the halt flag follows the first protocol error from the next cycle until reset
      if (dut.dma_ctrl_axi_halted !== (axi.halted && axi.cycle > axi.halt_cycle))
        tb_error($sformatf(
                 "dma_ctrl_axi_halted %b in slave cycle %0d, protocol error %s",
                 dut.dma_ctrl_axi_halted,
                 axi.cycle,
                 axi.halted ? $sformatf(
                     "in cycle %0d", axi.halt_cycle
                 ) : "none since reset"
                 ));
      if (dut.dma_ctrl_axi_error_event === 1'b1) begin
        if (axi.event_due.size() > 0 && axi.event_due[0] == axi.cycle)
          void'(axi.event_due.pop_front());
        else
          tb_error($sformatf(
                   "AXI error event in slave cycle %0d without an error response or a first protocol error in the cycle before",
                   axi.cycle
                   ));
      end
    end
  end

  always @(posedge sample) begin
    if (pin_checks_on && pins_if.rst_n === 1'b1 && axi.halted && axi.cycle > axi.halt_cycle
        && dut.dma_ctrl_published_event !== '0) begin
      published_after_halt++;
      tb_error($sformatf(
               "record published (event %b) in cycle %0d, after the protocol error of slave cycle %0d",
               dut.dma_ctrl_published_event,
               pins_if.cycle,
               axi.halt_cycle
               ));
    end
  end

  // PREADY AND RESET
  // PREADY stays low until the cycle after the internal reset releases.
  int unsigned released_cycles = 0;

  always @(posedge sample) begin
    if (pins_if.rst_sync_n !== 1'b1) released_cycles = 0;
    else if (released_cycles < 2) released_cycles++;
    if (released_cycles < 2 && apb_if.pready !== 1'b0)
      tb_error($sformatf(
               "PREADY %b at cycle %0d, %0d cycles after the internal reset release",
               apb_if.pready,
               pins_if.cycle,
               released_cycles
               ));
  end

  // WATCHDOG
  task automatic run_watchdog();
    longint last_progress = 0;
    longint quiet = 0;
    while (!run_over) begin
      @(negedge clk);
      if (apb.scenario_completions + host.head_changes != last_progress) begin
        last_progress = apb.scenario_completions + host.head_changes;
        quiet = 0;
      end else begin
        quiet++;
      end
      if (quiet >= watchdog_cycles) begin
        tb_error($sformatf(
                 "watchdog: no APB completion and no published record for %0d cycles", quiet));
        finish_test();
      end
    end
  endtask

  // NOISE DIODE LOG
  int   diode_fd = 0;
  logic diode_last = 1'b0;

  always @(posedge sample) begin
    if (diode_fd != 0 && pins_if.noise_diode !== diode_last) begin
      $fdisplay(diode_fd, "%0d %0b", pins_if.cycle, pins_if.noise_diode);
      diode_last = pins_if.noise_diode;
    end
  end

  // PIN CHECKS
  // The noise-diode pin is compared with the model at every change, and the
  // interrupt pin with the status and coalescing rules in every cycle.
  kfs_diode_checker diode_check;
  kfs_irq_checker   irq_check;
  kfs_irq_inputs_t  irq_inputs;
  bit               pin_checks_on = 0;

  always @(posedge sample) begin
    if (pin_checks_on) begin
      diode_check.sample(pins_if.cycle, pins_if.noise_diode, pins_if.rst_n, pins_if.rst_sync_n);
      if (pins_if.rst_n !== 1'b1 || pins_if.rst_sync_n !== 1'b1) begin
        if (pins_if.rst_n !== 1'b1 && pins_if.irq !== 1'b0)
          irq_check.fail($sformatf("%b in cycle %0d while rst_n is low", pins_if.irq, pins_if.cycle
                         ));
        irq_check.reset();
      end else begin
        irq_check.check(pins_if.cycle, pins_if.irq);
        irq_inputs.access = apb_if.psel === 1'b1 && apb_if.penable === 1'b1
            && apb_if.pready === 1'b1;
        irq_inputs.write = apb_if.pwrite === 1'b1;
        irq_inputs.address = apb_if.paddr;
        irq_inputs.data = apb_if.pwdata;
        irq_inputs.rdata = apb_if.prdata;
        irq_inputs.error = apb_if.pslverr === 1'b1;
        irq_inputs.published = dut.dma_ctrl_published_event;
        irq_inputs.ring_irq = dut.dma_ctrl_irq;
        irq_inputs.commit_taken = dut.ingress_ctrl_commit_taken;
        irq_inputs.ingress_count = dut.ingress_ctrl_config_count;
        irq_inputs.filterbank_count = dut.filterbank_ctrl_config_count;
        irq_inputs.chain_busy = dut.chain_busy;
        irq_inputs.ingress_running = dut.ingress_ctrl_running;
        irq_inputs.axi_error = dut.dma_ctrl_axi_error_event;
        if (dut.dma_ctrl_axi_error_event === 1'b1) axi_error_events++;
        irq_inputs.dropped = dut.dma_ctrl_dropped_event;
        irq_inputs.fft_overflow = |dut.fft_ctrl_overflow;
        irq_inputs.candidate = dut.dedisp_ctrl_candidate_event;
        irq_inputs.refused = dut.dedisp_ctrl_refused_event;
        irq_inputs.pps = pins_if.pps;
        irq_check.step(pins_if.cycle, irq_inputs);
      end
    end
  end

  // UNIT BOUNDARY MONITORS
  // Target measurements read the chain through the top's own wires.
  int stokes_fd = 0;
  int separate_fd = 0;

  always @(posedge sample) begin
    if (stokes_fd != 0 && dut.stokes_sk_frame.valid === 1'b1) begin
      if (dut.stokes_sk_frame.frame_start === 1'b1)
        $fdisplay(stokes_fd, "F %0h", dut.stokes_sk_frame.tag.spectrum);
      $fdisplay(stokes_fd, "%064h", dut.stokes_sk_data);
    end
    if (separate_fd != 0 && dut.separate_stokes_frame.valid === 1'b1) begin
      if (dut.separate_stokes_frame.frame_start === 1'b1)
        $fdisplay(separate_fd, "F %0h", dut.separate_stokes_frame.tag.spectrum);
      $fdisplay(separate_fd, "%036h %036h", dut.separate_stokes_x, dut.separate_stokes_y);
    end
  end

  // SK FLAG MONITOR
  longint sk_evaluated_channels = 0;
  longint sk_flagged_channels = 0;

  always @(posedge sample) begin
    if (pins_if.rst_sync_n === 1'b1 && dut.sk_integrator_release.valid === 1'b1
        && dut.sk_integrator_release.blanked !== 1'b1) begin
      sk_evaluated_channels += CHANNELS_PER_CYCLE;
      for (int i = 0; i < CHANNELS_PER_CYCLE; i++)
      if (dut.sk_integrator_release.channel[i].flagged === 1'b1) sk_flagged_channels++;
    end
  end

  // STOP AGAINST AN OPEN FILTERBANK RECORD
  // Counts stop pulses that find a filterbank record between its first beat and
  // its end at the DMA input, so a case can require the overlap it is built for.
  bit     filterbank_open = 0;
  longint stops_filterbank_open = 0;
  longint expected_stops_filterbank_open = 0;

  always @(posedge sample) begin
    if (pins_if.rst_sync_n !== 1'b1) begin
      filterbank_open = 0;
    end else begin
      if (dut.ctrl_ingress_stop === 1'b1 && filterbank_open) stops_filterbank_open++;
      if (dut.filterbank_dma_ctrl.abort === 1'b1) filterbank_open = 0;
      else if (dut.filterbank_dma_ctrl.valid === 1'b1) begin
        if (dut.filterbank_dma_ctrl.record_end === 1'b1) filterbank_open = 0;
        else if (dut.filterbank_dma_ctrl.record_start === 1'b1) filterbank_open = 1;
      end
    end
  end

  // STATISTICS
  // A line is "name = value", or "name in low high" where the model leaves the
  // fate of some records to bus timing. A name of counters joined by + compares
  // their sum.
  task automatic check_stats(string path);
    int fd;
    string text;
    string words[$];
    string names[$];
    logic [APB_ADDR_W-1:0] address;
    logic [APB_DATA_W-1:0] value;
    longint low;
    longint high;
    longint total;
    bit slverr;
    bit bad;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error({"cannot open ", path});
      return;
    end
    while ($fgets(
        text, fd
    ) > 0) begin
      split_words(text, words);
      if (words.size() == 0) continue;
      if (words.size() == 3 && words[1] == "=" && parse_number(words[2], low)) begin
        high = low;
      end else if (!(words.size() == 4 && words[1] == "in" && parse_number(
              words[2], low
          ) && parse_number(
              words[3], high
          ))) begin
        tb_error({path, ": bad line: ", trim(text)});
        continue;
      end
      text = words[0];
      for (int i = 0; i < text.len(); i++) if (text[i] == "+") text[i] = " ";
      split_words(text, names);
      total = 0;
      bad   = 0;
      foreach (names[i]) begin
        if (!stat_address(names[i], address)) begin
          tb_error({path, ": no register for counter ", names[i]});
          bad = 1;
          break;
        end
        apb.read(address, value, slverr);
        if (slverr) tb_error($sformatf("counter %s at 0x%04h answered PSLVERR", names[i], address));
        total += longint'(value);
      end
      if (bad) continue;
      if (names.size() == 1) begin
        low  = low & 64'hFFFF_FFFF;
        high = high & 64'hFFFF_FFFF;
      end
      if (total < low || total > high)
        tb_error($sformatf("counter %s: expected %0d to %0d seen %0d", words[0], low, high, total));
      else if (low == high) $display("counter %s = %0d", words[0], total);
      else $display("counter %s = %0d (%0d to %0d)", words[0], total, low, high);
    end
    $fclose(fd);
  endtask

  // Drop counts in headers never exceed the dropped-record counters
  task automatic check_drops();
    logic [APB_ADDR_W-1:0] address;
    logic [APB_DATA_W-1:0] value;
    bit slverr;
    for (int r = 0; r < RINGS; r++) begin
      if (!dropped_address(r, address)) continue;
      apb.read(address, value, slverr);
      if (longint'(value) < scoreboard.header_drops[r])
        tb_error(
            $sformatf(
            "ring %0d: headers report %0d drops, counter %0d", r, scoreboard.header_drops[r], value
            ));
    end
  endtask

  // END OF TEST
  task automatic finish_test();
    run_over = 1;
    scoreboard.final_check();
    if (test_name != "reset_probe") diode_check.final_check();
    irq_check.final_check(pins_if.cycle);
    $display("AXI: %0d bursts, %0d beats, %0d responses, peak %0d outstanding, %0d errors sent",
             axi.burst_count, axi.beat_count, axi.response_count, axi.outstanding_peak,
             axi.error_count_sent);
    $display("AXI: %0d faults (%0d with an AW handshake), %0d error events, halted %0b",
             axi.faults_given, axi.faults_with_aw, axi_error_events, axi.halted);
    $display("SK monitor: %0d channel blocks evaluated, %0d flagged", sk_evaluated_channels,
             sk_flagged_channels);
    if (diode_fd != 0) $fclose(diode_fd);
    if (stokes_fd != 0) $fclose(stokes_fd);
    if (separate_fd != 0) $fclose(separate_fd);
    if (scoreboard.record_log_fd != 0) $fclose(scoreboard.record_log_fd);
    if (error_count == 0) begin
      $display("PASS: %s %s", test_name, case_dir);
      $finish;
    end else begin
      $display("FAIL: %s %s, %0d errors", test_name, case_dir, error_count);
      $fatal(1, "testbench errors");
    end
  endtask

  // POWER-ON RESET EDGE
  // An asynchronous reset acts in simulation only on its edge. From random
  // initial state the internal reset may already read low at time 0, and the
  // units would then keep random state until the first clock edge, so the
  // internal reset is forced through one falling edge before rst_n falls.
  initial begin
    force dut.rst_sync_n = 1'b1;
    #20;
    force dut.rst_sync_n = 1'b0;
    #130;
    release dut.rst_sync_n;
  end

  // MAIN
  initial begin
    longint seed;
    string text;
    string parts[$];
    string dump_path;
    longint value;
    logic [127:0] wide;

    // A clean falling edge of rst_n, so asynchronous resets act before the first clock edge
    pins_if.rst_n = 1'b1;
    #100;
    pins_if.rst_n = 1'b0;
    pins_if.pps   = 1'b0;
    drive_idle_adc();
    apb_if.psel    = 1'b0;
    apb_if.penable = 1'b0;
    apb_if.pwrite  = 1'b0;
    apb_if.paddr   = '0;
    apb_if.pwdata  = '0;
    apb_if.pstrb   = '0;
    apb_if.pprot   = '0;

    if (!$value$plusargs("case_dir=%s", case_dir)) $fatal(1, "FAIL: +case_dir=<dir> missing");
    void'($value$plusargs("test=%s", test_name));
    config_file = new();
    if (!config_file.load({case_dir, "/tb.cfg"}))
      $fatal(1, "FAIL: cannot read %s/tb.cfg", case_dir);
    if (config_file.require_int("log2_points") != longint'(LOG2_POINTS))
      $fatal(
          1,
          "FAIL: case is for LOG2_POINTS %0d, testbench built for %0d",
          config_file.get_int(
              "log2_points", 0
          ),
          LOG2_POINTS
      );
    run_cycles = config_file.require_int("cycles");
    seed = config_file.get_int("seed", 1);
    if ($value$plusargs("poll=%d", value)) poll_interval = value;
    if ($value$plusargs("error_print_limit=%d", value)) error_print_limit = 32'(value);
    if ($value$plusargs("watchdog=%d", value)) watchdog_cycles = value;
    watchdog_cycles = config_file.get_int("watchdog_cycles", watchdog_cycles);

    reset_noise = new(seed ^ 64'h5EED_0001);
    apb = new(apb_if);
    axi = new(axi_if, seed ^ 64'h5EED_0002);
    axi.ready_low_percent = int'(config_file.get_int("axi_ready_low_percent", 40));
    axi.max_latency = int'(config_file.get_int("axi_max_latency", 768));
    axi.min_latency = int'(config_file.get_int("axi_min_latency", 0));
    axi.fault_stall = int'(config_file.get_int("axi_fault_stall", 0));
    if (axi.min_latency > axi.max_latency)
      tb_error("tb.cfg: axi_min_latency above axi_max_latency");
    expected_peak = int'(config_file.get_int("axi_expect_peak", 0));
    expected_stops_filterbank_open = config_file.get_int("expect_stops_filterbank_open", 0);
    expected_held_starts = config_file.get_int("expect_held_starts", 0);
    apb_on_time = config_file.get_int("apb_on_time", 0) != 0;
    reset_response = config_file.get_int("axi_reset_response", 0) != 0;
    value = config_file.get_int("axi_error_burst", -1);
    if (value >= 0) axi.error_bursts.push_back(value);
    scoreboard  = new();
    diode_check = new();
    irq_check   = new();
    if (!diode_check.load({case_dir, "/expected_diode.txt"}))
      tb_error({"cannot open ", case_dir, "/expected_diode.txt"});
    if (!irq_check.load({case_dir, "/expected_irq.txt"}))
      tb_error({"cannot open ", case_dir, "/expected_irq.txt"});
    host = new(apb, axi, scoreboard);
    host.verbose = $test$plusargs("verbose");
    for (int r = 0; r < RINGS; r++) begin
      if (!parse_hex(config_file.get_string($sformatf("ring%0d_base", r), "0"), wide))
        tb_error("tb.cfg: bad ring base");
      host.base[r] = longint'(wide[63:0]);
      if (!parse_hex(config_file.get_string($sformatf("ring%0d_size", r), "0"), wide))
        tb_error("tb.cfg: bad ring size");
      host.size[r] = longint'(wide[63:0]);
      axi.window_base.push_back(host.base[r]);
      axi.window_size.push_back(host.size[r]);
      if (!scoreboard.load(r, $sformatf("%s/expected_ring%0d.txt", case_dir, r)))
        tb_error($sformatf("cannot open %s/expected_ring%0d.txt", case_dir, r));
    end
    text = config_file.get_string("tail_policy", "follow");
    if (text != "follow") begin
      split_words(text, parts);
      if (parts.size() == 2 && parts[0] == "hold_until_cycle" && parse_number(parts[1], value))
        host.hold_until = value;
      else tb_error({"tb.cfg: unknown tail_policy ", text});
    end
    expected_setting_requests = config_file.get_int("irq_expect_setting_requests", 0);
    if (config_file.has("axi_fault")) begin
      text = config_file.get_string("axi_fault", "");
      for (int i = 0; i < text.len(); i++) if (text[i] == "," || text[i] == ":") text[i] = " ";
      split_words(text, parts);
      for (int i = 0; i + 2 < parts.size(); i += 3) begin
        longint latest;
        if (!parse_number(
                parts[i], value
            ) || !parse_number(
                parts[i+2], latest
            ) || !(parts[i+1] inside {"aw_cycle", "wlast_cycle", "before_wlast", "duplicate_idle",
                                      "duplicate_busy", "exokay", "bid", "stray", "stray_aw",
                                      "slverr_exokay"}))
          tb_error({"tb.cfg: bad axi_fault entry ", parts[i+1]});
        fault_at.push_back(value);
        fault_kind.push_back(parts[i+1]);
        fault_latest.push_back(latest);
      end
      if (parts.size() % 3 != 0) tb_error("tb.cfg: bad axi_fault");
    end
    if (config_file.has("reset_cycles")) begin
      text = config_file.get_string("reset_cycles", "");
      for (int i = 0; i < text.len(); i++) if (text[i] == "," || text[i] == ":") text[i] = " ";
      split_words(text, parts);
      for (int i = 0; i + 1 < parts.size(); i += 2) begin
        longint length;
        if (!parse_number(parts[i], value) || !parse_number(parts[i+1], length))
          tb_error("tb.cfg: bad reset_cycles");
        reset_at.push_back(value);
        reset_length.push_back(length);
      end
    end
    if (config_file.has("reset_access")) begin
      text = config_file.get_string("reset_access", "");
      for (int i = 0; i < text.len(); i++) if (text[i] == ",") text[i] = " ";
      split_words(text, parts);
      foreach (parts[i]) reset_access.push_back(parts[i]);
    end
    if (config_file.has("axi_stall")) begin
      text = config_file.get_string("axi_stall", "");
      for (int i = 0; i < text.len(); i++) if (text[i] == "," || text[i] == ":") text[i] = " ";
      split_words(text, parts);
      for (int i = 0; i + 1 < parts.size(); i += 2) begin
        longint length;
        if (!parse_number(parts[i], value) || !parse_number(parts[i+1], length))
          tb_error("tb.cfg: bad axi_stall");
        stall_at.push_back(value);
        stall_length.push_back(length);
      end
    end
    if ($value$plusargs("diode_log=%s", dump_path)) diode_fd = $fopen(dump_path, "w");
    if ($value$plusargs("stokes_dump=%s", dump_path)) stokes_fd = $fopen(dump_path, "w");
    if ($value$plusargs("separate_dump=%s", dump_path)) separate_fd = $fopen(dump_path, "w");
    if ($value$plusargs("record_log=%s", dump_path))
      scoreboard.record_log_fd = $fopen(dump_path, "w");
    $display("case %s: LOG2_POINTS %0d, %0d cycles, seed %0d, AXI ready low %0d%%, latency %0d",
             case_dir, LOG2_POINTS, run_cycles, seed, axi.ready_low_percent, axi.max_latency);

    // Reset with samples arriving, then the start-up wait
    fork
      axi.run();
    join_none
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      drive_random_adc();
    end
    @(negedge clk);
    pins_if.rst_n = 1'b1;
    drive_idle_adc();
    repeat (STARTUP_CYCLES) @(negedge clk);
    if (pins_if.rst_sync_n !== 1'b1)
      tb_error("internal reset still asserted after the start-up wait");
    cycle_origin  = raw_cycle;

    // Scenario cycle 0
    pin_checks_on = 1;
    fork
      play_adc();
      play_pps();
      play_apb();
      play_resets();
      play_stalls();
      play_faults();
      run_host();
      run_watchdog();
    join_none
    if (test_name == "reset_probe") reset_probe();
    while (pins_if.cycle < run_cycles) @(negedge clk);

    if (apb_lines_played != apb_line_count)
      tb_error(
          $sformatf(
          "only %0d of %0d APB lines played by the end of the run", apb_lines_played, apb_line_count
          ));

    // Counters as the run ends, then a final drain of the rings
    scenario_waiting = 1;
    check_stats({case_dir, "/expected_stats.txt"});
    host.poll(pins_if.cycle);
    repeat (2 * poll_interval) @(negedge clk);
    host.poll(pins_if.cycle);
    check_drops();
    if (axi.outstanding_peak < expected_peak)
      tb_error($sformatf(
               "AXI peak of %0d bursts outstanding, the case needs %0d",
               axi.outstanding_peak,
               expected_peak
               ));
    if (stops_filterbank_open < expected_stops_filterbank_open)
      tb_error($sformatf(
               "%0d stops found a filterbank record open, the case needs %0d",
               stops_filterbank_open,
               expected_stops_filterbank_open
               ));
    if (host.held_starts < expected_held_starts)
      tb_error($sformatf(
               "%0d ring starts waited for held records, the case needs %0d",
               host.held_starts,
               expected_held_starts
               ));
    if (axi.faults_given != fault_at.size())
      tb_error($sformatf("%0d of %0d AXI faults given", axi.faults_given, fault_at.size()));
    if (axi.halted) axi.check_bursts_complete("at the end of a halted run");
    if (axi_error_events != axi.error_responses)
      tb_error($sformatf(
               "%0d AXI error events for %0d error responses (SLVERR or DECERR before a halt, and the fault that halts)",
               axi_error_events,
               axi.error_responses
               ));
    if (irq_check.requests_by_setting < expected_setting_requests)
      tb_error($sformatf(
               "%0d ring requests raised by a new coalescing setting, the case needs %0d",
               irq_check.requests_by_setting,
               expected_setting_requests
               ));
    if (reset_response && axi.reset_offers != reset_at.size())
      tb_error($sformatf("%0d responses offered after %0d resets", axi.reset_offers, reset_at.size()
               ));
    finish_test();
  end

  // DIRECTED RESET PROBE
  // Reset in mid-traffic, then one access in the first cycle after rst_n
  // rises and one in the first cycle after the internal reset releases.
  // The write must complete no earlier than cycle first_done
  task automatic probe_write_read(string label, logic [APB_ADDR_W-1:0] address,
                                  logic [APB_DATA_W-1:0] data, longint first_done,
                                  longint last_done);
    logic [APB_DATA_W-1:0] rdata;
    bit slverr;
    bit timed_out;
    longint start = pins_if.cycle;
    longint done;
    apb.transfer(1, address, data, rdata, slverr, timed_out);
    done = start + 1 + apb.last_wait;
    if (timed_out) tb_error({label, ": write never completed"});
    if (slverr) tb_error({label, ": write answered PSLVERR"});
    if (done < first_done || done > last_done)
      tb_error($sformatf(
               "%s: write started in cycle %0d completed in cycle %0d, expected %0d to %0d",
               label,
               start,
               done,
               first_done,
               last_done
               ));
    apb.transfer(0, address, '0, rdata, slverr, timed_out);
    if (timed_out || slverr || rdata !== data)
      tb_error($sformatf(
               "%s: read back 0x%08h from 0x%04h, wrote 0x%08h", label, rdata, address, data));
    tb_note($sformatf("%s: write started in cycle %0d, completed in cycle %0d", label, start, done
            ));
  endtask

  task automatic reset_probe();
    longint at = config_file.get_int("probe_cycle", run_cycles / 2);
    longint bursts_before;
    longint rise;
    logic [APB_DATA_W-1:0] value;
    bit slverr;
    bit timed_out;
    void'($value$plusargs("probe_cycle=%d", at));
    while (pins_if.cycle < at) @(negedge clk);
    apb.acquire();
    host_enabled = 0;
    run_over = 1;  // scenario players stop, the reset ends this run

    // Mid-traffic reset, samples still arriving
    pins_if.rst_n = 1'b0;
    repeat (RESET_CYCLES) begin
      drive_random_adc();
      @(negedge clk);
    end
    // rst_n high from cycle R: internal release in R+2, PREADY low before R+3
    pins_if.rst_n = 1'b1;
    rise = pins_if.cycle;
    drive_random_adc();
    fork
      begin
        while (pins_if.rst_sync_n !== 1'b1 && pins_if.cycle < rise + 16) @(negedge clk);
        if (pins_if.cycle != rise + 2)
          tb_error(
              $sformatf(
              "internal reset released in cycle %0d, rst_n rose in cycle %0d", pins_if.cycle, rise
              ));
      end
    join_none
    probe_write_read("access in the first cycle after rst_n rises", probe_address(), 32'h5A5A_1000,
                     rise + 3, rise + 3);

    // Second reset, access once the internal reset is released
    pins_if.rst_n = 1'b0;
    repeat (RESET_CYCLES) begin
      drive_random_adc();
      @(negedge clk);
    end
    pins_if.rst_n = 1'b1;
    while (pins_if.rst_sync_n !== 1'b1) begin
      drive_random_adc();
      @(negedge clk);
    end
    probe_write_read("access in the first cycle after the internal reset releases", probe_address(),
                     32'h5A5A_2000, pins_if.cycle + 1, pins_if.cycle + 1);
    apb.transfer(0, REG_ID, '0, value, slverr, timed_out);
    if (timed_out || slverr || value !== ID_VALUE)
      tb_error($sformatf("ID reads 0x%08h after reset", value));
    apb.transfer(0, REG_STATUS, '0, value, slverr, timed_out);
    if (timed_out || slverr || value !== 0)
      tb_error($sformatf("STATUS reads 0x%08h after reset", value));

    // Reset values after the reset
    for (int r = 0; r < RINGS; r++) begin
      apb.transfer(0, ring_head_address(r), '0, value, slverr, timed_out);
      if (timed_out || slverr || value !== 0)
        tb_error($sformatf("ring %0d head reads 0x%08h after reset", r, value));
    end
    apb.release_bus();
    drive_idle_adc();

    // Rings are disabled after reset, so the bus stays quiet
    bursts_before = axi.burst_count + axi.bursts.size();
    repeat (1000) @(negedge clk);
    if (axi.burst_count + axi.bursts.size() != bursts_before)
      tb_error("AXI writes after reset with both rings disabled");
    scoreboard.expected[0].delete();  // only published records are judged here
    scoreboard.expected[1].delete();
    finish_test();
  endtask

endmodule
