// Host-side models, scenario players and scoreboard of the top-level testbench.
package kfs_tb_pkg;
  import kfs_pkg::*;
  import kfs_tb_regs_pkg::*;

  // REPORTING
  int unsigned error_count = 0;
  int unsigned error_print_limit = 40;

  function automatic void tb_error(string message);
    error_count++;
    if (error_count <= error_print_limit) $display("ERROR: %s", message);
    else if (error_count == error_print_limit + 1) $display("ERROR: further errors not printed");
  endfunction

  function automatic void tb_note(string message);
    $display("NOTE: %s", message);
  endfunction

  // RANDOM STREAM
  // Each model draws from its own xorshift stream, so thread scheduling never
  // changes the sequence a model sees.
  class kfs_tb_random;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'h1;
      void'(next());
      void'(next());
    endfunction

    function bit [31:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32];
    endfunction

    function bit chance(int unsigned percent);
      return (next() % 100) < percent;
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return next() % limit;
    endfunction
  endclass

  // STRING HELPERS
  function automatic string trim(string text);
    int first = 0;
    int last = text.len() - 1;
    while (first <= last && (text[first] == " " || text[first] == "\t" || text[first] == "\n"
                             || text[first] == "\r"))
    first++;
    while (last >= first && (text[last] == " " || text[last] == "\t" || text[last] == "\n"
                             || text[last] == "\r"))
    last--;
    if (last < first) return "";
    return text.substr(first, last);
  endfunction

  // Splits on blanks
  function automatic void split_words(string text, ref string words[$]);
    string word = "";
    words.delete();
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == " " || text[i] == "\t" || text[i] == "\n" || text[i] == "\r") begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, text.substr(i, i)};
      end
    end
    if (word.len() > 0) words.push_back(word);
  endfunction

  function automatic bit parse_number(string text, output longint value);
    string body;
    value = 0;
    text  = trim(text);
    if (text.len() == 0) return 0;
    if (text.len() > 2 && text[0] == "0" && (text[1] == "x" || text[1] == "X")) begin
      body = text.substr(2, text.len() - 1);
      return $sscanf(body, "%h", value) == 1;
    end
    if (text[0] == "-") begin
      body = text.substr(1, text.len() - 1);
      if ($sscanf(body, "%d", value) != 1) return 0;
      value = -value;
      return 1;
    end
    return $sscanf(text, "%d", value) == 1;
  endfunction

  function automatic bit parse_hex(string text, output logic [127:0] value);
    value = '0;
    return $sscanf(text, "%h", value) == 1;
  endfunction

  function automatic bit file_exists(string path);
    int fd = $fopen(path, "r");
    if (fd == 0) return 0;
    $fclose(fd);
    return 1;
  endfunction

  // CASE SETTINGS
  class kfs_tb_config;
    string values[string];

    function bit load(string path);
      int fd;
      string line;
      int equals;
      fd = $fopen(path, "r");
      if (fd == 0) return 0;
      while ($fgets(
          line, fd
      ) > 0) begin
        line = trim(line);
        if (line.len() == 0 || line[0] == "#") continue;
        equals = -1;
        for (int i = 0; i < line.len(); i++)
        if (line[i] == "=") begin
          equals = i;
          break;
        end
        if (equals <= 0) begin
          tb_error($sformatf("%s: line without key=value: %s", path, line));
          continue;
        end
        values[trim(line.substr(0, equals-1))] = trim(line.substr(equals + 1, line.len() - 1));
      end
      $fclose(fd);
      return 1;
    endfunction

    function bit has(string key);
      return values.exists(key);
    endfunction

    function string get_string(string key, string default_value);
      if (!values.exists(key)) return default_value;
      return values[key];
    endfunction

    function longint get_int(string key, longint default_value);
      longint value;
      if (!values.exists(key)) return default_value;
      if (!parse_number(values[key], value)) begin
        tb_error($sformatf("tb.cfg: %s=%s is not a number", key, values[key]));
        return default_value;
      end
      return value;
    endfunction

    function longint require_int(string key);
      if (!values.exists(key)) begin
        tb_error($sformatf("tb.cfg: %s missing", key));
        return 0;
      end
      return get_int(key, 0);
    endfunction
  endclass

  // APB HOST
  // Every access starts on a falling edge of clk and returns on one, so a
  // caller can start the next access in the same cycle.
  class kfs_apb_host;
    virtual kfs_apb_if vif;
    bit busy = 0;
    int unsigned ready_timeout = 4096;
    longint completions = 0;
    longint scenario_completions = 0;
    int unsigned last_wait = 0;  // access cycles with PREADY low in the last transfer
    logic [3:0] write_strobe = 4'hF;  // PSTRB of the next write, all ones unless a case asks

    function new(virtual kfs_apb_if apb_vif);
      vif = apb_vif;
    endfunction

    task idle();
      vif.psel    = 0;
      vif.penable = 0;
      vif.pwrite  = 0;
      vif.paddr   = '0;
      vif.pwdata  = '0;
      vif.pstrb   = '0;
      vif.pprot   = '0;
    endtask

    task acquire();
      while (busy) @(negedge vif.clk);
      busy = 1;
    endtask

    task release_bus();
      busy = 0;
    endtask

    // Caller holds the bus and is on a falling edge
    task transfer(input bit write, input logic [APB_ADDR_W-1:0] address,
                  input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                  output bit slverr, output bit timed_out);
      int unsigned waited = 0;
      timed_out   = 0;
      rdata       = '0;
      slverr      = 0;

      // Setup phase
      vif.psel    = 1;
      vif.penable = 0;
      vif.pwrite  = write;
      vif.paddr   = address;
      vif.pwdata  = write ? wdata : '0;
      vif.pstrb   = write ? write_strobe : 4'h0;
      vif.pprot   = 3'b000;

      // Access phase
      @(negedge vif.clk);
      vif.penable = 1;
      forever begin
        @(posedge vif.sample);
        if (vif.pready === 1'b1) break;
        waited++;
        if (waited >= ready_timeout) begin
          timed_out = 1;
          break;
        end
        @(negedge vif.clk);
      end
      last_wait = waited;
      rdata = vif.prdata;
      slverr = vif.pslverr;
      if (!timed_out && $isunknown({vif.pslverr, write ? 32'h0 : vif.prdata}))
        tb_error($sformatf(
                 "APB %s 0x%04h completed with unknown PRDATA or PSLVERR",
                 write ? "write" : "read",
                 address
                 ));
      @(negedge vif.clk);
      idle();
      completions++;
    endtask

    task write(input logic [APB_ADDR_W-1:0] address, input logic [APB_DATA_W-1:0] data,
               output bit slverr);
      logic [APB_DATA_W-1:0] unused;
      bit timed_out;
      acquire();
      transfer(1, address, data, unused, slverr, timed_out);
      release_bus();
      if (timed_out) tb_error($sformatf("APB write 0x%04h: PREADY never rose", address));
    endtask

    task read(input logic [APB_ADDR_W-1:0] address, output logic [APB_DATA_W-1:0] data,
              output bit slverr);
      bit timed_out;
      acquire();
      transfer(0, address, '0, data, slverr, timed_out);
      release_bus();
      if (timed_out) tb_error($sformatf("APB read 0x%04h: PREADY never rose", address));
    endtask
  endclass

  // AXI4 MEMORY SLAVE
  typedef struct {
    logic [AXI_ADDR_W-1:0] address;
    logic [7:0]            length;
    logic [AXI_ID_W-1:0]   id;
  } kfs_axi_burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
  } kfs_axi_beat_t;

  typedef struct {
    longint                due;
    logic [AXI_ID_W-1:0]   id;
    logic [1:0]            resp;
    logic [AXI_ADDR_W-1:0] address;  // burst answered
    logic [7:0]            length;
  } kfs_axi_response_t;

  typedef enum int {
    FAULT_IDLE,   // no fault asked for
    FAULT_DRAIN,  // AWREADY low until every accepted burst has its response
    FAULT_GAP,    // seeded wait after the last response
    FAULT_AW,     // one AW taken for the burst the fault meets
    FAULT_ACT,    // the fault's own sequence
    FAULT_SHOWN   // the fault's response presented, waiting for BREADY
  } kfs_fault_phase_t;

  class kfs_axi_slave;
    virtual kfs_axi_if vif;
    kfs_tb_random rng;
    int unsigned ready_low_percent = 40;
    int unsigned max_latency = 768;
    int unsigned min_latency = 0;
    bit stalled = 0;  // AWREADY and WREADY held low, set by the testbench top
    longint error_bursts[$];
    longint window_base[$];  // address windows the block may write
    longint window_size[$];

    logic [AXI_DATA_W-1:0] memory[longint unsigned];  // one entry per 16-byte line
    longint line_answered[longint unsigned];  // cycle of the OKAY B handshake of each line
    kfs_axi_burst_t bursts[$];
    kfs_axi_beat_t beats[$];
    kfs_axi_response_t responses[$];
    longint burst_count = 0;
    longint beat_count = 0;
    longint error_count_sent = 0;
    longint response_count = 0;
    int unsigned outstanding = 0;
    int unsigned outstanding_peak = 0;
    longint last_due = 0;
    longint cycle = 0;

    // Previous sample, for the stability checks
    bit aw_stalled = 0;
    kfs_axi_burst_t aw_held;
    bit w_stalled = 0;
    kfs_axi_beat_t w_held;
    bit b_presented = 0;
    bit reset_just_released = 1;

    // Response with no burst behind it, offered from the cycle rst_n rises to the
    // first cycle after the internal reset releases
    bit reset_offer = 0;
    longint reset_offers = 0;

    // Faults that break AXI4, one at a time from each requested cycle: AWREADY is
    // held low until every accepted burst has its response, a seeded 16 to 47
    // cycles pass, and then the fault's own sequence runs. Outside that sequence
    // the slave keeps the AXI4 rules, also after the fault.
    longint fault_at[$];  // slave cycle of each request
    string fault_kind[$];
    longint fault_latest[$];  // slave cycle by which the model expects it, -1 for none
    int unsigned fault_next = 0;
    kfs_fault_phase_t fault_phase = FAULT_IDLE;
    int fault_wait = 0;
    longint fault_burst = -1;  // accepted index of the burst the fault meets
    int unsigned fault_beats = 0;  // beats taken before a response before WLAST
    bit fault_own_b = 0;  // the presented response is the fault's own
    bit fault_early = 0;  // that response is the burst's own, given too early
    bit fault_in_queue = 0;  // the next queued response carries EXOKAY or a BID
    bit fault_error_given = 0;  // the SLVERR before an EXOKAY has been taken
    logic [1:0] stray_resp;
    int unsigned stray_resp_base;  // seeded, each later stray takes the next BRESP
    int unsigned strays_begun = 0;
    longint faults_given = 0;
    longint fault_cycles[$];  // cycle of each fault handshake
    longint faults_with_aw = 0;
    longint accepted_count = 0;  // AW handshakes, so the index of the next burst
    bit answered[longint];  // bursts whose own response was the fault

    // The first fault halts the block until reset. From the cycle after it no new
    // AW may be presented and no response counts.
    bit halted = 0;
    longint halt_cycle = -1;
    longint error_responses = 0;  // legal SLVERR and DECERR before a halt, and each halt
    longint event_due[$];  // cycle of the error event each of them must give
    longint late_faults = 0;
    int unsigned fault_stall = 0;  // cycles of AWREADY and WREADY low after each fault
    int unsigned stall_left = 0;

    function new(virtual kfs_axi_if axi_vif, bit [63:0] seed);
      vif = axi_vif;
      rng = new(seed);
    endfunction

    function void clear();
      bursts.delete();
      beats.delete();
      responses.delete();
      outstanding = 0;
      last_due = 0;
      aw_stalled = 0;
      w_stalled = 0;
      b_presented = 0;
      // bursts still queued are abandoned, so the accepted and retired counts meet again
      answered.delete();
      accepted_count = burst_count;
      if (fault_phase != FAULT_IDLE) begin
        tb_error($sformatf(
                 "AXI fault %s asked for in slave cycle %0d still open at reset",
                 fault_kind[fault_next],
                 fault_at[fault_next]
                 ));
        fault_next++;
      end
      fault_phase = FAULT_IDLE;
      fault_own_b = 0;
      fault_in_queue = 0;
      fault_error_given = 0;
      halted = 0;
      stall_left = 0;
      event_due.delete();
      line_answered.delete();
    endfunction

    // A ring start adds its geometry, and earlier ones stay, so records that
    // finish at an old base and size are still inside a window
    function void add_window(longint base, longint size);
      foreach (window_base[i]) if (window_base[i] == base && window_size[i] == size) return;
      window_base.push_back(base);
      window_size.push_back(size);
    endfunction

    function bit in_window(longint address, longint bytes);
      for (int i = 0; i < window_base.size(); i++)
      if (address >= window_base[i] && address + bytes <= window_base[i] + window_size[i]) return 1;
      return 0;
    endfunction

    function bit is_error_burst(longint index);
      foreach (error_bursts[i]) if (error_bursts[i] == index) return 1;
      return 0;
    endfunction

    function void check_address(kfs_axi_burst_t burst);
      longint bytes = (longint'(burst.length) + 1) * 16;
      if (burst.address[3:0] != 0)
        tb_error($sformatf("AXI AWADDR 0x%0h not aligned to 16 bytes", burst.address));
      if (burst.length > AXI_BURST_MAX - 1)
        tb_error($sformatf("AXI AWLEN %0d above %0d beats", burst.length, AXI_BURST_MAX));
      if ((burst.address & 64'hFFF) + bytes > 4096)
        tb_error($sformatf(
                 "AXI burst 0x%0h len %0d crosses a 4 KB boundary", burst.address, burst.length));
      if (!in_window(burst.address, bytes))
        tb_error($sformatf(
                 "AXI burst 0x%0h len %0d outside every ring started", burst.address, burst.length
                 ));
    endfunction

    function int unsigned owed_beats();
      int unsigned total = 0;
      foreach (bursts[i]) total += int'(bursts[i].length) + 1;
      return total;
    endfunction

    // Pairs address and data once a whole burst is here
    function void retire_bursts();
      while (bursts.size() > 0 && beats.size() > bursts[0].length) begin
        kfs_axi_burst_t burst = bursts.pop_front();
        bit error_burst = is_error_burst(burst_count);
        kfs_axi_response_t response;
        for (int i = 0; i <= burst.length; i++) begin
          kfs_axi_beat_t beat = beats.pop_front();
          if (beat.last !== (i == burst.length))
            tb_error($sformatf(
                     "AXI WLAST %0b on beat %0d of a %0d-beat burst at 0x%0h",
                     beat.last,
                     i,
                     burst.length + 1,
                     burst.address
                     ));
          if (!error_burst) memory[(burst.address>>4)+i] = beat.data;
        end
        if (answered.exists(burst_count)) begin
          answered.delete(burst_count);
          burst_count++;
          continue;
        end
        response.due = cycle + 1 + longint'(min_latency) + rng.below(max_latency - min_latency + 1);
        if (response.due <= last_due) response.due = last_due + 1;
        last_due = response.due;
        response.id = burst.id;
        response.resp = error_burst ? 2'b10 : 2'b00;
        response.address = burst.address;
        response.length = burst.length;
        if (error_burst) begin
          error_count_sent++;
          tb_note($sformatf(
                  "AXI slave answers SLVERR to burst %0d at 0x%0h", burst_count, burst.address));
        end
        responses.push_back(response);
        burst_count++;
      end
    endfunction

    function bit kind_is(string name);
      return fault_phase != FAULT_IDLE && fault_kind[fault_next] == name;
    endfunction

    function void show_fault(logic [1:0] resp, bit early);
      b_presented = 1;
      fault_own_b = 1;
      fault_early = early;
      fault_phase = FAULT_SHOWN;
      vif.bvalid  = 1;
      vif.bid     = '0;
      vif.bresp   = resp;
    endfunction

    // Ready and response overrides of the fault sequence, after the random draw
    function void drive_fault();
      string kind;
      // an error response followed by a fault needs bursts on the bus, so it skips the drain
      if (fault_phase == FAULT_IDLE && fault_next < fault_at.size()
          && fault_at[fault_next] <= cycle)
        fault_phase = fault_kind[fault_next] == "slverr_exokay" ? FAULT_ACT : FAULT_DRAIN;
      if (fault_phase == FAULT_IDLE) return;
      kind = fault_kind[fault_next];
      if (fault_phase == FAULT_DRAIN) begin
        vif.awready = 0;
        if (!b_presented && outstanding == 0 && bursts.size() == 0 && responses.size() == 0) begin
          fault_wait  = 16 + int'(rng.below(32));
          fault_phase = FAULT_GAP;
        end
        return;
      end
      if (fault_phase == FAULT_GAP) begin
        vif.awready = 0;
        if (fault_wait > 0) begin
          fault_wait--;
          return;
        end
        fault_phase = kind inside {"wlast_cycle", "before_wlast", "duplicate_busy"} ?
            FAULT_AW : FAULT_ACT;
        fault_burst = accepted_count;
      end
      if (fault_phase == FAULT_AW) return;  // one AW at the drawn ready, then FAULT_ACT
      if (fault_phase != FAULT_ACT || b_presented) begin
        if (fault_phase == FAULT_SHOWN || kind inside {"wlast_cycle", "before_wlast",
                                                        "duplicate_busy", "aw_cycle"})
          vif.awready = 0;
        return;
      end

      case (kind)
        "stray", "duplicate_idle", "stray_aw": begin
          vif.awready = kind == "stray_aw";
          if (kind == "duplicate_idle") begin
            show_fault(2'b00, 0);
          end else begin
            if (strays_begun == 0) stray_resp_base = rng.below(4);
            stray_resp = 2'((stray_resp_base + strays_begun) % 4);
            strays_begun++;
            show_fault(stray_resp, 0);
          end
        end
        "aw_cycle": begin
          // AWVALID comes from the block's flops, so it is settled at the falling edge
          vif.awready = vif.awvalid === 1'b1;
          if (vif.awvalid === 1'b1) show_fault(2'b00, 1);
        end
        "wlast_cycle": begin
          vif.awready = 0;
          if (bursts.size() > 0 && beats.size() == int'(bursts[0].length)) begin
            vif.wready = vif.wvalid === 1'b1;
            if (vif.wvalid === 1'b1) show_fault(2'b00, 1);
          end
        end
        "before_wlast": begin
          vif.awready = 0;
          if (beats.size() >= fault_beats) begin
            vif.wready = 0;
            show_fault(2'b00, 1);
          end
        end
        "duplicate_busy": begin
          vif.awready = 0;
          vif.wready  = 0;
          show_fault(2'b00, 0);
        end
        default: ;  // exokay and bid mark the next queued response
      endcase
    endfunction

    task run();
      vif.awready = 0;
      vif.wready  = 0;
      vif.bvalid  = 0;
      vif.bid     = '0;
      vif.bresp   = '0;
      forever begin
        @(negedge vif.clk);
        cycle++;

        // Drive
        if (vif.rst_n !== 1'b1) begin
          clear();
          vif.awready = 0;
          vif.wready  = 0;
          vif.bvalid  = 0;
        end else begin
          vif.awready = !rng.chance(ready_low_percent) && !stalled;
          vif.wready  = !rng.chance(ready_low_percent) && !stalled;
          if (stall_left > 0) begin
            // a presented AW must wait, and the data of accepted bursts with it
            vif.awready = 0;
            vif.wready  = 0;
            stall_left--;
          end
          drive_fault();
          if (b_presented) begin
            // held until taken
          end else if (responses.size() > 0 && responses[0].due <= cycle) begin
            b_presented = 1;
            vif.bvalid  = 1;
            vif.bid     = responses[0].id;
            vif.bresp   = responses[0].resp;
            if (fault_phase == FAULT_ACT) begin
              // the first response after the gap carries the fault
              fault_in_queue = 1;
              fault_phase = FAULT_SHOWN;
              if (fault_kind[fault_next] == "bid")
                vif.bid = AXI_ID_W'(1 + rng.below((1 << AXI_ID_W) - 1));
              else if (fault_kind[fault_next] == "slverr_exokay" && !fault_error_given)
                vif.bresp = 2'b10;
              else vif.bresp = 2'b01;
            end
          end else begin
            vif.bvalid = reset_offer;
            vif.bresp  = 2'b00;
          end
        end

        // Sample
        @(posedge vif.sample);
        sample_cycle();
      end
    endtask

    function void sample_cycle();
      kfs_axi_burst_t aw;
      kfs_axi_beat_t  w;

      if (reset_offer && vif.rst_n === 1'b1 && vif.bready !== 1'b0)
        tb_error($sformatf(
                 "AXI BREADY %b with a response offered %s",
                 vif.bready,
                 vif.rst_sync_n === 1'b1 ? "in the first cycle after reset" :
                           "during the internal reset"
                 ));
      if (reset_offer && vif.rst_n === 1'b1 && vif.rst_sync_n === 1'b1) begin
        reset_offer = 0;
        reset_offers++;
      end
      if (vif.rst_n !== 1'b1 || vif.rst_sync_n !== 1'b1) begin
        if (vif.awvalid !== 1'b0 || vif.wvalid !== 1'b0)
          tb_error($sformatf("AXI AWVALID %b WVALID %b during reset", vif.awvalid, vif.wvalid));
        aw_stalled = 0;
        w_stalled = 0;
        reset_just_released = 1;
        return;
      end
      if ($isunknown({vif.awvalid, vif.wvalid, vif.bready, vif.arvalid}))
        tb_error("AXI valid or ready unknown out of reset");
      if (vif.arvalid === 1'b1) tb_error("AXI ARVALID asserted");

      // Write address channel
      aw.address = vif.awaddr;
      aw.length  = vif.awlen;
      aw.id      = vif.awid;
      if (aw_stalled && (vif.awvalid !== 1'b1 || aw != aw_held))
        tb_error("AXI AW channel changed before AWREADY");
      // a burst taken in the cycle of the protocol error may still be presented in the next
      if (halted && cycle > halt_cycle + 1 && vif.awvalid === 1'b1 && !aw_stalled)
        tb_error($sformatf(
                 "AXI AWVALID raised in slave cycle %0d, after the protocol error of cycle %0d",
                 cycle,
                 halt_cycle
                 ));
      if (vif.awvalid === 1'b1 && vif.awready) begin
        if (vif.awsize !== 3'd4) tb_error($sformatf("AXI AWSIZE %0d, not 16 bytes", vif.awsize));
        if (vif.awburst !== 2'b01) tb_error($sformatf("AXI AWBURST %0b, not INCR", vif.awburst));
        if (vif.awlock !== 1'b0) tb_error("AXI AWLOCK set");
        if (vif.awcache !== 4'b0010 || vif.awprot !== 3'b010)
          tb_error($sformatf("AXI AWCACHE %b AWPROT %b, not 0010 and 010", vif.awcache, vif.awprot
                   ));
        check_address(aw);
        bursts.push_back(aw);
        if (fault_phase == FAULT_AW) begin
          fault_burst = accepted_count;
          fault_beats = rng.below(int'(aw.length) + 1);
          fault_phase = FAULT_ACT;
        end
        accepted_count++;
        outstanding++;
        if (outstanding > outstanding_peak) outstanding_peak = outstanding;
        if (outstanding > AXI_OUTSTANDING_MAX)
          tb_error($sformatf("AXI %0d bursts outstanding", outstanding));
      end
      aw_stalled = vif.awvalid === 1'b1 && !vif.awready;
      aw_held    = aw;

      // Write data channel
      w.data = vif.wdata;
      w.last = vif.wlast;
      if (w_stalled && (vif.wvalid !== 1'b1 || w != w_held))
        tb_error("AXI W channel changed before WREADY");
      if (vif.wvalid === 1'b1 && vif.wready) begin
        if (vif.wstrb !== '1) tb_error($sformatf("AXI WSTRB 0x%0h, not all ones", vif.wstrb));
        if ($isunknown(vif.wdata)) tb_error("AXI WDATA unknown");
        if (beats.size() >= owed_beats())
          tb_error("AXI write data beat before its burst's AW handshake");
        beats.push_back(w);
        beat_count++;
      end
      w_stalled = vif.wvalid === 1'b1 && !vif.wready;
      w_held    = w;

      // Write response channel
      // BREADY may rise one cycle after the internal reset releases
      if (vif.bready !== 1'b1 && !reset_just_released)
        tb_error($sformatf("AXI BREADY %b out of reset, slave cycle %0d", vif.bready, cycle));
      reset_just_released = 0;
      if (b_presented && vif.bready === 1'b1 && fault_own_b) begin
        b_presented = 0;
        fault_own_b = 0;
        if (fault_early) begin
          answered[fault_burst] = 1;
          outstanding--;
        end
        check_fault_cycle();
        fault_given();
      end else if (b_presented && vif.bready === 1'b1) begin
        if (fault_in_queue && fault_kind[fault_next] == "slverr_exokay" && !fault_error_given) begin
          // a legal SLVERR, and the next response breaks the protocol during its recovery
          tb_note($sformatf("AXI slave answers SLVERR before a fault in slave cycle %0d", cycle));
          fault_in_queue = 0;
          fault_error_given = 1;
          fault_phase = FAULT_ACT;
          error_responses++;
          event_due.push_back(cycle + 1);
          if (outstanding < 2)
            tb_error($sformatf(
                     "AXI SLVERR in slave cycle %0d leaves no burst waiting for the fault", cycle));
        end else if (fault_in_queue) begin
          fault_in_queue = 0;
          fault_error_given = 0;
          fault_given();
        end else if (responses[0].resp[1] && !halted) begin
          error_responses++;
          event_due.push_back(cycle + 1);
        end else if (responses[0].resp == 2'b00 && !halted) begin
          for (int i = 0; i <= responses[0].length; i++)
          line_answered[(responses[0].address>>4)+i] = cycle;
        end
        void'(responses.pop_front());
        b_presented = 0;
        outstanding--;
        response_count++;
      end

      retire_bursts();
    endfunction

    // The response of a fault against the handshakes of its own cycle
    function void check_fault_cycle();
      string kind = fault_kind[fault_next];
      bit aw_now = vif.awvalid === 1'b1 && vif.awready;
      bit wlast_now = vif.wvalid === 1'b1 && vif.wready && vif.wlast === 1'b1;
      if (aw_now) faults_with_aw++;
      if (kind == "aw_cycle" && !aw_now)
        tb_error($sformatf("AXI fault aw_cycle: no AW handshake in slave cycle %0d", cycle));
      if (kind == "wlast_cycle" && !wlast_now)
        tb_error($sformatf("AXI fault wlast_cycle: no WLAST handshake in slave cycle %0d", cycle));
      if (kind inside {"before_wlast", "duplicate_busy"} && (aw_now || vif.wvalid === 1'b1
                                                             && vif.wready))
        tb_error($sformatf("AXI fault %s meets an AW or W handshake in slave cycle %0d", kind, cycle
                 ));
    endfunction

    function void fault_given();
      tb_note($sformatf(
              "AXI slave gives fault %s (BRESP 0x%0h, BID 0x%0h) in slave cycle %0d%s, %0d bursts and %0d beats owed, AWVALID %b",
              fault_kind[fault_next],
              vif.bresp,
              vif.bid,
              cycle,
              halted ? ", block already halted" : "",
              bursts.size(),
              owed_beats() - beats.size(),
              vif.awvalid
              ));
      if (fault_latest[fault_next] >= 0 && cycle > fault_latest[fault_next]) begin
        late_faults++;
        tb_error($sformatf(
                 "AXI fault %s given in slave cycle %0d, the model expects it by cycle %0d",
                 fault_kind[fault_next],
                 cycle,
                 fault_latest[fault_next]
                 ));
      end
      fault_cycles.push_back(cycle);
      faults_given++;
      fault_next++;
      fault_phase = FAULT_IDLE;
      stall_left  = fault_stall;
      if (!halted) begin
        halted = 1;
        halt_cycle = cycle;
        error_responses++;
        event_due.push_back(cycle + 1);
      end
    endfunction

    // Every accepted burst has all its beats, and no beat is left over
    function void check_bursts_complete(string when);
      if (bursts.size() != 0 || beats.size() != 0)
        tb_error($sformatf(
                 "AXI %s: %0d accepted bursts without all their data, %0d beats waiting",
                 when,
                 bursts.size(),
                 beats.size()
                 ));
    endfunction

    function bit line_exists(longint unsigned address);
      return memory.exists(address >> 4);
    endfunction

    function logic [AXI_DATA_W-1:0] read_line(longint unsigned address);
      if (!memory.exists(address >> 4)) return 'x;
      return memory[address>>4];
    endfunction

    function void forget_line(longint unsigned address);
      if (memory.exists(address >> 4)) memory.delete(address >> 4);
      if (line_answered.exists(address >> 4)) line_answered.delete(address >> 4);
    endfunction

    // Slave cycle of the OKAY handshake that answered a line, -1 for none
    function longint answered_cycle(longint unsigned address);
      return line_answered.exists(address >> 4) ? line_answered[address>>4] : -1;
    endfunction
  endclass

  // EXPECTED RECORDS
  class kfs_expected_record;
    longint                       spectrum;
    int unsigned                  length;
    bit                           must;
    int unsigned                  index;
    int unsigned                  seen          = 0;
    logic        [AXI_DATA_W-1:0] lines    [$];
  endclass

  typedef struct {
    string       name;
    int unsigned word;
    int unsigned lsb;
    int unsigned width;
  } kfs_header_field_t;

  // SCOREBOARD
  class kfs_scoreboard;
    kfs_expected_record expected[RINGS][$];
    int unsigned by_spectrum[RINGS][longint][$];
    int last_index[RINGS];
    longint published[RINGS];
    longint matched[RINGS];
    longint header_drops[RINGS];
    int unsigned mismatch_print_limit = 8;
    int record_log_fd = 0;  // header times of published records

    // Header fields compared by name
    kfs_header_field_t fields[$];

    function new();
      add_field("record_type", 0, 0, 8);
      add_field("version", 0, 8, 8);
      add_field("magic", 0, 16, 16);
      add_field("length", 1, 0, 32);
      add_field("first_spectrum_lo", 2, 0, 32);
      add_field("first_spectrum_hi", 3, 0, 16);
      add_field("flags", 3, 16, 16);
      add_field("pps_count", 4, 0, 32);
      add_field("sample_offset", 5, 0, 32);
      add_field("config_count", 6, 0, 16);
      add_field("format", 6, 16, 16);
      add_field("drop_count", 7, 0, 32);
      add_field("overflow_spectra", 8, 0, 32);
      add_field("saturation_count", 9, 0, 32);
      add_field("flagged_blocks", 10, 0, 32);
      add_field("blanked_blocks", 11, 0, 32);
      add_field("spectra", 12, 0, 32);
      add_field("masked_channels", 13, 0, 32);
      add_field("reserved_14", 14, 0, 32);
      add_field("reserved_15", 15, 0, 32);
      for (int b = 0; b < CHANNEL_BLOCKS; b++) begin
        add_field($sformatf("block_%0d_diode_on_spectra", b), 16 + b, 0, 17);
        add_field($sformatf("block_%0d_blanked_blocks", b), 16 + b, 17, 15);
      end
      for (int r = 0; r < RINGS; r++) begin
        last_index[r]   = -1;
        published[r]    = 0;
        matched[r]      = 0;
        header_drops[r] = 0;
      end
    endfunction

    function void add_field(string name, int unsigned word, int unsigned lsb, int unsigned width);
      kfs_header_field_t field;
      field.name  = name;
      field.word  = word;
      field.lsb   = lsb;
      field.width = width;
      fields.push_back(field);
    endfunction

    static function logic [31:0] header_word(logic [AXI_DATA_W-1:0] lines[$], int unsigned word);
      if (word / 4 >= lines.size()) return 'x;
      return lines[word/4][(word%4)*32+:32];
    endfunction

    static function longint field_value(logic [AXI_DATA_W-1:0] header[8], kfs_header_field_t field);
      logic [31:0] word = header[field.word/4][(field.word%4)*32+:32];
      return longint'((64'(word) >> field.lsb) & ((64'h1 << field.width) - 1));
    endfunction

    function bit load(int unsigned ring, string path);
      int fd;
      string line;
      string words[$];
      kfs_expected_record record;
      logic [127:0] value;
      longint number;
      fd = $fopen(path, "r");
      if (fd == 0) return 0;
      record = null;
      while ($fgets(
          line, fd
      ) > 0) begin
        split_words(line, words);
        if (words.size() == 0) continue;
        if (words[0] == "R") begin
          if (record != null) finish_record(ring, record, path);
          record = new();
          if (words.size() != 4 || !parse_hex(
                  words[1], value
              ) || !parse_number(
                  words[2], number
              ) || !(words[3] == "must" || words[3] == "may")) begin
            tb_error($sformatf("%s: bad record line: %s", path, trim(line)));
            record = null;
            continue;
          end
          record.spectrum = longint'(value[47:0]);
          record.length   = 32'(number);
          record.must     = words[3] == "must";
        end else begin
          if (record == null || words.size() != 1 || !parse_hex(words[0], value)) begin
            tb_error($sformatf("%s: unexpected line: %s", path, trim(line)));
            continue;
          end
          record.lines.push_back(value);
        end
      end
      if (record != null) finish_record(ring, record, path);
      $fclose(fd);
      return 1;
    endfunction

    function void finish_record(int unsigned ring, kfs_expected_record record, string path);
      int unsigned lines_needed = (record.length + 15) / 16;
      if (record.lines.size() != lines_needed) begin
        tb_error($sformatf(
                 "%s: record 0x%0h has %0d lines for %0d bytes",
                 path,
                 record.spectrum,
                 record.lines.size(),
                 record.length
                 ));
        return;
      end
      record.index = expected[ring].size();
      expected[ring].push_back(record);
      by_spectrum[ring][record.spectrum].push_back(record.index);
    endfunction

    // A reset abandons the run, so the replay may publish every record again
    function void restart();
      for (int r = 0; r < RINGS; r++) begin
        last_index[r] = -1;
        foreach (expected[r][i]) expected[r][i].seen = 0;
      end
    endfunction

    // Number of differences between a published record and one expectation
    function int unsigned compare(int unsigned ring, kfs_expected_record record,
                                  logic [AXI_DATA_W-1:0] seen[$], bit report);
      int unsigned differences = 0;
      string where;
      logic [AXI_DATA_W-1:0] expected_header[8];
      logic [AXI_DATA_W-1:0] seen_header[8];
      for (int i = 0; i < 8; i++) begin
        expected_header[i] = record.lines[i];
        seen_header[i] = i < seen.size() ? seen[i] : 'x;
      end
      where = $sformatf("ring %0d spectrum 0x%0h", ring, record.spectrum);
      foreach (fields[f]) begin
        longint expected_value;
        longint seen_value;
        if (fields[f].name == "drop_count" && !record.must) continue;
        expected_value = field_value(expected_header, fields[f]);
        seen_value     = field_value(seen_header, fields[f]);
        if (expected_value != seen_value) begin
          differences++;
          if (report && differences <= mismatch_print_limit)
            tb_error($sformatf(
                     "%s header %s: expected 0x%0h seen 0x%0h",
                     where,
                     fields[f].name,
                     expected_value,
                     seen_value
                     ));
        end
      end
      for (int i = HEADER_BYTES / 16; i < record.lines.size(); i++) begin
        logic [AXI_DATA_W-1:0] seen_line = i < seen.size() ? seen[i] : 'x;
        if (seen_line !== record.lines[i]) begin
          differences++;
          if (report && differences <= mismatch_print_limit)
            tb_error($sformatf(
                     "%s payload beat %0d: expected %032h seen %032h",
                     where,
                     i - HEADER_BYTES / 16,
                     record.lines[i],
                     seen_line
                     ));
        end
      end
      if (seen.size() != record.lines.size()) begin
        differences++;
        if (report)
          tb_error($sformatf(
                   "%s: %0d beats expected, %0d published", where, record.lines.size(), seen.size()
                   ));
      end
      if (report && differences > mismatch_print_limit)
        tb_error($sformatf("%s: %0d differences in all", where, differences));
      return differences;
    endfunction

    // Ring, first spectrum, config count, PPS count and sample offset
    function void log_record(int unsigned ring, longint spectrum, logic [AXI_DATA_W-1:0] seen[$]);
      logic [31:0] config_word = header_word(seen, 6);
      logic [31:0] pps_count = header_word(seen, 4);
      logic [31:0] sample_offset = header_word(seen, 5);
      $fdisplay(record_log_fd, "%0d %0h %0d %0d %0d", ring, spectrum, config_word[15:0], pps_count,
                sample_offset);
    endfunction

    // Checks one record rebuilt from the ring, header line first
    function void check(int unsigned ring, logic [AXI_DATA_W-1:0] seen[$]);
      longint spectrum;
      int unsigned candidates[$];
      int chosen = -1;
      kfs_expected_record record;

      published[ring]++;
      spectrum = longint'({header_word(seen, 3) & 32'hFFFF, header_word(seen, 2)});
      header_drops[ring] += longint'(header_word(seen, 7));
      if (record_log_fd != 0) log_record(ring, spectrum, seen);

      if (!by_spectrum[ring].exists(spectrum)) begin
        tb_error($sformatf(
                 "ring %0d: published record 0x%0h (%0d bytes) is not expected",
                 ring,
                 spectrum,
                 header_word(
                     seen, 1
                 )
                 ));
        return;
      end
      candidates = by_spectrum[ring][spectrum];
      foreach (candidates[i]) begin
        record = expected[ring][candidates[i]];
        if (record.seen == 0 && compare(ring, record, seen, 0) == 0) begin
          chosen = candidates[i];
          break;
        end
      end
      if (chosen < 0) begin
        foreach (candidates[i])
        if (expected[ring][candidates[i]].seen == 0) begin
          chosen = candidates[i];
          break;
        end
        if (chosen < 0) begin
          tb_error($sformatf("ring %0d: record 0x%0h published twice", ring, spectrum));
          return;
        end
        void'(compare(ring, expected[ring][chosen], seen, 1));
      end else begin
        matched[ring]++;
      end
      record = expected[ring][chosen];
      record.seen++;
      if (chosen <= last_index[ring])
        tb_error($sformatf("ring %0d: record 0x%0h published after a later record", ring, spectrum
                 ));
      last_index[ring] = chosen;
    endfunction

    function void final_check();
      int unsigned missing;
      for (int r = 0; r < RINGS; r++) begin
        missing = 0;
        foreach (expected[r][i])
        if (expected[r][i].must && expected[r][i].seen == 0) begin
          missing++;
          if (missing <= mismatch_print_limit)
            tb_error($sformatf(
                     "ring %0d: record 0x%0h (must) never published", r, expected[r][i].spectrum));
        end
        if (missing > mismatch_print_limit)
          tb_error($sformatf("ring %0d: %0d must records never published", r, missing));
        $display("ring %0d: %0d expected, %0d published, %0d matched, %0d drops in headers", r,
                 expected[r].size(), published[r], matched[r], header_drops[r]);
      end
    endfunction
  endclass

  // HOST SOFTWARE MODEL
  class kfs_host;
    kfs_apb_host apb;
    kfs_axi_slave axi;
    kfs_scoreboard scoreboard;
    longint base[RINGS];
    longint size[RINGS];
    longint consumed[RINGS];  // offset of the next record to read
    longint tail[RINGS];  // last value written to the tail register
    bit enabled[RINGS];  // enable bit as last written
    longint base_written[RINGS];  // BASE and SIZE as last written, taken at a ring start
    longint size_written[RINGS];
    longint started[RINGS];  // cycle of the last enable write that started the ring

    // Ring start not yet seen, from its enable write
    bit waiting[RINGS];
    longint start_base[RINGS];
    longint start_size[RINGS];
    longint tail_cycle[RINGS][$];  // slave cycles of the enable and later tail writes
    longint tail_value[RINGS][$];  // the tail that each of them leaves
    longint publications[RINGS][$];  // slave cycles of the old records read meanwhile
    longint held_starts = 0;  // starts that waited for held records
    // A tail write this close after the start's bound may fall on either side
    localparam longint START_MARGIN = 8;
    longint hold_until = -1;
    longint head_changes = 0;
    longint last_head[RINGS];
    bit verbose = 0;

    function new(kfs_apb_host apb_host, kfs_axi_slave axi_slave, kfs_scoreboard board);
      apb = apb_host;
      axi = axi_slave;
      scoreboard = board;
      restart();
    endfunction

    function void restart();
      for (int r = 0; r < RINGS; r++) begin
        consumed[r]     = 0;
        tail[r]         = 0;
        last_head[r]    = 0;
        enabled[r]      = 0;
        base_written[r] = 0;
        size_written[r] = 0;
        started[r]      = -1;
        waiting[r]      = 0;
      end
    endfunction

    // RING REGISTER WRITES
    // Accepted scenario writes to the ring registers. Records keep the base
    // and size they were admitted with, so the host reads at the geometry of
    // the last ring start until it sees the next start. An enable write starts
    // the ring only once the records it holds are gone, and the start takes
    // the tail in effect then.
    function void register_write(logic [APB_ADDR_W-1:0] address, logic [APB_DATA_W-1:0] data,
                                 logic [3:0] strobe, longint cycle);
      for (int r = 0; r < RINGS; r++) begin
        logic [APB_DATA_W-1:0] value;
        logic [APB_ADDR_W-1:0] offset = address - ring_register(r, '0);
        if (address < ring_register(r, '0) || offset >= RING_BLOCK_STRIDE) continue;
        case (offset)
          RING_CONTROL: value = 32'(enabled[r]);
          RING_BASE_LO: value = base_written[r][31:0];
          RING_BASE_HI: value = base_written[r][63:32];
          RING_SIZE:    value = size_written[r][31:0];
          RING_TAIL:    value = tail[r][31:0];
          default:      return;
        endcase
        for (int b = 0; b < 4; b++) if (strobe[b]) value[8*b+:8] = data[8*b+:8];
        case (offset)
          RING_BASE_LO: base_written[r][31:0] = {value[31:12], 12'h000};
          RING_BASE_HI: base_written[r][63:32] = value;
          RING_SIZE:    size_written[r] = longint'({value[31:12], 12'h000});
          RING_TAIL: begin
            tail[r] = longint'({value[31:4], 4'h0});
            if (waiting[r]) begin
              tail_cycle[r].push_back(axi.cycle);
              tail_value[r].push_back(tail[r]);
            end
          end
          RING_CONTROL: begin
            if (value[0] && !enabled[r]) begin
              waiting[r]    = 1;
              start_base[r] = base_written[r];
              start_size[r] = size_written[r];
              started[r]    = cycle;
              tail_cycle[r] = {axi.cycle};
              tail_value[r] = {tail[r]};
              publications[r].delete();
              axi.add_window(start_base[r], start_size[r]);
            end else if (!value[0] && enabled[r] && waiting[r]) begin
              // Without a poll since the enable the host cannot tell whether the ring
              // started. It assumes so, and a wrong guess fails the later reads.
              tb_note($sformatf(
                      "ring %0d: enable cleared in cycle %0d before a poll, start assumed", r, cycle
                      ));
              start_seen(r);
            end
            enabled[r] = value[0];
          end
          default:      ;
        endcase
      end
    endfunction

    // Ring position of a byte offset, after the wrap
    function longint ring_address(int unsigned ring, longint offset);
      return base[ring] + (offset % size[ring]);
    endfunction

    function longint used_bytes(int unsigned ring, longint head);
      return (head - consumed[ring] + size[ring]) % size[ring];
    endfunction

    // HELD RECORDS AND THE RING START
    // Ends of the complete records that follow the consumed offset in memory at
    // the old geometry. With answered set, each header must also have had its
    // OKAY response, which publishes the record.
    function void old_record_ends(int unsigned ring, bit answered, ref longint ends[$]);
      longint offset = consumed[ring];
      longint total = 0;
      ends.delete();
      while (1) begin
        logic [AXI_DATA_W-1:0] first = axi.read_line(ring_address(ring, offset));
        longint bytes;
        bit complete = 1;
        if ($isunknown(first)) return;
        if (first[31:0] != {HEADER_MAGIC, HEADER_VERSION, 8'(ring)}) return;
        bytes = (longint'(first[63:32]) + 15) / 16 * 16;
        if (bytes <= HEADER_BYTES || total + bytes >= size[ring]) return;
        for (longint step = 0; step < bytes; step += 16)
        if (!axi.line_exists(ring_address(ring, offset + step))) complete = 0;
        if (answered && publication_cycle(ring, offset) < 0) complete = 0;
        if (!complete) return;
        total += bytes;
        offset = (offset + bytes) % size[ring];
        ends.push_back(offset);
      end
    endfunction

    // Slave cycle of the last header response of the record at an offset, -1
    // while a header line has none
    function longint publication_cycle(int unsigned ring, longint offset);
      longint latest = -1;
      for (int i = 0; i < HEADER_BYTES / 16; i++) begin
        longint answered = axi.answered_cycle(ring_address(ring, offset + i * 16));
        if (answered < 0) return -1;
        if (answered > latest) latest = answered;
      end
      return latest;
    endfunction

    // While a start waits, head is a record end of the old geometry, or the
    // start has come. An old ring left empty at the start's tail is taken as
    // started once no record is in memory ahead of it.
    function bit old_head(int unsigned ring, longint head);
      longint ends[$];
      old_record_ends(ring, 0, ends);
      foreach (ends[i]) if (ends[i] == head) return 1;
      return head == consumed[ring] && (head != tail[ring] || ends.size() > 0);
    endfunction

    // The ring has started. Every record it held was published first, so the
    // host reads them at the old geometry, then takes the new one at the tail
    // in effect at the start. The start follows the last old publication seen
    // on the bus, or the enable write when none came after it.
    function void start_seen(int unsigned ring);
      longint ends[$];
      longint enable = tail_cycle[ring][0];
      longint start;
      longint tail_at_start = tail_value[ring][0];
      longint tail_write = enable;
      int held = 0;
      int held_after_tail = 0;
      old_record_ends(ring, 1, ends);
      if (ends.size() > 0) consume(ring, ends[$]);
      start = enable;
      for (int i = 0; i < publications[ring].size(); i++)
      if (publications[ring][i] > start) start = publications[ring][i];
      for (int i = 1; i < tail_cycle[ring].size(); i++) begin
        if (tail_cycle[ring][i] < start) begin
          tail_at_start = tail_value[ring][i];
          tail_write = tail_cycle[ring][i];
        end else if (tail_cycle[ring][i] <= start + START_MARGIN) begin
          tb_error($sformatf(
                   "ring %0d: tail write in slave cycle %0d too close to the ring start after cycle %0d",
                   ring,
                   tail_cycle[ring][i],
                   start
                   ));
        end
      end
      for (int i = 0; i < publications[ring].size(); i++) begin
        if (publications[ring][i] > enable) held++;
        if (publications[ring][i] > tail_write) held_after_tail++;
      end
      if (held > 0)
        tb_note($sformatf(
                "ring %0d: start after the enable write of slave cycle %0d waited for %0d held records, the last published in cycle %0d and %0d after the last tail write before the start, at 0x%0h",
                ring,
                enable,
                held,
                start,
                held_after_tail,
                tail_at_start
                ));
      if (held_after_tail > 0) held_starts++;
      base[ring]      = start_base[ring];
      size[ring]      = start_size[ring];
      consumed[ring]  = tail_at_start;
      last_head[ring] = tail_at_start;
      waiting[ring]   = 0;
    endfunction

    // Reads the records between the consumed offset and head
    function void consume(int unsigned ring, longint head);
      while (consumed[ring] != head) begin
        logic [AXI_DATA_W-1:0] lines[$];
        logic [AXI_DATA_W-1:0] line;
        longint length;
        longint bytes;
        longint available = used_bytes(ring, head);
        bit missing = 0;

        line = axi.read_line(ring_address(ring, consumed[ring]));
        if ($isunknown(line)) begin
          tb_error($sformatf(
                   "ring %0d: head 0x%0h but no header written at offset 0x%0h",
                   ring,
                   head,
                   consumed[ring]
                   ));
          consumed[ring] = head;
          return;
        end
        for (int i = 0; i < HEADER_BYTES / 16; i++) begin
          line = axi.read_line(ring_address(ring, consumed[ring] + i * 16));
          if ($isunknown(line)) missing = 1;
          lines.push_back(line);
        end
        length = longint'(kfs_scoreboard::header_word(lines, 1));
        bytes  = (length + 15) / 16 * 16;
        if (length < HEADER_BYTES || bytes > available) begin
          tb_error($sformatf(
                   "ring %0d: record at 0x%0h has length %0d with %0d bytes published",
                   ring,
                   consumed[ring],
                   length,
                   available
                   ));
          consumed[ring] = head;
          return;
        end
        for (longint offset = HEADER_BYTES; offset < bytes; offset += 16) begin
          line = axi.read_line(ring_address(ring, consumed[ring] + offset));
          if ($isunknown(line)) missing = 1;
          lines.push_back(line);
        end
        if (missing)
          tb_error(
              $sformatf(
              "ring %0d: record at 0x%0h published with lines never written", ring, consumed[ring]
              ));
        if (waiting[ring]) publications[ring].push_back(publication_cycle(ring, consumed[ring]));
        scoreboard.check(ring, lines);

        // Stale data must never pass for a new record
        for (longint offset = 0; offset < bytes; offset += 16)
        axi.forget_line(ring_address(ring, consumed[ring] + offset));
        consumed[ring] = (consumed[ring] + bytes) % size[ring];
      end
    endfunction

    task poll(longint cycle);
      logic [APB_DATA_W-1:0] value;
      bit slverr;
      for (int r = 0; r < RINGS; r++) begin
        if (size[r] == 0) continue;
        // head reads the new tail from the third cycle after the enable access
        if (started[r] >= 0 && cycle < started[r] + 4) continue;
        apb.read(ring_head_address(r), value, slverr);
        if (slverr) tb_error($sformatf("ring %0d: head read answered PSLVERR", r));
        if (waiting[r] && !old_head(r, longint'(value))) start_seen(r);
        if (value >= size[r] || value[3:0] != 0) begin
          tb_error($sformatf("ring %0d: head 0x%0h outside a %0d-byte ring", r, value, size[r]));
          continue;
        end
        if (verbose)
          $display("cycle %0d: ring %0d head 0x%0h consumed 0x%0h", cycle, r, value, consumed[r]);
        if (value != last_head[r]) head_changes++;
        last_head[r] = value;
        consume(r, value);
        // A disabled ring's tail matters only at its next start, which the scenario
        // sets, and the host leaves the tail alone while that start waits
        if (enabled[r] && !waiting[r] && (hold_until < 0 || cycle >= hold_until)
            && tail[r] != consumed[r]) begin
          apb.write(ring_tail_address(r), 32'(consumed[r]), slverr);
          if (slverr) tb_error($sformatf("ring %0d: tail write answered PSLVERR", r));
          tail[r] = consumed[r];
        end
      end
    endtask
  endclass

  // NOISE-DIODE PIN CHECK
  // Every change of the pin is matched, in order, against the model's list.
  typedef struct {
    longint cycle;
    bit     level;
    int     run;
    longint spectrum;
  } kfs_diode_change_t;

  class kfs_diode_checker;
    kfs_diode_change_t expected[$];
    longint last_cycle = 0;
    int unsigned next = 0;
    logic last = 1'b0;
    longint seen = 0;
    longint mismatches = 0;

    function bit load(string path);
      int fd;
      string line;
      string words[$];
      longint number[4];
      kfs_diode_change_t change;
      fd = $fopen(path, "r");
      if (fd == 0) return 0;
      while ($fgets(
          line, fd
      ) > 0) begin
        split_words(line, words);
        if (words.size() == 0) continue;
        if (words.size() == 2 && words[0] == "until" && parse_number(words[1], last_cycle))
          continue;
        if (words.size() != 4 || !parse_number(
                words[0], number[0]
            ) || !parse_number(
                words[1], number[1]
            ) || !parse_number(
                words[2], number[2]
            ) || !parse_number(
                words[3], number[3]
            )) begin
          tb_error($sformatf("%s: bad line: %s", path, trim(line)));
          continue;
        end
        change.cycle    = number[0];
        change.level    = number[1] != 0;
        change.run      = int'(number[2]);
        change.spectrum = number[3];
        expected.push_back(change);
      end
      $fclose(fd);
      return 1;
    endfunction

    function void fail(string message);
      mismatches++;
      tb_error({"noise_diode: ", message});
    endfunction

    // One call per cycle at the sample point
    function void sample (longint cycle, logic pin, logic rst_n, logic rst_sync_n);
      if (rst_n !== 1'b1 || rst_sync_n !== 1'b1) begin
        if (rst_n !== 1'b1 && pin !== 1'b0)
          fail($sformatf("%b in cycle %0d while rst_n is low", pin, cycle));
        last = 1'b0;
        return;
      end
      if (cycle < 0 || cycle >= last_cycle) return;
      if (pin !== 1'b0 && pin !== 1'b1) begin
        fail($sformatf("unknown value %b in cycle %0d", pin, cycle));
        return;
      end
      if (pin === last) return;
      seen++;
      last = pin;
      if (next >= expected.size()) begin
        fail($sformatf("changed to %0b in cycle %0d, no change expected", pin, cycle));
        return;
      end
      if (expected[next].cycle != cycle || expected[next].level != pin)
        fail($sformatf(
             "changed to %0b in cycle %0d, expected %0b in cycle %0d (run %0d spectrum %0d)",
             pin,
             cycle,
             expected[next].level,
             expected[next].cycle,
             expected[next].run,
             expected[next].spectrum
             ));
      next++;
    endfunction

    function void final_check();
      int unsigned missed = 0;
      for (int unsigned i = next; i < expected.size(); i++)
      if (expected[i].cycle < last_cycle) begin
        missed++;
        fail($sformatf(
             "change to %0b in cycle %0d (run %0d spectrum %0d) never seen",
             expected[i].level,
             expected[i].cycle,
             expected[i].run,
             expected[i].spectrum
             ));
      end
      $display("noise_diode: %0d changes expected, %0d seen, %0d mismatches", expected.size(),
               seen, mismatches);
    endfunction
  endclass

  // INTERRUPT PIN CHECK
  // Predicts IRQ_STATUS from the events and the APB accesses, with its own PPS
  // checker on the pin. The ring requests are predicted to the cycle from the
  // publication events and the coalescing settings, which act two cycles after
  // their access. COMMIT_DONE follows the completion rule of the commit on the
  // take and the two config counts, inside the window the model gives for each
  // commit, and LATE_ARM follows the ARM accesses that the model finds late.
  // CANDIDATE follows the model's pushes and SEARCH_REFUSED the verdict event
  // inside the model's window.
  localparam int unsigned IRQ_BITS = 12;
  localparam int unsigned IRQ_RING0 = 0;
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
  localparam int SETTING_DELAY = 2;  // access cycle to the cycle the DMA's copy acts
  // IRQ_STATUS bits that a scenario read is compared on
  localparam logic [IRQ_BITS-1:0] IRQ_READ_MASK = (1 << IRQ_RING0) | (1 << (IRQ_RING0 + 1))
      | (1 << IRQ_COMMIT_DONE) | (1 << IRQ_AXI_ERROR) | (1 << IRQ_SEARCH_REFUSED)
      | (1 << IRQ_CANDIDATE);
  localparam int unsigned STATUS_COMMIT_PENDING = 5;
  localparam int unsigned STATUS_COMMIT_TAKEN = 7;

  typedef struct packed {
    logic access;                        // APB access cycle
    logic             write;
    logic [15:0]      address;
    logic [31:0]      data;
    logic [31:0]      rdata;
    logic             error;
    logic [RINGS-1:0] published;
    logic [RINGS-1:0] ring_irq;
    logic             axi_error;
    logic [RINGS-1:0] dropped;
    logic             fft_overflow;
    logic             pps;
    logic             commit_taken;
    logic [15:0]      ingress_count;
    logic [15:0]      filterbank_count;
    logic             chain_busy;
    logic             ingress_running;
    logic             candidate;
    logic             refused;
  } kfs_irq_inputs_t;

  typedef struct {
    longint take;
    longint low;   // completion window, low > high when a reset ends the commit
    longint high;
  } kfs_expected_commit_t;

  typedef struct {
    longint low;
    longint high;
    bit     certain;  // 0 when a reset or a run end may cut the verdict off
  } kfs_refusal_window_t;

  typedef struct {
    longint      acts;     // first cycle the DMA's copy holds the value
    int unsigned ring;
    bit          timeout;  // 1 for IRQ_TIMEOUT, 0 for IRQ_COUNT
    longint      value;
  } kfs_irq_setting_t;

  class kfs_irq_checker;
    logic [IRQ_BITS-1:0] status;
    logic [IRQ_BITS-1:0] enable;

    // Ring coalescing, on the DMA's copy of the settings
    longint irq_count[RINGS];
    longint irq_timeout[RINGS];
    longint count[RINGS];
    longint first[RINGS];
    longint request_due[RINGS];  // cycle of the next pulse, -1 for none
    kfs_irq_setting_t settings[$];

    // Commit and late arm, from the model
    kfs_expected_commit_t commits[$];
    longint late_arms[$];
    int unsigned next_commit = 0;
    bit commit_open = 0;
    longint commit_take;
    logic [15:0] commit_count;
    kfs_expected_commit_t commit_expected;

    // PPS checker
    longint period;
    longint tolerance;
    longint tolerance_next;
    longint tolerance_due;  // cycle a written tolerance acts from, -1 for none
    bit locked;
    bit have_reference;
    longint reference;
    int good;
    logic pps_1;
    logic pps_2;

    longint requests[RINGS];
    longint requests_by_count = 0;
    longint requests_by_timeout = 0;
    longint requests_by_setting = 0;  // condition reached in the cycle a new setting acts
    longint settings_written = 0;
    longint settings_waiting = 0;  // settings that acted while records waited
    longint status_reads = 0;
    longint rises = 0;
    longint checked = 0;
    longint mismatches = 0;
    longint pps_accepted = 0;
    longint pps_missing = 0;
    longint pps_doubled = 0;
    longint commits_done = 0;
    longint late_arms_seen = 0;
    longint commit_reads = 0;
    bit commit_closed = 0;  // a completion with no accepted ARM since
    longint commit_done_at;
    logic irq_last = 1'b0;

    // Search events, from the model
    longint candidates[$];
    kfs_refusal_window_t refusals[$];
    longint candidates_seen = 0;
    longint refusals_seen = 0;
    longint search_until = -1;  // end of the model's lists, -1 for none

    function new();
      reset();
      for (int r = 0; r < RINGS; r++) requests[r] = 0;
    endfunction

    // expected_irq.txt: "commit <take> <low> <high>", "commit <take> reset",
    // "late_arm <access cycle>", "candidate <push cycle>", "refused <low> <high>"
    // or "refused_maybe <low> <high>" for a verdict window, and "search_until
    // <cycle>" where the search lists end
    function bit load(string path);
      int fd;
      string line;
      string words[$];
      longint number[3];
      kfs_expected_commit_t commit;
      kfs_refusal_window_t refusal;
      fd = $fopen(path, "r");
      if (fd == 0) return 0;
      while ($fgets(
          line, fd
      ) > 0) begin
        split_words(line, words);
        if (words.size() == 0) continue;
        if (words.size() == 2 && words[0] == "late_arm" && parse_number(words[1], number[0])) begin
          late_arms.push_back(number[0]);
        end else if (words.size() == 2 && words[0] == "candidate" && parse_number(
                words[1], number[0]
            )) begin
          candidates.push_back(number[0]);
        end else if (words.size() == 2 && words[0] == "search_until" && parse_number(
                words[1], number[0]
            )) begin
          search_until = number[0];
        end else if (words.size() == 3 && (words[0] == "refused" || words[0] == "refused_maybe")
                     && parse_number(
                words[1], number[0]
            ) && parse_number(
                words[2], number[1]
            )) begin
          refusal.low = number[0];
          refusal.high = number[1];
          refusal.certain = words[0] == "refused";
          refusals.push_back(refusal);
        end else if (words.size() == 3 && words[0] == "commit" && words[2] == "reset"
                     && parse_number(
                words[1], number[0]
            )) begin
          commit.take = number[0];
          commit.low  = 1;
          commit.high = 0;
          commits.push_back(commit);
        end else if (words.size() == 4 && words[0] == "commit" && parse_number(
                words[1], number[0]
            ) && parse_number(
                words[2], number[1]
            ) && parse_number(
                words[3], number[2]
            )) begin
          commit.take = number[0];
          commit.low  = number[1];
          commit.high = number[2];
          commits.push_back(commit);
        end else begin
          tb_error($sformatf("%s: bad line: %s", path, trim(line)));
        end
      end
      $fclose(fd);
      return 1;
    endfunction

    function void reset();
      status = '0;
      enable = '0;
      for (int r = 0; r < RINGS; r++) begin
        irq_count[r] = 1;
        irq_timeout[r] = 0;
        count[r] = 0;
        first[r] = 0;
        request_due[r] = -1;
      end
      settings.delete();
      commit_open = 0;
      commit_closed = 0;
      period = 0;
      tolerance = 0;
      tolerance_due = -1;
      locked = 0;
      have_reference = 0;
      good = 0;
      pps_1 = 1'b0;
      pps_2 = 1'b0;
    endfunction

    // Events of cycle now from the PPS pin, one call per cycle. The access cycle
    // of a PPS_PERIOD write decides nothing: an edge there is ignored, and a
    // window that ends there counts no missing edge.
    function logic [2:0] pps_events(longint now, logic pin, bit period_write);
      logic [2:0] events = '0;  // missing, doubled, accepted
      bit rising = pps_1 === 1'b1 && pps_2 !== 1'b1;
      pps_2 = pps_1;
      pps_1 = pin;
      if (now == tolerance_due) begin
        tolerance = tolerance_next;
        tolerance_due = -1;
      end
      if (period == 0 || period_write) return events;
      if (locked) begin
        // The window ends at or past reference + P + T, where an edge is still
        // good. An edge lies past the end only in the cycle a lowered tolerance
        // acts, and the missing decision comes first, so that edge is measured
        // against the moved reference.
        if (now - reference > period + tolerance
            || (!rising && now - reference == period + tolerance)) begin
          events[2] = 1;
          reference += period;
        end
        if (rising) begin
          if (now - reference >= period - tolerance) begin
            events[0] = 1;
            reference = now;
          end else begin
            events[1] = 1;
          end
        end
        return events;
      end
      if (have_reference && now - reference > period + tolerance) have_reference = 0;
      if (!rising) return events;
      if (!have_reference) begin
        have_reference = 1;
        reference = now;
        good = 0;
      end else if (now - reference >= period - tolerance && now - reference <= period + tolerance)
      begin
        good++;
        reference = now;
        if (good >= 2) begin
          locked = 1;
          events[0] = 1;
        end
      end else begin
        reference = now;
        good = 0;
      end
      return events;
    endfunction

    function void fail(string message);
      mismatches++;
      tb_error({"irq: ", message});
    endfunction

    // Ring requests: the condition is checked every cycle on the DMA's copy of
    // the settings, also for records already counted, and the pulse follows one
    // cycle later. The timer of a count reads 0 in the publication event of its
    // first record, and an event in the cycle of a pulse starts the next count.
    function void ring_requests(longint now, kfs_irq_inputs_t in);
      bit changed[RINGS];
      for (int r = 0; r < RINGS; r++) changed[r] = 0;
      while (settings.size() > 0 && settings[0].acts <= now) begin
        kfs_irq_setting_t setting = settings.pop_front();
        if (setting.timeout) irq_timeout[setting.ring] = setting.value;
        else irq_count[setting.ring] = setting.value;
        if (count[setting.ring] > 0) begin
          changed[setting.ring] = 1;
          settings_waiting++;
        end
      end
      for (int r = 0; r < RINGS; r++) begin
        bit due = request_due[r] == now;
        bit by_count;
        bit by_timeout;
        if (in.ring_irq[r] === 1'b1 && !due)
          fail($sformatf("ring %0d request in cycle %0d, none due by the coalescing rule", r, now));
        if (in.ring_irq[r] !== 1'b1 && due)
          fail($sformatf("ring %0d request due in cycle %0d never came", r, now));
        if (due) request_due[r] = -1;
        if (in.published[r] === 1'b1) begin
          if (count[r] == 0) first[r] = now;
          count[r]++;
        end
        by_count = count[r] > 0 && count[r] >= (irq_count[r] > 0 ? irq_count[r] : 1);
        by_timeout = count[r] > 0 && irq_timeout[r] != 0
            && ((now - first[r]) & 64'hFFFF_FFFF) >= irq_timeout[r];
        if (by_count || by_timeout) begin
          requests[r]++;
          if (by_count) requests_by_count++;
          else requests_by_timeout++;
          if (changed[r]) requests_by_setting++;
          count[r] = 0;
          request_due[r] = now + 1;
        end
      end
    endfunction

    function void setting_write(longint now, int unsigned ring, bit timeout, longint value);
      kfs_irq_setting_t setting;
      setting.acts = now + SETTING_DELAY;
      setting.ring = ring;
      setting.timeout = timeout;
      setting.value = value;
      settings.push_back(setting);
      settings_written++;
    endfunction

    // Commit completion: pending from the take until the filterbank count equals
    // the count that the ingress shows one cycle after the take, or the chain is idle
    function bit commit_done(longint now, kfs_irq_inputs_t in);
      if (in.commit_taken === 1'b1) begin
        if (commit_open) fail($sformatf("commit taken in cycle %0d while one is pending", now));
        if (next_commit >= commits.size()) begin
          fail($sformatf("commit taken in cycle %0d, the model takes none", now));
          return 0;
        end
        commit_expected = commits[next_commit];
        next_commit++;
        if (commit_expected.take != now)
          fail($sformatf(
               "commit taken in cycle %0d, the model takes it in cycle %0d",
               now,
               commit_expected.take
               ));
        commit_open = 1;
        commit_take = now;
        return 0;
      end
      if (!commit_open || now < commit_take + 1) return 0;
      if (now == commit_take + 1) commit_count = in.ingress_count;
      if (in.filterbank_count != commit_count && !(in.chain_busy === 1'b0
                                                   && in.ingress_running === 1'b0))
        return 0;
      commit_open = 0;
      commit_closed = 1;
      commit_done_at = now;
      commits_done++;
      tb_note($sformatf(
              "commit taken in cycle %0d completed in cycle %0d (%s), model window %0d to %0d",
              commit_take,
              now,
              in.filterbank_count == commit_count ? "filterbank count" : "chain idle",
              commit_expected.low,
              commit_expected.high
              ));
      if (commit_expected.low > commit_expected.high)
        fail($sformatf("commit completed in cycle %0d, the model has it ended by a reset", now));
      else if (now < commit_expected.low || now > commit_expected.high)
        fail($sformatf(
             "commit completed in cycle %0d, the model gives cycles %0d to %0d",
             now,
             commit_expected.low,
             commit_expected.high
             ));
      return 1;
    endfunction

    function bit late_arm(longint now, kfs_irq_inputs_t in);
      if (!(in.access && in.write && !in.error && in.address == 16'h0008
            && in.data[3:0] == 4'b1000))
        return 0;
      foreach (late_arms[i]) begin
        if (late_arms[i] == now) begin
          late_arms.delete(i);
          late_arms_seen++;
          return 1;
        end
      end
      return 0;
    endfunction

    // A push must pulse the candidate event in exactly the model's cycle, and
    // only an accepted push does. The pin follows the model's pushes, and after
    // the model's lists end it follows the event unjudged.
    function bit candidate_push(longint now, kfs_irq_inputs_t in);
      bit due;
      if (search_until >= 0 && now >= search_until) return in.candidate === 1'b1;
      while (candidates.size() > 0 && candidates[0] < now) begin
        fail($sformatf("the model pushes a candidate in cycle %0d, never seen", candidates[0]));
        void'(candidates.pop_front());
      end
      due = candidates.size() > 0 && candidates[0] == now;
      if (due) void'(candidates.pop_front());
      if (in.candidate === 1'b1 && !due)
        fail($sformatf("candidate event in cycle %0d, the model pushes none", now));
      else if (in.candidate !== 1'b1 && due)
        fail($sformatf("the model pushes a candidate in cycle %0d, no event", now));
      else if (due) candidates_seen++;
      return due;
    endfunction

    // The model bounds a verdict by a window, so the event sets the bit and must
    // fall inside the next window, once
    function bit search_refusal(longint now, kfs_irq_inputs_t in);
      while (refusals.size() > 0 && refusals[0].high < now) begin
        if (refusals[0].certain)
          fail($sformatf(
               "the model refuses the search in cycles %0d to %0d, no event seen",
               refusals[0].low,
               refusals[0].high
               ));
        void'(refusals.pop_front());
      end
      if (in.refused !== 1'b1) return 0;
      if (refusals.size() == 0 || refusals[0].low > now) begin
        if (search_until >= 0 && now >= search_until) return 1;
        fail($sformatf("search refusal event in cycle %0d, outside every model window", now));
        return 1;
      end
      refusals_seen++;
      void'(refusals.pop_front());
      return 1;
    endfunction

    // Status and enable of cycle now+1 from the inputs of cycle now
    function void step(longint now, kfs_irq_inputs_t in);
      logic [IRQ_BITS-1:0] events = '0;
      logic [2:0] pps;
      bit period_write;
      period_write = in.access && in.write && !in.error && in.address == REG_PPS_PERIOD;
      pps = pps_events(now, in.pps, period_write);
      ring_requests(now, in);
      for (int r = 0; r < RINGS; r++) events[IRQ_RING0+r] = in.ring_irq[r] === 1'b1;
      events[IRQ_COMMIT_DONE] = commit_done(now, in);
      events[IRQ_LATE_ARM] = late_arm(now, in);
      events[IRQ_PPS_ACCEPTED] = pps[0];
      events[IRQ_PPS_DOUBLED] = pps[1];
      events[IRQ_PPS_MISSING] = pps[2];
      events[IRQ_AXI_ERROR] = in.axi_error === 1'b1;
      events[IRQ_RECORD_DROPPED] = |in.dropped;
      events[IRQ_FFT_OVERFLOW] = in.fft_overflow === 1'b1;
      events[IRQ_SEARCH_REFUSED] = search_refusal(now, in);
      events[IRQ_CANDIDATE] = candidate_push(now, in);
      if (pps[0]) pps_accepted++;
      if (pps[1]) pps_doubled++;
      if (pps[2]) pps_missing++;

      // IRQ_STATUS reads the status of its access cycle
      if (in.access && !in.write && !in.error && in.address == 16'h0020) begin
        status_reads++;
        if (((in.rdata[IRQ_BITS-1:0] ^ status) & IRQ_READ_MASK) != 0)
          fail($sformatf(
               "IRQ_STATUS read 0x%03h in cycle %0d, expected 0x%03h on bits 0x%03h",
               in.rdata[IRQ_BITS-1:0],
               now,
               status & IRQ_READ_MASK,
               IRQ_READ_MASK
               ));
      end

      commit_reads_check(now, in);

      // APB accesses
      if (in.access && in.write && !in.error) begin
        case (in.address)
          16'h0020: status &= ~in.data[IRQ_BITS-1:0];
          16'h0024: enable = in.data[IRQ_BITS-1:0];
          16'h0318: setting_write(now, 0, 0, longint'(in.data[15:0]));
          16'h031C: setting_write(now, 0, 1, longint'(in.data));
          16'h0358: setting_write(now, 1, 0, longint'(in.data[15:0]));
          16'h035C: setting_write(now, 1, 1, longint'(in.data));
          16'h0500: begin
            period = longint'(in.data);
            locked = 0;
            have_reference = 0;
            good = 0;
          end
          16'h0504: begin
            tolerance_next = longint'(in.data[15:0]);
            tolerance_due  = now + 2;
          end
          default:  ;
        endcase
      end
      // an event wins over a clear in the same cycle
      status |= events;
    endfunction

    // CONFIG_COUNT reads the two counts of its access cycle, so its filterbank
    // field shows the new count from the completion cycle on. STATUS shows a
    // taken commit as pending up to the completion cycle and clear after it.
    function void commit_reads_check(longint now, kfs_irq_inputs_t in);
      logic [2:0] commit_bits;
      if (in.access && in.write && !in.error && in.address == REG_CONTROL && in.data[3])
        commit_closed = 0;
      if (!in.access || in.write || in.error) return;
      if (in.address == REG_CONFIG_COUNT) begin
        commit_reads++;
        if (in.rdata !== {in.filterbank_count, in.ingress_count})
          fail($sformatf(
               "CONFIG_COUNT read 0x%08h in cycle %0d, filterbank count %0d and ingress count %0d",
               in.rdata,
               now,
               in.filterbank_count,
               in.ingress_count
               ));
      end
      if (in.address != REG_STATUS) return;
      commit_bits = in.rdata[STATUS_COMMIT_TAKEN:STATUS_COMMIT_PENDING];
      if ((commit_open && now > commit_take) || (commit_closed && now == commit_done_at)) begin
        commit_reads++;
        if (commit_bits !== 3'b101)
          fail($sformatf(
               "STATUS read 0x%08h in cycle %0d, the commit taken in cycle %0d is pending",
               in.rdata,
               now,
               commit_take
               ));
      end else if (commit_closed && now > commit_done_at) begin
        commit_reads++;
        if (commit_bits !== 3'b000)
          fail($sformatf(
               "STATUS read 0x%08h in cycle %0d, the last commit has completed", in.rdata, now));
      end
    endfunction

    // Pin in cycle now against the prediction made in cycle now-1
    function void check(longint now, logic pin);
      logic expected = |(status & enable);
      if (pin === 1'b1 && irq_last !== 1'b1) rises++;
      irq_last = pin;
      checked++;
      if (pin !== expected)
        fail($sformatf(
             "%b in cycle %0d, expected %b (status 0x%03h, enable 0x%03h)",
             pin,
             now,
             expected,
             status,
             enable
             ));
    endfunction

    function void final_check(longint now);
      for (int i = next_commit; i < commits.size(); i++)
      if (commits[i].take < now)
        fail($sformatf("the model takes a commit in cycle %0d, never seen", commits[i].take));
      if (commit_open && commit_expected.low <= commit_expected.high && commit_expected.high < now)
        fail($sformatf(
             "commit taken in cycle %0d never completed, the model gives cycles %0d to %0d",
             commit_take,
             commit_expected.low,
             commit_expected.high
             ));
      foreach (late_arms[i])
      if (late_arms[i] < now)
        fail($sformatf("no late ARM access in cycle %0d, where the model has one", late_arms[i]));
      foreach (candidates[i])
      if (candidates[i] < now)
        fail($sformatf("the model pushes a candidate in cycle %0d, never seen", candidates[i]));
      foreach (refusals[i])
      if (refusals[i].certain && refusals[i].high < now)
        fail($sformatf(
             "the model refuses the search in cycles %0d to %0d, never seen",
             refusals[i].low,
             refusals[i].high
             ));
      $display("irq: %0d rises, %0d cycles checked, %0d mismatches, ring requests %0d and %0d",
               rises, checked, mismatches, requests[0], requests[1]);
      $display("irq: PPS accepted %0d, missing %0d, doubled %0d", pps_accepted, pps_missing,
               pps_doubled);
      $display("irq: commits completed %0d, late arms %0d, %0d commit reads checked", commits_done,
               late_arms_seen, commit_reads);
      $display("irq: ring requests by count %0d, by timeout %0d, by a new setting %0d",
               requests_by_count, requests_by_timeout, requests_by_setting);
      $display(
          "irq: %0d coalescing settings written, %0d acted with records waiting, %0d status reads",
          settings_written, settings_waiting, status_reads);
      $display("irq: search candidates %0d, search refusals %0d", candidates_seen, refusals_seen);
    endfunction
  endclass

endpackage
