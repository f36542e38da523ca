// Unit testbench for kfs_dma with an AXI4 memory slave, record sources and host models.
module tb_dma;
  import kfs_pkg::*;

  parameter int unsigned LOG2_POINTS = 10;
  localparam int unsigned POINTS = 1 << LOG2_POINTS;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT SIGNALS
  kfs_ring_cfg_t [RINGS-1:0]       ring;
  kfs_ring_cfg_t [RINGS-1:0]       ring_setup;
  logic          [RINGS-1:0][31:0] host_tail;
  bit                              host_restart = 1'b0;

  always_comb begin
    ring = ring_setup;
    for (int r = 0; r < RINGS; r++) ring[r].tail = host_tail[r];
  end
  kfs_record_ctrl_t                          ctrl0;
  kfs_dump_data_t                            data0;
  kfs_header_t                               header0;
  kfs_record_ctrl_t                          ctrl1;
  logic             [  AXI_DATA_W-1:0]       data1;
  kfs_header_t                               header1;
  logic             [       RINGS-1:0][31:0] head;
  logic             [       RINGS-1:0]       irq;
  logic             [       RINGS-1:0]       published_event;
  logic             [       RINGS-1:0]       dropped_event;
  logic                                      axi_error_event;
  logic                                      axi_halted;

  logic                                      awvalid;
  logic                                      awready;
  logic             [    AXI_ID_W-1:0]       awid;
  logic             [  AXI_ADDR_W-1:0]       awaddr;
  logic             [             7:0]       awlen;
  logic             [             2:0]       awsize;
  logic             [             1:0]       awburst;
  logic                                      awlock;
  logic             [             3:0]       awcache;
  logic             [             2:0]       awprot;
  logic             [             3:0]       awqos;
  logic                                      wvalid;
  logic                                      wready;
  logic             [  AXI_DATA_W-1:0]       wdata;
  logic             [AXI_DATA_W/8-1:0]       wstrb;
  logic                                      wlast;
  logic                                      bvalid;
  logic                                      bready;
  logic             [    AXI_ID_W-1:0]       bid;
  logic             [             1:0]       bresp;

  kfs_dma #(
      .LOG2_POINTS(LOG2_POINTS)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ring                    (ring),
      .integrator_dma_ctrl     (ctrl0),
      .integrator_dma_data     (data0),
      .integrator_dma_header   (header0),
      .filterbank_dma_ctrl     (ctrl1),
      .filterbank_dma_data     (data1),
      .filterbank_dma_header   (header1),
      .dma_ctrl_head           (head),
      .dma_ctrl_irq            (irq),
      .dma_ctrl_published_event(published_event),
      .dma_ctrl_dropped_event  (dropped_event),
      .dma_ctrl_axi_error_event(axi_error_event),
      .dma_ctrl_axi_halted     (axi_halted),
      .m_axi_awvalid           (awvalid),
      .m_axi_awready           (awready),
      .m_axi_awid              (awid),
      .m_axi_awaddr            (awaddr),
      .m_axi_awlen             (awlen),
      .m_axi_awsize            (awsize),
      .m_axi_awburst           (awburst),
      .m_axi_awlock            (awlock),
      .m_axi_awcache           (awcache),
      .m_axi_awprot            (awprot),
      .m_axi_awqos             (awqos),
      .m_axi_wvalid            (wvalid),
      .m_axi_wready            (wready),
      .m_axi_wdata             (wdata),
      .m_axi_wstrb             (wstrb),
      .m_axi_wlast             (wlast),
      .m_axi_bvalid            (bvalid),
      .m_axi_bready            (bready),
      .m_axi_bid               (bid),
      .m_axi_bresp             (bresp)
  );

  bind kfs_dma kfs_dma_checker #(.LOG2_POINTS(LOG2_POINTS)) u_checker (.*);

  // TEST SETTINGS
  string test_name;
  int unsigned seed;
  int unsigned aw_low_percent = 40;
  int unsigned w_low_percent = 40;
  int unsigned latency_min = 0;
  int unsigned latency_max = 768;
  longint unsigned max_cycles = 400000;
  int unsigned records_per_ring[RINGS] = '{40, 60};
  int unsigned beats_min[RINGS] = '{1, 1};
  int unsigned beats_max[RINGS] = '{12, 40};
  int unsigned beat_gap_percent[RINGS] = '{20, 30};
  int unsigned record_gap_max[RINGS] = '{200, 100};
  int unsigned record_gap_min[RINGS] = '{0, 0};
  int unsigned abort_percent[RINGS] = '{0, 0};
  int unsigned short_percent[RINGS] = '{0, 0};  // records whose length claims one word more
  longint unsigned ring_size[RINGS] = '{16384, 8192};
  longint unsigned ring_base[RINGS] = '{64'h0000_0001_2340_0000, 64'h0000_0000_8000_1000};
  int unsigned host_delay_max[RINGS] = '{200, 200};
  longint unsigned host_hold_until[RINGS] = '{0, 0};
  longint unsigned aw_stall_from = 0;
  longint unsigned aw_stall_to = 0;
  longint unsigned b_stall_period = 0;  // responses wait for the end of each stall
  longint unsigned b_stall_cycles = 0;
  bit full_rate = 1'b0;
  bit expect_no_drop = 1'b0;
  bit expect_drops = 1'b0;
  int unsigned error_bursts = 0;  // errors to inject when 32 bursts are outstanding
  int unsigned stray_responses = 0;  // OKAY responses to inject with no burst outstanding
  longint unsigned stray_after = 0;
  string fault = "";  // response fault to inject once, see the slave
  longint unsigned fault_after = 3000;
  bit halt_expected = 1'b0;
  bit irq_monitor = 1'b1;  // generic coalescing checks, off where a test changes the settings
  bit irq_sequence_done = 1'b0;
  longint unsigned error_after = 0;
  longint unsigned reset_at = 0;
  int unsigned irq_count_setting[RINGS] = '{3, 5};
  int unsigned irq_timeout_setting[RINGS] = '{3000, 0};
  bit sequence_running = 1'b0;  // a scenario task still drives a ring

  // Held records across a new geometry. While a ring drains the records it
  // held when its base and size were rewritten, the host reads one record
  // from the old ring per publication and writes no tail, because the tail
  // register already holds the new ring's tail.
  bit draining[RINGS] = '{1'b0, 1'b0};
  longint unsigned drain_tail[RINGS] = '{0, 0};  // host read offset in the old ring
  int unsigned drain_publications[RINGS] = '{0, 0};
  int unsigned drained_records[RINGS] = '{0, 0};
  bit tail_write[RINGS] = '{1'b0, 1'b0};  // the host writes tail_write_value once
  longint unsigned tail_write_value[RINGS];

  // Refused start beats. The test predicts every drop of a ring, so each drop
  // pulse is checked to its cycle and each header to its drop count.
  typedef enum int {
    REFUSED_ROOM,
    REFUSED_FULL,
    REFUSED_DISABLED,
    REFUSED_AFTER_END,
    REFUSED_OPEN,
    REFUSED_IN_REFUSED
  } refused_kind_e;
  localparam int unsigned REFUSED_KINDS = 6;
  // Every 8 bytes of a refused beat hold the marker, which no other beat can
  // carry by chance, so the slave catches any of its data in memory
  localparam logic [63:0] REFUSED_MARKER = 64'h5EF0_5ED0_DA7A_0B0B;
  bit refused_test = 1'b0;
  int unsigned refused_percent = 0;  // lone refused beat in the gap before a record
  int unsigned open_percent = 0;  // refused beat in place of a later beat of a record
  int unsigned after_end_percent = 0;  // refused beat in the cycle after record_end
  int unsigned beat_drops[RINGS] = '{0, 0};  // drops decided by the beat on ctrl
  bit quiet_arm[RINGS] = '{1'b0, 1'b0};  // ring holds no record at the beat
  int unsigned drop_arrivals[RINGS][longint unsigned];
  int unsigned drops_queued[RINGS] = '{0, 0};
  int unsigned drops_predicted[RINGS] = '{0, 0};
  longint unsigned reserve_words[RINGS] = '{0, 0};  // R, in words
  int unsigned in_flight[RINGS] = '{0, 0};  // admitted and not yet published
  longint unsigned tail_write_cycle[RINGS] = '{0, 0};
  longint unsigned release_cycle[RINGS] = '{0, 0};
  bit abort_unsettled[RINGS] = '{1'b0, 1'b0};
  int unsigned abort_serial[RINGS] = '{0, 0};
  bit host_hold[RINGS] = '{1'b0, 1'b0};
  bit predicted_drop[RINGS][int unsigned];
  int unsigned refused_serial_kind[RINGS][int unsigned];
  int unsigned refused_sent[RINGS][REFUSED_KINDS];
  int unsigned refused_covered[RINGS][REFUSED_KINDS];
  int unsigned quiet_checks[RINGS] = '{0, 0};
  longint unsigned quiet_until[RINGS] = '{0, 0};
  logic [31:0] quiet_head[RINGS];

  int unsigned errors = 0;
  int slave_seed = 1;
  bit verbose = 1'b0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, message);
  endfunction

  // RECORD GENERATOR
  // Every record carries its serial number in first_spectrum_lo.
  typedef logic [AXI_DATA_W-1:0] word_t;

  class record_c;
    int unsigned              ring;
    int unsigned              serial;
    int unsigned              beats;
    int unsigned              length;
    logic        [DUMP_W-1:0] beat_data  [$];
    word_t                    payload    [$];
    kfs_header_t              header;
    bit                       abort;
    int unsigned              abort_beat;
    bit                       refused;
  endclass

  record_c sent_record[RINGS][int unsigned];
  int unsigned next_serial[RINGS] = '{1, 1};

  function automatic int unsigned random_range(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic record_c make_record(int unsigned r, int unsigned beats);
    record_c     rec = new();
    byte         stream                                              [$];
    int unsigned beat_bytes = (r == 0) ? DUMP_W / 8 : AXI_DATA_W / 8;
    rec.ring   = r;
    rec.serial = next_serial[r]++;
    rec.beats  = beats;
    for (int b = 0; b < beats; b++) begin
      logic [DUMP_W-1:0] value;
      for (int k = 0; k < DUMP_W / 32; k++) value[k*32+:32] = $urandom;
      if (r == 1) value[DUMP_W-1:AXI_DATA_W] = '0;
      rec.beat_data.push_back(value);
      for (int k = 0; k < beat_bytes; k++) stream.push_back(value[k*8+:8]);
    end
    while (stream.size() % 16 != 0) stream.push_back(8'h00);
    for (int w = 0; w < stream.size() / 16; w++) begin
      word_t word;
      for (int k = 0; k < 16; k++) word[k*8+:8] = stream[w*16+k];
      rec.payload.push_back(word);
    end
    rec.length = HEADER_BYTES + beats * beat_bytes;
    if (($urandom % 100) < short_percent[r]) rec.length += 16;
    begin
      logic [HEADER_W-1:0] bits;
      for (int k = 0; k < HEADER_W / 32; k++) bits[k*32+:32] = $urandom;
      rec.header = kfs_header_t'(bits[$bits(kfs_header_t)-1:0]);
    end
    rec.header.first_spectrum_lo = rec.serial;
    rec.header.first_spectrum_hi = 16'(r);
    rec.abort = ($urandom % 100) < abort_percent[r];
    rec.abort_beat = $urandom % beats;
    sent_record[r][rec.serial] = rec;
    return rec;
  endfunction

  // SOURCES
  int unsigned sent_count             [RINGS];
  int unsigned aborted_count          [RINGS];
  bit          sources_done           [RINGS];
  bit          in_reset = 1'b1;
  bit          rebase                 [RINGS] = '{1'b0, 1'b0};
  bit          resumed                [RINGS] = '{1'b0, 1'b0};
  int unsigned first_cycle_starts = 0;
  event        reset_release;

  task automatic drive_idle(int unsigned r);
    if (r == 0) ctrl0 <= '0;
    else ctrl1 <= '0;
    beat_drops[r] <= 0;
    quiet_arm[r]  <= 1'b0;
  endtask

  task automatic drive_beat(int unsigned r, record_c rec, int unsigned b);
    kfs_record_ctrl_t c;
    c              = '0;
    c.valid        = 1'b1;
    c.record_start = b == 0;
    c.record_end   = b == rec.beats - 1;
    c.length       = RECORD_LENGTH_W'(rec.length);
    beat_drops[r] <= 0;
    quiet_arm[r]  <= 1'b0;
    if (r == 0) begin
      ctrl0   <= c;
      data0   <= rec.beat_data[b];
      header0 <= (b == rec.beats - 1) ? rec.header : kfs_header_t'($urandom);
    end else begin
      ctrl1   <= c;
      data1   <= rec.beat_data[b][AXI_DATA_W-1:0];
      header1 <= (b == rec.beats - 1) ? rec.header : kfs_header_t'($urandom);
    end
  endtask

  task automatic drive_abort(int unsigned r);
    kfs_record_ctrl_t c;
    c       = '0;
    c.abort = 1'b1;
    if (r == 0) ctrl0 <= c;
    else ctrl1 <= c;
  endtask

  // One record with random gaps, or an abort at its chosen beat. A reset cuts
  // the record short, and the next record then starts on the first cycle
  // after reset.
  task automatic send_record(int unsigned r, record_c rec, int unsigned gap_percent,
                             int unsigned interval);
    for (int unsigned b = 0; b < rec.beats; b++) begin
      if (b == 0 && resumed[r]) begin
        resumed[r] = 1'b0;
        drive_beat(r, rec, 0);
        sent_count[r]++;
        first_cycle_starts++;
        last_serial[r] = rec.serial - 1;
        rebase[r]      = 1'b0;
        continue;
      end
      if (interval > 1) begin
        repeat (interval - 1) begin
          @(posedge clk);
          drive_idle(r);
        end
      end else begin
        while (($urandom % 100) < gap_percent && !in_reset) begin
          @(posedge clk);
          drive_idle(r);
        end
      end
      if (in_reset) begin
        drive_idle(r);
        @(reset_release);
        resumed[r] = 1'b1;
        return;
      end
      @(posedge clk);
      if (rec.abort && b == rec.abort_beat && b != 0) begin
        drive_abort(r);
        aborted_count[r]++;
        break;
      end
      drive_beat(r, rec, b);
      if (b == 0 && !in_reset && rst_n) begin
        sent_count[r]++;
        if (rebase[r]) begin
          last_serial[r] = rec.serial - 1;
          rebase[r]      = 1'b0;
        end
      end
    end
    @(posedge clk);
    drive_idle(r);
  endtask

  task automatic random_source(int unsigned r);
    for (int unsigned i = 0; i < records_per_ring[r]; i++) begin
      record_c rec = make_record(r, random_range(beats_min[r], beats_max[r]));
      if (!resumed[r]) begin
        repeat (random_range(
            record_gap_min[r], record_gap_max[r]
        )) begin
          @(posedge clk);
          drive_idle(r);
          if (in_reset) begin
            @(reset_release);
            resumed[r] = 1'b1;
            break;
          end
        end
      end
      send_record(r, rec, beat_gap_percent[r], 1);
    end
    sources_done[r] = 1'b1;
  endtask

  // Integrator records at L = 64 and filterbank records at 4 bytes per cycle
  task automatic rate_source(int unsigned r);
    for (int unsigned i = 0; i < records_per_ring[r]; i++) begin
      if (r == 1) begin
        record_c rec = make_record(1, POINTS / 32);
        send_record(1, rec, 0, 4);
      end else begin
        record_c rec = make_record(0, POINTS / 8);
        int unsigned dump_beats = POINTS / 128;
        int unsigned dump_period = 4 * POINTS / 8;
        for (int unsigned block = 0; block < 16; block++) begin
          longint unsigned block_start = cycle;
          for (int unsigned b = 0; b < dump_beats; b++) begin
            @(posedge clk);
            drive_beat(0, rec, block * dump_beats + b);
            if (block == 0 && b == 0) sent_count[0]++;
          end
          @(posedge clk);
          drive_idle(0);
          while (cycle < block_start + dump_period) @(posedge clk);
        end
      end
    end
    sources_done[r] = 1'b1;
  endtask

  // AXI SLAVE
  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    int unsigned     index;
    int unsigned     outstanding_at_accept;
    bit              both_rings;
  } aw_t;

  typedef struct {
    longint unsigned     due;
    logic [1:0]          resp;
    logic [AXI_ID_W-1:0] id;
    bit                  fault;  // breaks AXI4, so the DMA must halt on it
  } b_t;

  word_t memory[longint unsigned];
  aw_t aw_queue[$];
  b_t b_queue[$];
  int unsigned w_beat = 0;
  int unsigned aw_index = 0;
  int unsigned slave_outstanding = 0;
  int unsigned ring_outstanding[RINGS] = '{0, 0};
  int burst_ring_queue[$];
  longint unsigned last_b_due = 0;
  int unsigned errors_injected = 0;
  int unsigned errors_seen = 0;
  int unsigned split_4k = 0;
  int unsigned split_ring_end = 0;
  int unsigned max_outstanding = 0;
  bit error_armed = 1'b0;
  int unsigned strays_injected = 0;
  bit stray_active = 1'b0;  // BVALID shows a response not tied to a queued burst
  bit stray_start;

  // Response faults. A fault response halts the DMA, and the halt cycle is
  // the cycle of its B handshake.
  int unsigned faults_injected = 0;
  longint unsigned fault_cycle = 0;
  bit force_awready;
  bit force_wready;
  bit block_wready;
  longint unsigned awready_low_until = 0;
  int presented_index = -1;  // AW index of the burst presented at a forced error
  longint unsigned presented_error_cycle = 0;
  longint unsigned presented_aw_cycle = 0;
  longint unsigned presented_b_cycle = 0;
  longint unsigned next_aw_cycle = 0;
  int unsigned b_given = 0;  // responses to queued bursts, in AW order

  function automatic int ring_of(longint unsigned addr);
    for (int r = 0; r < RINGS; r++) begin
      if (addr >= ring_base[r] && addr < ring_base[r] + ring_size[r]) return r;
    end
    return -1;
  endfunction

  // Published and unconsumed bytes must never be written
  function automatic void check_owned(longint unsigned addr);
    int r = ring_of(addr);
    longint unsigned offset, tail, head_offset;
    if (r < 0) begin
      fail($sformatf("write outside both rings at %h", addr));
      return;
    end
    offset      = addr - ring_base[r];
    tail        = draining[r] ? drain_tail[r] : ring[r].tail;
    head_offset = head[r];
    if (tail <= head_offset) begin
      if (offset >= tail && offset < head_offset)
        fail($sformatf("ring %0d write into published bytes at %h", r, offset));
    end else begin
      if (offset >= tail || offset < head_offset)
        fail($sformatf("ring %0d write into published bytes at %h", r, offset));
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bresp   <= 2'b00;
      bid     <= '0;
      aw_queue.delete();
      b_queue.delete();
      burst_ring_queue.delete();
      w_beat            = 0;
      slave_outstanding = 0;
      ring_outstanding  = '{0, 0};
    end else begin
      // Address
      if (awvalid && awready) begin
        aw_t a;
        int  r;
        r       = ring_of(awaddr);
        a.addr  = awaddr;
        a.len   = awlen;
        a.index = aw_index++;
        slave_outstanding++;
        if (r >= 0) begin
          ring_outstanding[r]++;
          burst_ring_queue.push_back(r);
          if (awaddr + (awlen + 1) * 16 == ring_base[r] + ring_size[r]) split_ring_end++;
        end
        if (awlen != 15 && ((awaddr + (awlen + 1) * 16) % 4096) == 0) split_4k++;
        a.outstanding_at_accept = slave_outstanding;
        a.both_rings = ring_outstanding[0] > 0 && ring_outstanding[1] > 0;
        if (slave_outstanding > max_outstanding) max_outstanding = slave_outstanding;
        if (presented_index >= 0 && a.index == presented_index) presented_aw_cycle = cycle;
        if (presented_index >= 0 && a.index == presented_index + 1) next_aw_cycle = cycle;
        aw_queue.push_back(a);
      end

      // Data
      if (wvalid && wready) begin
        if (aw_queue.size() == 0) begin
          fail("write data without an accepted address");
        end else begin
          longint unsigned addr;
          addr = aw_queue[0].addr + w_beat * 16;
          check_owned(addr);
          if (wdata[63:0] == REFUSED_MARKER || wdata[127:64] == REFUSED_MARKER)
            fail($sformatf("data of a refused start beat written at %h", addr));
          memory[addr>>4] = wdata;
          if (wlast != (w_beat == aw_queue[0].len)) fail("WLAST on the wrong beat");
          if (wstrb != '1) fail("WSTRB not all ones");
          if (wlast) begin
            b_t  b;
            aw_t a;
            a       = aw_queue.pop_front();
            b.resp  = 2'b00;
            b.id    = '0;
            b.fault = 1'b0;
            if (cycle > fault_after && faults_injected == 0
                && (fault == "exokay" || fault == "bid"
                    || (fault == "recovery_fault" && errors_injected != 0))) begin
              b.fault = 1'b1;
              if (fault == "bid") b.id = 1;
              else b.resp = 2'b01;
              faults_injected++;
              $display("note @%0d: %s response planned on burst %0d", cycle, fault, a.index);
            end
            if (error_armed && a.outstanding_at_accept == AXI_OUTSTANDING_MAX && a.both_rings
                && cycle > error_after && errors_injected < error_bursts) begin
              b.resp = 2'b10;
              errors_injected++;
              error_after = cycle + 5000;
              $display("note @%0d: error response injected on burst %0d with %0d outstanding",
                       cycle, a.index, a.outstanding_at_accept);
            end
            b.due = cycle + latency_min +
                ($unsigned($random(slave_seed)) % (latency_max - latency_min + 1));
            if (b.due <= last_b_due) b.due = last_b_due + 1;
            last_b_due = b.due;
            b_queue.push_back(b);
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end

      // Response
      stray_start   = 1'b0;
      force_awready = 1'b0;
      force_wready  = 1'b0;
      block_wready  = 1'b0;
      if (bvalid && bready && stray_active) begin
        stray_active = 1'b0;
        bvalid <= 1'b0;
        if (halt_expected && fault_cycle == 0) fault_cycle = cycle;
      end else if (bvalid && bready) begin
        int r;
        b_t b;
        r = burst_ring_queue.pop_front();
        bvalid <= 1'b0;
        bid    <= '0;
        slave_outstanding--;
        ring_outstanding[r]--;
        b = b_queue.pop_front();
        if (b.fault && fault_cycle == 0) fault_cycle = cycle;
        if (presented_index >= 0 && b_given == presented_index) presented_b_cycle = cycle;
        b_given++;

        // Responses that are due go out back to back
        if (b_queue.size() != 0 && b_queue[0].due <= cycle + 1 && !b_stalled(cycle + 1)) begin
          bvalid <= 1'b1;
          bresp  <= b_queue[0].resp;
          bid    <= b_queue[0].id;
        end
      end else if (!bvalid && b_queue.size() != 0 && b_queue[0].due <= cycle && !b_stalled(
              cycle
          )) begin
        bvalid <= 1'b1;
        bresp  <= b_queue[0].resp;
        bid    <= b_queue[0].id;
      end else if (!bvalid && cycle > fault_after && faults_injected == 0
                   && fault inside {"aw_cycle", "wlast_cycle", "before_wlast"}
                   && slave_outstanding == (fault == "aw_cycle" ? 0 : 1) && b_queue.size() == 0
                   && (fault == "aw_cycle" ? awvalid && !awready
                       : wvalid && (fault == "wlast_cycle" ? wlast && !wready : !wlast))) begin
        // An OKAY in the cycle of the presented AW's handshake, in the cycle
        // of the held WLAST's handshake, or with the burst's WLAST still to come
        bvalid <= 1'b1;
        bresp  <= 2'b00;
        stray_active  = 1'b1;
        force_awready = fault == "aw_cycle";
        force_wready  = fault == "wlast_cycle";
        block_wready  = fault == "before_wlast";
        faults_injected++;
        $display("note @%0d: %s response injected", cycle + 1, fault);
      end else if (!bvalid && cycle > fault_after && faults_injected == 0
                   && fault inside {"presented_error", "presented_halt"} && awvalid && !awready
                   && b_queue.size() != 0 && slave_outstanding > 1) begin
        // The next response breaks off with an AW presented and held for 300 cycles
        b_queue[0].due = cycle;
        if (fault == "presented_halt") begin
          b_queue[0].resp  = 2'b01;
          b_queue[0].fault = 1'b1;
        end else begin
          b_queue[0].resp = 2'b10;
          errors_injected++;
        end
        bvalid <= 1'b1;
        bresp  <= b_queue[0].resp;
        bid    <= b_queue[0].id;
        presented_index       = int'(aw_index);
        presented_error_cycle = cycle + 1;
        awready_low_until     = cycle + 300;
        faults_injected++;
        $display("note @%0d: %s with AW %0d presented", cycle + 1, fault, aw_index);
      end else if (!bvalid && slave_outstanding == 0 && strays_injected < stray_responses
                   && cycle > stray_after) begin
        // AWREADY is held low with it, so no burst is accepted in its handshake cycle
        bvalid <= 1'b1;
        bresp  <= 2'b00;
        stray_active = 1'b1;
        stray_start  = 1'b1;
        strays_injected++;
        stray_after = cycle + 8000;
        $display("note @%0d: response injected with no burst outstanding", cycle + 1);
      end

      awready <= (($unsigned(
          $random(slave_seed)
      ) % 100) >= aw_low_percent && !(cycle >= aw_stall_from && cycle < aw_stall_to) &&
          !stray_start && !stray_active && cycle >= awready_low_until) || force_awready;
      wready <= (($unsigned(
          $random(slave_seed)
      ) % 100) >= w_low_percent || force_wready) && !block_wready;
    end
  end

  function automatic bit b_stalled(longint unsigned at);
    return b_stall_period != 0 && (at % b_stall_period) < b_stall_cycles;
  endfunction

  // HOST
  longint unsigned tail_offset               [RINGS] = '{0, 0};
  longint unsigned next_consume              [RINGS] = '{0, 0};
  int unsigned     published_count           [RINGS];
  int unsigned     dropped_count             [RINGS];
  int unsigned     host_records              [RINGS];
  int unsigned     last_serial               [RINGS] = '{0, 0};
  int unsigned     published_after_error = 0;

  function automatic word_t read_word(int unsigned r, longint unsigned offset);
    longint unsigned addr = ring_base[r] + (offset % ring_size[r]);
    if (!memory.exists(addr >> 4)) return 'x;
    return memory[addr>>4];
  endfunction

  // Check one published record against the generator and return its size
  function automatic longint unsigned consume(int unsigned r);
    logic            [HEADER_W-1:0] header_bits;
    kfs_header_t                    seen;
    kfs_header_t                    expect_header;
    record_c                        rec;
    longint unsigned                words;
    for (int w = 0; w < 8; w++) header_bits[w*128+:128] = read_word(r, tail_offset[r] + w * 16);
    seen  = kfs_header_t'(header_bits[$bits(kfs_header_t)-1:0]);
    words = (longint'(seen.length) + 15) / 16;
    if (seen.magic !== HEADER_MAGIC || seen.version !== HEADER_VERSION) begin
      fail($sformatf("ring %0d bad magic or version at offset %h", r, tail_offset[r]));
      return 8;
    end
    if (!sent_record[r].exists(seen.first_spectrum_lo)) begin
      fail($sformatf("ring %0d unknown record %0d", r, seen.first_spectrum_lo));
      return words;
    end
    rec = sent_record[r][seen.first_spectrum_lo];
    if (rec.abort && rec.abort_beat != 0)
      fail($sformatf("ring %0d aborted record %0d published", r, rec.serial));
    if (rec.refused) fail($sformatf("ring %0d refused start beat %0d published", r, rec.serial));
    if (rec.serial <= last_serial[r])
      fail($sformatf("ring %0d record %0d out of order", r, rec.serial));
    expect_header             = rec.header;
    expect_header.record_type = 8'(r);
    expect_header.version     = HEADER_VERSION;
    expect_header.magic       = HEADER_MAGIC;
    expect_header.length      = rec.length;
    expect_header.drop_count  = rec.serial - last_serial[r] - 1;
    if (refused_test) begin
      // The count is the drops predicted since the previous header, and every
      // record in the gap must be one of them
      int unsigned predicted = 0;
      for (int unsigned s = last_serial[r] + 1; s < rec.serial; s++) begin
        if (predicted_drop[r].exists(s)) predicted++;
        else fail($sformatf("ring %0d record %0d lost, predicted admitted", r, s));
        if (refused_serial_kind[r].exists(s)) refused_covered[r][refused_serial_kind[r][s]]++;
      end
      expect_header.drop_count = 32'(predicted);
      if (rec.serial > abort_serial[r]) abort_unsettled[r] = 1'b0;
    end
    if (seen !== expect_header) begin
      fail($sformatf(
           "ring %0d record %0d header mismatch: drop_count %0d expected %0d, length %0d expected %0d",
           r,
           rec.serial,
           seen.drop_count,
           expect_header.drop_count,
           seen.length,
           rec.length
           ));
    end
    if (words != 8 + rec.payload.size()) begin
      fail($sformatf("ring %0d record %0d size", r, rec.serial));
    end else begin
      for (int w = 0; w < rec.payload.size(); w++) begin
        word_t got = read_word(r, tail_offset[r] + 128 + w * 16);
        if (got !== rec.payload[w]) begin
          fail($sformatf(
               "ring %0d record %0d payload word %0d: %h expected %h",
               r,
               rec.serial,
               w,
               got,
               rec.payload[w]
               ));
          break;
        end
      end
    end
    last_serial[r] = rec.serial;
    host_records[r]++;
    if (errors_seen != 0) published_after_error++;
    return words;
  endfunction

  always @(posedge clk) begin
    for (int r = 0; r < RINGS; r++) begin
      if (tail_write[r]) begin
        tail_write[r] = 1'b0;
        host_tail[r] <= 32'(tail_write_value[r]);
      end
    end
    if (host_restart) begin
      host_restart = 1'b0;
      for (int r = 0; r < RINGS; r++) begin
        tail_offset[r]  = 0;
        next_consume[r] = 0;
        host_tail[r] <= '0;
      end
    end else if (rst_n && !in_reset && cycle > 10) begin
      for (int r = 0; r < RINGS; r++) begin
        if (draining[r]) begin
          if (published_event[r]) drain_publications[r]++;
          if (drain_publications[r] != 0) begin
            longint unsigned words;
            words = consume(r);
            tail_offset[r] = (tail_offset[r] + words * 16) % ring_size[r];
            drain_tail[r] = tail_offset[r];
            drain_publications[r]--;
            drained_records[r]++;
          end
        end else if (!host_hold[r] && cycle >= host_hold_until[r] && cycle >= next_consume[r]
            && head[r] != tail_offset[r]) begin
          longint unsigned words;
          words = consume(r);
          tail_offset[r] = (tail_offset[r] + words * 16) % ring_size[r];
          host_tail[r] <= 32'(tail_offset[r]);
          tail_write_cycle[r] = cycle;
          next_consume[r] = cycle + random_range(0, host_delay_max[r]);
        end
      end
    end
  end

  // EVENTS AND INTERRUPTS
  int unsigned irq_pending_published[RINGS];
  longint unsigned irq_first_publish[RINGS];
  int unsigned irq_seen[RINGS];
  longint unsigned irq_cycles[RINGS][$];

  always @(posedge clk) begin
    if (rst_n && !in_reset) begin
      for (int r = 0; r < RINGS; r++) begin
        if (published_event[r]) begin
          published_count[r]++;
          if (refused_test) begin
            if (in_flight[r] == 0) fail($sformatf("ring %0d publication not predicted", r));
            else in_flight[r]--;
          end
        end
        if (dropped_event[r]) begin
          dropped_count[r]++;
          if (verbose) $display("note @%0d: ring %0d drop event", cycle, r);
        end
        if (irq[r]) begin
          irq_seen[r]++;
          irq_cycles[r].push_back(cycle);
          if (irq_pending_published[r] == 0)
            fail($sformatf("ring %0d interrupt with nothing published", r));
          irq_pending_published[r] = 0;
        end
        if (published_event[r]) begin
          if (irq_pending_published[r] == 0) irq_first_publish[r] = cycle;
          irq_pending_published[r]++;
        end
        if (irq_monitor && irq_pending_published[r] > irq_count_setting[r] + 1) begin
          fail($sformatf("ring %0d no interrupt after %0d publications", r, irq_pending_published[r]
               ));
          irq_pending_published[r] = 0;
        end
        if (irq_monitor && irq_timeout_setting[r] != 0 && irq_pending_published[r] != 0
            && cycle > irq_first_publish[r] + irq_timeout_setting[r] + 4) begin
          fail($sformatf("ring %0d interrupt timeout missed", r));
          irq_pending_published[r] = 0;
        end
      end
      if (axi_error_event) errors_seen++;
    end
  end

  // HALT
  // Expected from the fault's handshake cycle t: the event in t+1, the halt
  // flag from t+1, no publication from t on, no AWVALID raised after t+1, and
  // a record that starts well after t is refused and its drop pulses three
  // cycles after its start beat.
  longint unsigned error_event_cycles      [    $];
  longint unsigned drop_due                [RINGS] [$];
  int unsigned     start_drops_checked = 0;
  logic            awvalid_before = 1'b0;

  always @(posedge clk) begin
    if (rst_n && !in_reset) begin
      bit halted_expected;
      halted_expected = fault_cycle != 0 && cycle > fault_cycle;
      if (axi_error_event) error_event_cycles.push_back(cycle);
      if (axi_halted !== halted_expected)
        fail($sformatf("halt flag %0b, expected %0b", axi_halted, halted_expected));
      if (halted_expected && published_event != 0) fail("record published after the halt");
      if (fault_cycle != 0 && cycle > fault_cycle + 1 && awvalid && !awvalid_before)
        fail("AWVALID raised after the halt");
      for (int r = 0; r < RINGS; r++) begin
        kfs_record_ctrl_t c;
        c = (r == 0) ? ctrl0 : ctrl1;
        if (fault_cycle != 0 && cycle > fault_cycle + 1000 && c.valid && c.record_start)
          drop_due[r].push_back(cycle + 3);
        if (drop_due[r].size() != 0 && drop_due[r][0] == cycle) begin
          void'(drop_due[r].pop_front());
          start_drops_checked++;
          if (!dropped_event[r])
            fail($sformatf("ring %0d record refused after the halt gave no drop pulse", r));
        end else if (fault_cycle != 0 && cycle > fault_cycle + 1003 && dropped_event[r]) begin
          fail($sformatf("ring %0d drop pulse with no refused record", r));
        end
      end
    end
    awvalid_before = awvalid;
  end

  // REFUSED START BEATS
  // A drop counted in cycle c pulses from c+2, one per cycle, and a refused
  // beat is counted in the cycle after it, so a beat seen here in cycle k
  // gives its drops from k+3 on.
  always @(posedge clk) begin
    if (refused_test && rst_n && !in_reset) begin
      for (int r = 0; r < RINGS; r++) begin
        kfs_record_ctrl_t c;
        bit               pulse_expected;
        c = (r == 0) ? ctrl0 : ctrl1;

        // Drop pulses
        if (c.valid && c.record_start && c.abort && beat_drops[r] == 0)
          fail($sformatf("ring %0d refused start beat without a prediction", r));
        if (beat_drops[r] != 0) begin
          if (!drop_arrivals[r].exists(cycle + 3)) drop_arrivals[r][cycle+3] = 0;
          drop_arrivals[r][cycle+3] += beat_drops[r];
          drops_predicted[r] += beat_drops[r];
        end
        if (drop_arrivals[r].exists(cycle)) begin
          drops_queued[r] += drop_arrivals[r][cycle];
          drop_arrivals[r].delete(cycle);
        end
        pulse_expected = drops_queued[r] != 0;
        if (dropped_event[r] !== pulse_expected)
          fail($sformatf(
               "ring %0d drop pulse %0b, expected %0b with %0d drops queued",
               r,
               dropped_event[r],
               pulse_expected,
               drops_queued[r]
               ));
        if (pulse_expected) drops_queued[r]--;

        // Nothing moves for a refused beat on a ring that holds no record
        if (quiet_until[r] != 0 && c.valid && c.record_start && !c.abort) quiet_until[r] = 0;
        if (cycle < quiet_until[r]) begin
          if (awvalid && ring_of(awaddr) == r)
            fail($sformatf("ring %0d burst after a refused start beat", r));
          if (head[r] !== quiet_head[r])
            fail($sformatf("ring %0d head moved after a refused start beat", r));
          if (published_event[r])
            fail($sformatf("ring %0d publication after a refused start beat", r));
        end
        if (quiet_arm[r]) begin
          quiet_until[r] = cycle + 300;
          quiet_head[r]  = head[r];
          quiet_checks[r]++;
        end
      end
    end
  end

  function automatic int unsigned beat_bytes(int unsigned r);
    return (r == 0) ? DUMP_W / 8 : AXI_DATA_W / 8;
  endfunction

  function automatic longint unsigned record_words(int unsigned length);
    return (longint'(length) + 15) / 16;
  endfunction

  // Integrator record length on ring 0, a filterbank length on ring 1
  function automatic int unsigned refused_length(int unsigned r);
    if (r == 0) return HEADER_BYTES + 18 * POINTS / 2;
    return HEADER_BYTES + 16 * random_range(1, 64);
  endfunction

  // F from the model, (T - R - 1) mod S in words
  function automatic longint unsigned free_words(int unsigned r);
    longint unsigned size = ring_size[r] / 16;
    return (tail_offset[r] / 16 + size - reserve_words[r] - 1) % size;
  endfunction

  function automatic bit watchdog();
    return cycle > max_cycles;
  endfunction

  // Wait until a record of the given words is admitted for certain. F lags
  // tail writes and released space by up to five cycles, and at most one
  // other record may be open, so that a header slot is free at its end.
  function automatic bit room_certain(int unsigned r, longint unsigned words);
    return in_flight[r] <= 1 && cycle > tail_write_cycle[r] + 8 && cycle > release_cycle[r] + 8
        && free_words(r) >= words;
  endfunction

  task automatic wait_room(int unsigned r, longint unsigned words);
    while (!watchdog() && !room_certain(r, words)) @(posedge clk);
  endtask

  task automatic wait_ring_idle(int unsigned r, bit consumed, bit settled);
    while (!watchdog() && !(in_flight[r] == 0 && (!settled || !abort_unsettled[r])
                            && cycle > tail_write_cycle[r] + 8 && cycle > release_cycle[r] + 8
                            && (!consumed || head[r] == tail_offset[r])))
      @(posedge clk);
    if (in_flight[r] == 0 && reserve_words[r] != head[r] / 16)
      fail($sformatf("ring %0d head %h differs from the model's R", r, head[r]));
  endtask

  // Drive one refused start beat in the current cycle
  task automatic drive_refused(int unsigned r, int unsigned drops, refused_kind_e kind,
                               int unsigned length);
    record_c                         rec = new();
    kfs_record_ctrl_t                c;
    logic             [HEADER_W-1:0] bits;

    rec.ring                           = r;
    rec.serial                         = next_serial[r]++;
    rec.length                         = length;
    rec.refused                        = 1'b1;

    sent_record[r][rec.serial]         = rec;
    predicted_drop[r][rec.serial]      = 1'b1;
    refused_serial_kind[r][rec.serial] = kind;
    refused_sent[r][kind]++;
    sent_count[r]++;

    c              = '0;
    c.valid        = 1'b1;
    c.record_start = 1'b1;
    c.abort        = 1'b1;
    c.length       = RECORD_LENGTH_W'(rec.length);
    for (int k = 0; k < HEADER_W / 64; k++) bits[k*64+:64] = REFUSED_MARKER;
    beat_drops[r] <= drops;
    quiet_arm[r]  <= drops == 1 && in_flight[r] == 0 && !abort_unsettled[r]
                     && ring_outstanding[r] == 0;
    if (r == 0) begin
      ctrl0   <= c;
      data0   <= {(DUMP_W / 64) {REFUSED_MARKER}};
      header0 <= kfs_header_t'(bits[$bits(kfs_header_t)-1:0]);
    end else begin
      ctrl1   <= c;
      data1   <= {(AXI_DATA_W / 64) {REFUSED_MARKER}};
      header1 <= kfs_header_t'(bits[$bits(kfs_header_t)-1:0]);
    end
  endtask

  task automatic send_lone_refused(int unsigned r, refused_kind_e kind, int unsigned length);
    @(posedge clk);
    drive_refused(r, 1, kind, length);
    @(posedge clk);
    drive_idle(r);
  endtask

  // One record, admitted or refused as predicted. A nonzero open_beat puts a
  // refused start beat in place of that beat, and after_end puts one in the
  // cycle after record_end.
  task automatic send_predicted(int unsigned r, record_c rec, bit admitted, int unsigned open_beat,
                                bit after_end);
    longint unsigned words = record_words(rec.length);
    for (int unsigned b = 0; b < rec.beats; b++) begin
      while (b != 0 && ($urandom % 100) < beat_gap_percent[r]) begin
        @(posedge clk);
        drive_idle(r);
      end
      @(posedge clk);
      if (b != 0 && b == open_beat) begin
        rec.abort      = 1'b1;
        rec.abort_beat = b;
        if (admitted) begin
          // R moves back to the record's start
          in_flight[r]--;
          reserve_words[r] = (reserve_words[r] + ring_size[r] / 16 - words) % (ring_size[r] / 16);
          release_cycle[r] = cycle;
          abort_unsettled[r] = 1'b1;
          abort_serial[r] = rec.serial;
          predicted_drop[r][rec.serial] = 1'b1;
          drive_refused(r, 2, REFUSED_OPEN, refused_length(r));
        end else begin
          drive_refused(r, 1, REFUSED_IN_REFUSED, refused_length(r));
        end
        @(posedge clk);
        drive_idle(r);
        return;
      end
      drive_beat(r, rec, b);
      if (b == 0) begin
        sent_count[r]++;
        if (admitted) begin
          in_flight[r]++;
          reserve_words[r] = (reserve_words[r] + words) % (ring_size[r] / 16);
        end else begin
          predicted_drop[r][rec.serial] = 1'b1;
          beat_drops[r] <= 1;
        end
      end
    end
    @(posedge clk);
    if (after_end) begin
      drive_refused(r, 1, REFUSED_AFTER_END, refused_length(r));
      @(posedge clk);
    end
    drive_idle(r);
  endtask

  function automatic int unsigned pick_open_beat(record_c rec);
    if (rec.beats < 2 || ($urandom % 100) >= open_percent) return 0;
    return random_range(1, rec.beats - 1);
  endfunction

  // Active ring with room, a lone refused beat somewhere in the gap
  task automatic refused_active_step(int unsigned r, bit last);
    int unsigned gap = random_range(record_gap_min[r], record_gap_max[r]);
    int unsigned lone_at = random_range(0, gap);
    int unsigned open_beat;
    bit          after_end;
    record_c     rec;
    repeat (lone_at) @(posedge clk);
    if (!last && ($urandom % 100) < refused_percent) begin
      int unsigned length = refused_length(r);
      wait_room(r, record_words(length));
      send_lone_refused(r, REFUSED_ROOM, length);
    end
    repeat (gap - lone_at + 1) @(posedge clk);
    rec = make_record(r, random_range(beats_min[r], beats_max[r]));
    wait_room(r, record_words(rec.length));
    open_beat = last ? 0 : pick_open_beat(rec);
    after_end = !last && open_beat == 0 && ($urandom % 100) < after_end_percent;
    send_predicted(r, rec, 1'b1, open_beat, after_end);
  endtask

  // The host holds tail while records are sent one at a time until no record
  // fits, then refused beats meet the full ring
  task automatic refused_full_phase(int unsigned r);
    longint unsigned min_words = record_words(HEADER_BYTES + beat_bytes(r));
    record_c         rec;
    host_hold[r] = 1'b1;
    forever begin
      longint unsigned free;
      wait_ring_idle(r, 1'b0, 1'b0);
      if (watchdog()) break;
      free = free_words(r);
      if (free < min_words) break;
      repeat (random_range(2, 30)) @(posedge clk);
      rec = make_record(r, random_range(beats_min[r], beats_max[r]));
      send_predicted(r, rec, record_words(rec.length) <= free, 0, 1'b0);
    end
    repeat (random_range(2, 40)) @(posedge clk);
    send_lone_refused(r, REFUSED_FULL, refused_length(r));
    repeat (random_range(2, 40)) @(posedge clk);
    rec = make_record(r, random_range(2, beats_max[r]));
    send_predicted(r, rec, 1'b0, ($urandom % 2) ? random_range(1, rec.beats - 1) : 0, $urandom % 2);
    repeat (random_range(2, 40)) @(posedge clk);
    send_lone_refused(r, REFUSED_FULL, refused_length(r));
    repeat (random_range(2, 40)) @(posedge clk);
    host_hold[r] = 1'b0;
    wait_ring_idle(r, 1'b1, 1'b0);
  endtask

  // Ring disabled with nothing held, so that it restarts at the host's tail
  task automatic refused_disabled_phase(int unsigned r);
    record_c rec;

    // A later record publishes after an aborted one, so its slot is gone
    if (abort_unsettled[r]) begin
      rec = make_record(r, random_range(beats_min[r], beats_max[r]));
      wait_room(r, record_words(rec.length));
      send_predicted(r, rec, 1'b1, 0, 1'b0);
    end
    wait_ring_idle(r, 1'b1, 1'b1);
    @(posedge clk);
    ring_setup[r].enable <= 1'b0;
    repeat (random_range(3, 40)) @(posedge clk);
    send_lone_refused(r, REFUSED_DISABLED, refused_length(r));
    repeat (random_range(2, 40)) @(posedge clk);
    rec = make_record(r, random_range(2, beats_max[r]));
    send_predicted(r, rec, 1'b0, ($urandom % 2) ? random_range(1, rec.beats - 1) : 0, $urandom % 2);
    repeat (random_range(2, 40)) @(posedge clk);
    send_lone_refused(r, REFUSED_DISABLED, refused_length(r));
    repeat (random_range(2, 40)) @(posedge clk);
    ring_setup[r].enable <= 1'b1;
    reserve_words[r] = tail_offset[r] / 16;
    repeat (12) @(posedge clk);
  endtask

  task automatic refused_source(int unsigned r);
    for (int unsigned i = 0; i < records_per_ring[r]; i++) begin
      if (watchdog()) break;
      if (i % 12 == 5) refused_full_phase(r);
      else if (i % 12 == 9) refused_disabled_phase(r);
      else refused_active_step(r, i + 1 == records_per_ring[r]);
    end
    sources_done[r] = 1'b1;
  endtask

  // RING SETUP
  task automatic setup_rings();
    for (int r = 0; r < RINGS; r++) begin
      ring_setup[r].enable      <= 1'b1;
      ring_setup[r].base        <= ring_base[r][AXI_ADDR_W-1:12];
      ring_setup[r].size        <= 20'(ring_size[r] >> 12);
      ring_setup[r].tail        <= '0;
      ring_setup[r].irq_count   <= 16'(irq_count_setting[r]);
      ring_setup[r].irq_timeout <= irq_timeout_setting[r];
    end
    host_restart = 1'b1;
  endtask

  function automatic void reset_counts();
    for (int r = 0; r < RINGS; r++) begin
      sent_count[r]            = 0;
      published_count[r]       = 0;
      dropped_count[r]         = 0;
      host_records[r]          = 0;
      irq_pending_published[r] = 0;
      rebase[r]                = 1'b1;
    end
  endfunction

  // SCENARIOS
  function automatic void configure();
    case (test_name)
      "random": begin
        records_per_ring = '{60, 120};
        beats_max        = '{8, 40};
        record_gap_min   = '{300, 0};
        record_gap_max   = '{1500, 600};
        expect_no_drop   = 1'b1;
      end
      "overload": begin
        records_per_ring = '{60, 120};
        expect_drops     = 1'b1;
      end
      "ring_full": begin
        ring_size        = '{8192, 4096};
        host_hold_until  = '{60000, 60000};
        records_per_ring = '{80, 200};
        record_gap_max   = '{600, 300};
        expect_drops     = 1'b1;
      end
      "fifo_overflow": begin
        beats_min        = '{4, 60};
        beats_max        = '{16, 200};
        beat_gap_percent = '{0, 0};
        records_per_ring = '{30, 30};
        ring_size        = '{65536, 65536};
        aw_stall_from    = 5000;
        aw_stall_to      = 15000;
        expect_drops     = 1'b1;
      end
      "source_abort": begin
        abort_percent    = '{30, 30};
        records_per_ring = '{60, 120};
      end
      "burstless_abort": begin
        beats_min        = '{1, 1};
        beats_max        = '{1, 1};
        short_percent    = '{50, 50};
        aw_low_percent   = 0;
        w_low_percent    = 0;
        latency_max      = 40;
        b_stall_period   = 3000;
        b_stall_cycles   = 2500;
        record_gap_max   = '{30, 10};
        records_per_ring = '{200, 400};
        host_delay_max   = '{20, 20};
        expect_drops     = 1'b1;
      end
      "axi_error": begin
        latency_min      = 600;
        latency_max      = 768;
        aw_low_percent   = 0;
        w_low_percent    = 0;
        beats_min        = '{2, 16};
        beats_max        = '{8, 64};
        beat_gap_percent = '{0, 0};
        record_gap_max   = '{100, 20};
        records_per_ring = '{300, 600};
        ring_size        = '{65536, 65536};
        host_delay_max   = '{20, 20};
        error_bursts     = 2;
        error_after      = 2000;
        max_cycles       = 600000;
      end
      "throughput": begin
        full_rate        = 1'b1;
        records_per_ring = '{2, 2 * 16 * 4 * 16 / 16};
        ring_size        = '{262144, 65536};
        host_delay_max   = '{50, 50};
        expect_no_drop   = 1'b1;
        max_cycles       = 400000;
      end
      "stray_response": begin
        records_per_ring = '{40, 80};
        beats_max        = '{8, 40};
        record_gap_min   = '{200, 100};
        record_gap_max   = '{1200, 600};
        latency_max      = 200;
        stray_responses  = 2;
        stray_after      = 3000;
        halt_expected    = 1'b1;
      end
      "aw_cycle", "wlast_cycle", "before_wlast", "exokay", "bid", "presented_halt",
          "presented_error": begin
        records_per_ring = '{40, 80};
        beats_max        = '{8, 40};
        record_gap_min   = '{200, 100};
        record_gap_max   = '{1200, 600};
        latency_max      = 200;
        fault            = test_name;
        halt_expected    = test_name != "presented_error";
        if (test_name == "presented_error") error_bursts = 1;
      end
      "recovery_fault": begin
        latency_min      = 600;
        latency_max      = 768;
        aw_low_percent   = 0;
        w_low_percent    = 0;
        beats_min        = '{2, 16};
        beats_max        = '{8, 64};
        beat_gap_percent = '{0, 0};
        record_gap_max   = '{100, 20};
        records_per_ring = '{150, 300};
        ring_size        = '{65536, 65536};
        host_delay_max   = '{20, 20};
        error_bursts     = 1;
        error_after      = 2000;
        fault            = test_name;
        fault_after      = 0;
        halt_expected    = 1'b1;
        max_cycles       = 600000;
      end
      "irq_settings": begin
        records_per_ring    = '{6, 10};
        beats_max           = '{8, 40};
        record_gap_max      = '{300, 200};
        irq_count_setting   = '{1000, 1000};
        irq_timeout_setting = '{0, 0};
        irq_monitor         = 1'b0;
      end
      "refused_start": begin
        refused_test      = 1'b1;
        refused_percent   = 30;
        open_percent      = 25;
        after_end_percent = 25;
        records_per_ring  = '{40, 60};
        beats_max         = '{6, 40};
        record_gap_min    = '{300, 20};
        record_gap_max    = '{800, 300};
        ring_size         = '{16384, 8192};
        latency_max       = 300;
        host_delay_max    = '{100, 100};
        expect_drops      = 1'b1;
        max_cycles        = 800000;
      end
      "geometry_held", "geometry_early": begin
        ring_size        = '{262144, 65536};
        ring_base        = '{64'h1000_0000, 64'h2007_0000};
        records_per_ring = '{60, 30};
        beats_max        = '{8, 40};
        record_gap_max   = '{600, 200};
        latency_min      = 100;
        latency_max      = 400;
        max_cycles       = 600000;
        sequence_running = 1'b1;
      end
      "size_below_head": begin
        ring_size        = '{65536, 8192};
        ring_base        = '{64'h1000_0000, 64'h0000_0000_8000_1000};
        records_per_ring = '{8, 60};
        beats_max        = '{8, 40};
        record_gap_max   = '{300, 600};
        sequence_running = 1'b1;
      end
      "reset": begin
        records_per_ring = '{60, 120};
        beats_max        = '{8, 40};
        record_gap_max   = '{1500, 600};
        reset_at         = 15000;
      end
      default: begin
        $display("FAIL unknown test %s", test_name);
        $finish;
      end
    endcase
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    slave_seed = int'(seed * 7919 + 17);
    configure();
    if (error_bursts != 0 && fault != "presented_error") error_armed = 1'b1;

    rst_n    = 1'b0;
    in_reset = 1'b1;
    ctrl0    = '0;
    ctrl1    = '0;
    data0    = '0;
    data1    = '0;
    header0  = '0;
    header1  = '0;
    ring_setup = '0;
    host_tail  = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    in_reset = 1'b0;
    setup_rings();
    reset_counts();
    repeat (10) @(posedge clk);

    fork
      begin
        if (test_name == "irq_settings") irq_settings_sequence();
        else if (test_name == "size_below_head") size_below_head_sequence();
        else if (refused_test) refused_source(0);
        else if (full_rate) rate_source(0);
        else random_source(0);
      end
      begin
        if (test_name == "irq_settings");
        else if (test_name inside {"geometry_held", "geometry_early"})
          geometry_held_sequence(test_name == "geometry_early");
        else if (refused_test) refused_source(1);
        else if (full_rate) rate_source(1);
        else random_source(1);
      end
      begin
        if (reset_at != 0) begin
          while (cycle < reset_at) @(posedge clk);
          mid_traffic_reset();
        end
      end
    join_none

    // Run until the sources finish and every response and record has settled
    while (!(sources_done[0] && sources_done[1]) || (test_name == "irq_settings" && !irq_sequence_done)
           || sequence_running) begin
      @(posedge clk);
      if (cycle > max_cycles) break;
    end
    begin
      longint unsigned quiet = 0;
      while (quiet < 3000 && cycle <= max_cycles) begin
        @(posedge clk);
        if (awvalid || wvalid || bvalid || slave_outstanding != 0 || head[0] != tail_offset[0]
            || head[1] != tail_offset[1] || published_event != 0 || dropped_event != 0)
          quiet = 0;
        else quiet++;
      end
    end
    finish_test();
  end

  // INTERRUPT SETTINGS CHANGED WHILE RECORDS WAIT
  // A ring's settings reach the DMA in cycle w and its registered copy in
  // w+1, so a request that the new settings make due pulses in w+2. The
  // timer of a count runs from the published event of its first record.
  task automatic wait_settled();
    longint unsigned quiet = 0;
    while (quiet < 2000 && cycle <= max_cycles) begin
      @(posedge clk);
      if (awvalid || wvalid || bvalid || slave_outstanding != 0 || head[0] != tail_offset[0]
          || head[1] != tail_offset[1] || published_event != 0 || dropped_event != 0)
        quiet = 0;
      else quiet++;
    end
  endtask

  task automatic set_irq(int unsigned r, int unsigned count, int unsigned timeout,
                         output longint unsigned w);
    @(negedge clk);
    w = cycle + 1;
    @(posedge clk);
    ring_setup[r].irq_count   <= 16'(count);
    ring_setup[r].irq_timeout <= timeout;
    irq_count_setting[r]   = count;
    irq_timeout_setting[r] = timeout;
  endtask

  // The first pulse of ring r at or after cycle from must be in cycle expected
  task automatic expect_irq(int unsigned r, longint unsigned from, longint unsigned expected,
                            string what);
    longint unsigned seen = 0;
    while (cycle < expected + 50) @(posedge clk);
    foreach (irq_cycles[r][i]) begin
      if (irq_cycles[r][i] >= from) begin
        seen = irq_cycles[r][i];
        break;
      end
    end
    if (seen != expected)
      fail($sformatf("ring %0d %s: interrupt at %0d, expected %0d", r, what, seen, expected));
  endtask

  task automatic irq_settings_sequence();
    longint unsigned w;
    longint unsigned first;
    int unsigned     timeout;
    int unsigned     pending;

    // Records wait under a count of 1000 and no timeout
    fork
      random_source(0);
      random_source(1);
    join
    wait_settled();
    if (irq_cycles[0].size() != 0 || irq_cycles[1].size() != 0)
      fail("interrupt before the settings changed");
    if (irq_pending_published[0] == 0 || irq_pending_published[1] < 3)
      fail("too few records waiting");

    // Count lowered below the records waiting
    set_irq(1, 2, 0, w);
    expect_irq(1, w, w + 2, "count lowered");
    // Timeout set below the time the records have waited
    if (cycle < irq_first_publish[0] + 100) fail("records waited too briefly");
    set_irq(0, 1000, 100, w);
    expect_irq(0, w, w + 2, "timeout lowered");

    // A second batch waits under a count of 1000 and no timeout
    set_irq(0, 1000, 0, w);
    set_irq(1, 1000, 0, w);
    records_per_ring = '{4, 6};
    fork
      random_source(0);
      random_source(1);
    join
    wait_settled();

    // Timeout set beyond the time the records have waited counts from the first record
    first   = irq_first_publish[0];
    timeout = int'(cycle - first) + 600;
    set_irq(0, 1000, timeout, w);
    expect_irq(0, w, first + timeout + 1, "timeout raised");
    // Count raised above the records waiting, then written 0, which acts as 1
    pending = irq_pending_published[1];
    set_irq(1, pending + 5, 0, w);
    while (cycle < w + 1000) @(posedge clk);
    if (irq_cycles[1][$] >= w) fail("ring 1 interrupt after the count was raised");
    if (irq_pending_published[1] != pending) fail("ring 1 count changed without a record");
    set_irq(1, 0, 0, w);
    expect_irq(1, w, w + 2, "count written 0");
    irq_sequence_done = 1'b1;
  endtask

  // RING GEOMETRY CHANGED WHILE DISABLED
  // Cycles in which ring r has no burst on the bus and has published nothing
  task automatic wait_ring_quiet(int unsigned r, longint unsigned cycles);
    longint unsigned quiet = 0;
    while (quiet < cycles && cycle <= max_cycles) begin
      @(posedge clk);
      if (ring_outstanding[r] != 0 || published_event[r] || drain_publications[r] != 0
          || (!draining[r] && head[r] != tail_offset[r]))
        quiet = 0;
      else quiet++;
    end
  endtask

  // Restart ring r at a tail while it holds nothing
  task automatic restart_at(int unsigned r, longint unsigned tail);
    host_hold[r] = 1'b1;
    @(posedge clk);
    ring_setup[r].enable <= 1'b0;
    repeat (4) @(posedge clk);
    tail_offset[r] = tail;
    tail_write_value[r] = tail;
    tail_write[r] = 1'b1;
    repeat (4) @(posedge clk);
    ring_setup[r].enable <= 1'b1;
    repeat (6) @(posedge clk);
    if (head[r] != tail) fail($sformatf("ring %0d started at %h, expected %h", r, head[r], tail));
    host_hold[r] = 1'b0;
  endtask

  // Records of ring 1 wait in the FIFO behind a low AWREADY while the host
  // disables the ring and writes a new base, size and tail. They must finish
  // in the ring they were admitted to, the first of them across the old ring
  // end, and the next ring start must take the new geometry. With
  // enable_early the host sets enable again before the held records are
  // published, so the ring start waits for them.
  task automatic geometry_held_sequence(bit enable_early);
    localparam int unsigned R = 1;
    localparam longint unsigned NEW_BASE = 64'h3000_9000;
    localparam longint unsigned NEW_SIZE = 64'h2000;
    localparam longint unsigned NEW_TAIL = 64'h1E80;
    int unsigned     splits;
    longint unsigned old_end;

    // Records in the old ring, then shorter ones until head is at most 600
    // bytes before its end
    restart_at(R, 64'hE000);
    records_per_ring[R] = 6;
    random_source(R);
    wait_ring_quiet(R, 600);
    while (ring_size[R] - head[R] > 600 && cycle <= max_cycles) begin
      longint beats = (longint'(ring_size[R] - head[R]) - HEADER_BYTES - 500) / 16;
      if (beats < 1) beats = 1;
      if (beats > 40) beats = 40;
      send_record(R, make_record(R, int'(beats)), beat_gap_percent[R], 1);
      wait_ring_quiet(R, 600);
    end

    // Long records admitted behind a low AWREADY, with the host caught up
    aw_stall_from = cycle;
    aw_stall_to = '1;
    records_per_ring[R] = 4;
    beats_min[R] = 30;
    record_gap_max[R] = 20;
    random_source(R);
    wait_ring_quiet(R, 600);

    // Disable, then the new geometry in later accesses
    draining[R] = 1'b1;
    drain_tail[R] = tail_offset[R];
    old_end = tail_offset[R];
    @(posedge clk);
    ring_setup[R].enable <= 1'b0;
    repeat (4) @(posedge clk);
    ring_setup[R].base <= NEW_BASE[AXI_ADDR_W-1:12];
    repeat (2) @(posedge clk);
    ring_setup[R].size <= 20'(NEW_SIZE >> 12);
    repeat (2) @(posedge clk);
    tail_write_value[R] = NEW_TAIL;
    tail_write[R] = 1'b1;
    if (enable_early) begin
      repeat (2) @(posedge clk);
      ring_setup[R].enable <= 1'b1;
    end

    // The held records keep the ring from starting
    repeat (300) begin
      @(posedge clk);
      if (head[R] != old_end) fail($sformatf("ring %0d head moved with AWREADY low", R));
    end

    // Release the bus and let the held records finish in the old ring
    aw_stall_to = cycle;
    wait_ring_quiet(R, 2000);
    $display("note @%0d: ring %0d published %0d held records in the old ring, from %h to %h",
             cycle, R, drained_records[R], old_end, tail_offset[R]);
    if (drained_records[R] == 0) fail($sformatf("ring %0d held no record across the rewrite", R));
    if (tail_offset[R] >= old_end)
      fail($sformatf("ring %0d held records did not cross the old ring end", R));
    if (!enable_early) begin
      if (head[R] != tail_offset[R])
        fail($sformatf(
             "ring %0d head %h after the held records, expected %h", R, head[R], tail_offset[R]));
      @(posedge clk);
      ring_setup[R].enable <= 1'b1;
      repeat (6) @(posedge clk);
    end
    if (head[R] != NEW_TAIL)
      fail($sformatf("ring %0d started at %h, expected the new tail %h", R, head[R], NEW_TAIL));

    // Records in the new ring
    ring_base[R]        = NEW_BASE;
    ring_size[R]        = NEW_SIZE;
    tail_offset[R]      = NEW_TAIL;
    next_consume[R]     = cycle;
    draining[R]         = 1'b0;
    splits              = split_ring_end;
    records_per_ring[R] = 30;
    beats_min[R]        = 1;
    record_gap_max[R]   = 200;
    random_source(R);
    wait_ring_quiet(R, 2000);
    if (split_ring_end == splits) fail($sformatf("ring %0d no burst ended at the new ring end", R));
    sequence_running = 1'b0;
  endtask

  // Ring 0 starts at a tail of 0xC000 in 64 KB and publishes records, so
  // head lies above 0xA000. Disabled and idle, it takes a size of 0xA000,
  // below head, and a new tail, and must start at that tail.
  task automatic size_below_head_sequence();
    localparam int unsigned R = 0;
    localparam longint unsigned FIRST_TAIL = 64'hC000;
    localparam longint unsigned NEW_SIZE = 64'hA000;
    localparam longint unsigned NEW_TAIL = 64'h9C00;
    int unsigned splits;

    restart_at(R, FIRST_TAIL);
    random_source(R);
    wait_ring_quiet(R, 1000);
    if (head[R] < NEW_SIZE) fail($sformatf("ring %0d head %h not above the new size", R, head[R]));

    // Size below head while the ring is disabled and holds nothing
    host_hold[R] = 1'b1;
    @(posedge clk);
    ring_setup[R].enable <= 1'b0;
    repeat (4) @(posedge clk);
    ring_setup[R].size <= 20'(NEW_SIZE >> 12);
    repeat (20) @(posedge clk);
    ring_size[R] = NEW_SIZE;
    tail_offset[R] = NEW_TAIL;
    tail_write_value[R] = NEW_TAIL;
    tail_write[R] = 1'b1;
    repeat (4) @(posedge clk);
    ring_setup[R].enable <= 1'b1;
    repeat (6) @(posedge clk);
    if (head[R] != NEW_TAIL)
      fail($sformatf("ring %0d started at %h, expected the new tail %h", R, head[R], NEW_TAIL));
    host_hold[R] = 1'b0;

    // Records from the new tail, across the new ring end
    splits = split_ring_end;
    records_per_ring[R] = 20;
    random_source(R);
    wait_ring_quiet(R, 1000);
    if (split_ring_end == splits) fail($sformatf("ring %0d no burst ended at the new ring end", R));
    sequence_running = 1'b0;
  endtask

  // Reset in mid-traffic, then the host starts both rings again
  task automatic mid_traffic_reset();
    @(posedge clk);
    rst_n <= 1'b0;
    in_reset = 1'b1;
    ring_setup <= '0;
    repeat (7) begin
      @(posedge clk);
      if (awvalid || wvalid) fail("AXI valid high during reset");
    end
    rst_n <= 1'b1;
    in_reset = 1'b0;
    memory.delete();
    setup_rings();
    reset_counts();
    ->reset_release;
    @(posedge clk);
    if (awvalid || wvalid) fail("AXI valid high in the first cycle after reset");
    $display("note @%0d: reset released, counting restarts at serials %0d and %0d", cycle,
             next_serial[0], next_serial[1]);
  endtask

  task automatic finish_test();
    if (cycle > max_cycles) fail("watchdog: test did not settle");
    for (int r = 0; r < RINGS; r++) begin
      $display(
          "ring %0d: sent %0d published %0d (host read %0d) dropped %0d source aborts %0d irq %0d",
          r, sent_count[r], published_count[r], host_records[r], dropped_count[r],
          aborted_count[r], irq_seen[r]);
      if (published_count[r] != host_records[r])
        fail($sformatf("ring %0d publish events disagree with the host", r));
      if (sent_count[r] != published_count[r] + dropped_count[r])
        fail($sformatf(
             "ring %0d sent %0d != published %0d + dropped %0d",
             r,
             sent_count[r],
             published_count[r],
             dropped_count[r]
             ));
      if (expect_no_drop && dropped_count[r] != 0) fail($sformatf("ring %0d dropped records", r));
      if (published_count[r] == 0) fail($sformatf("ring %0d published nothing", r));
    end
    if (expect_drops && dropped_count[0] + dropped_count[1] == 0) fail("no record was dropped");
    if (reset_at != 0 && first_cycle_starts != 2)
      fail("records did not start in the first cycle after reset");
    if (test_name == "random" && (split_4k == 0 || split_ring_end == 0))
      fail("no 4 KB or ring-end split");
    if (abort_percent[0] != 0 && aborted_count[0] + aborted_count[1] == 0)
      fail("no source abort happened");
    if (aw_queue.size() != 0)
      fail($sformatf("%0d accepted bursts never sent their write data", aw_queue.size()));
    if (refused_test) begin
      for (int r = 0; r < RINGS; r++) begin
        $display("ring %0d: refused beats room %0d full %0d disabled %0d after end %0d", r,
                 refused_sent[r][REFUSED_ROOM], refused_sent[r][REFUSED_FULL],
                 refused_sent[r][REFUSED_DISABLED], refused_sent[r][REFUSED_AFTER_END]);
        $display(
            "ring %0d: refused beats open %0d in refused %0d, drops predicted %0d, idle checks %0d",
            r, refused_sent[r][REFUSED_OPEN], refused_sent[r][REFUSED_IN_REFUSED],
            drops_predicted[r], quiet_checks[r]);
        for (int k = 0; k < REFUSED_KINDS; k++) begin
          refused_kind_e kind = refused_kind_e'(k);
          if (refused_sent[r][k] == 0)
            fail($sformatf("ring %0d sent no refused beat of kind %s", r, kind.name()));
          if (refused_covered[r][k] != refused_sent[r][k])
            fail($sformatf(
                 "ring %0d: %0d of %0d refused beats of kind %s followed by a published header",
                 r,
                 refused_covered[r][k],
                 refused_sent[r][k],
                 kind.name()
                 ));
        end
        if (quiet_checks[r] == 0) fail($sformatf("ring %0d refused no beat while idle", r));
        if (drops_queued[r] != 0 || drop_arrivals[r].size() != 0)
          fail($sformatf("ring %0d predicted drops never pulsed", r));
        if (dropped_count[r] != drops_predicted[r])
          fail($sformatf(
               "ring %0d dropped %0d, predicted %0d", r, dropped_count[r], drops_predicted[r]));
      end
    end
    if (fault != "" && faults_injected == 0) fail($sformatf("fault %s never injected", fault));
    if (halt_expected) begin
      // Every error response comes before the halt, and the halt adds one event
      if (fault_cycle == 0) fail("no response broke AXI4");
      if (errors_injected != error_bursts)
        fail($sformatf("only %0d errors injected", errors_injected));
      if (stray_responses != 0 && strays_injected != stray_responses)
        fail($sformatf("only %0d responses without a burst injected", strays_injected));
      if (errors_seen != errors_injected + 1)
        fail($sformatf(
             "%0d error events for %0d error responses and one halt", errors_seen, errors_injected
             ));
      if (error_event_cycles.size() == 0 || error_event_cycles[$] != fault_cycle + 1)
        fail($sformatf("last error event not in the cycle after the halt at %0d", fault_cycle));
      if (start_drops_checked == 0) fail("no record started after the halt");
      if (drop_due[0].size() + drop_due[1].size() != 0) fail("drop pulses still due");
    end else if (error_bursts != 0 || stray_responses != 0) begin
      if (errors_injected != error_bursts)
        fail($sformatf("only %0d errors injected", errors_injected));
      if (strays_injected != stray_responses)
        fail($sformatf("only %0d responses without a burst injected", strays_injected));
      if (errors_seen != errors_injected + strays_injected)
        fail($sformatf(
             "%0d error events for %0d error responses and %0d without a burst",
             errors_seen,
             errors_injected,
             strays_injected
             ));
      if (published_after_error == 0) fail("nothing published after the error");
    end else if (errors_seen != 0) begin
      fail("unexpected error event");
    end
    if (presented_index >= 0) begin
      // The presented AW is taken after the error, and recovery issues nothing
      // new before its response
      if (!(presented_aw_cycle > presented_error_cycle && presented_b_cycle > presented_aw_cycle))
        fail($sformatf(
             "presented AW %0d: error %0d, AW %0d, response %0d",
             presented_index,
             presented_error_cycle,
             presented_aw_cycle,
             presented_b_cycle
             ));
      if (!halt_expected && !(next_aw_cycle > presented_b_cycle))
        fail($sformatf(
             "AW after the presented one at %0d, before its response at %0d",
             next_aw_cycle,
             presented_b_cycle
             ));
      if (halt_expected && next_aw_cycle != 0) fail("AW issued after the halt");
    end
    $display("bursts %0d, 4 KB splits %0d, ring-end splits %0d, most outstanding %0d", aw_index,
             split_4k, split_ring_end, max_outstanding);
    if (errors == 0) begin
      $display("PASS %s seed %0d at cycle %0d", test_name, seed, cycle);
      $finish;
    end else begin
      $display("FAIL %s seed %0d with %0d errors", test_name, seed, errors);
      $fatal(1);
    end
  endtask

endmodule
