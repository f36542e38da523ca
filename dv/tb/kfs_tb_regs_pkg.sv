// Register addresses the testbench host uses.
package kfs_tb_regs_pkg;
  import kfs_pkg::*;

  // IDENTIFICATION
  localparam logic [APB_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4B46_0100;
  localparam logic [APB_ADDR_W-1:0] REG_CONTROL = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] REG_CONFIG_COUNT = 16'h0018;

  // PPS
  localparam logic [APB_ADDR_W-1:0] REG_PPS_PERIOD = 16'h0500;

  // RING REGISTERS
  localparam logic [APB_ADDR_W-1:0] RING_BLOCK_BASE = 16'h0300;
  localparam logic [APB_ADDR_W-1:0] RING_BLOCK_STRIDE = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] RING_CONTROL = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] RING_BASE_LO = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] RING_BASE_HI = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] RING_SIZE = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] RING_TAIL = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] RING_HEAD = 16'h0014;

  function automatic logic [APB_ADDR_W-1:0] ring_register(int unsigned ring,
                                                          logic [APB_ADDR_W-1:0] offset);
    return RING_BLOCK_BASE + APB_ADDR_W'(ring) * RING_BLOCK_STRIDE + offset;
  endfunction

  function automatic logic [APB_ADDR_W-1:0] ring_head_address(int unsigned ring);
    return ring_register(ring, RING_HEAD);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] ring_tail_address(int unsigned ring);
    return ring_register(ring, RING_TAIL);
  endfunction

  // RING0_BASE_LO is read-write with reset value 0 while the ring is disabled,
  // and bits [11:0] read as 0, so probe values keep those bits clear.
  function automatic logic [APB_ADDR_W-1:0] probe_address();
    return ring_register(0, RING_BASE_LO);
  endfunction

  // TRANSIENT SEARCH
  localparam logic [APB_ADDR_W-1:0] REG_SEARCH_CONTROL = 16'h0138;
  localparam logic [APB_ADDR_W-1:0] REG_SEARCH_K0 = 16'h013C;
  localparam logic [APB_ADDR_W-1:0] REG_SEARCH_DK = 16'h0140;
  localparam logic [APB_ADDR_W-1:0] REG_SEARCH_THRESHOLD = 16'h0144;
  localparam logic [APB_ADDR_W-1:0] REG_SEARCH_CURVE_INDEX = 16'h0618;
  localparam logic [APB_ADDR_W-1:0] REG_SEARCH_CURVE_DATA = 16'h061C;
  localparam logic [APB_ADDR_W-1:0] REG_SEARCH_STATUS = 16'h0700;
  localparam logic [APB_ADDR_W-1:0] REG_SEARCH_CURVE_COUNT = 16'h0704;
  localparam logic [APB_ADDR_W-1:0] REG_CANDIDATE_LEVEL = 16'h0708;
  localparam logic [APB_ADDR_W-1:0] REG_CANDIDATE_DATA0 = 16'h0710;  // words 1 to 3 follow, word 3 pops

  // STATISTICS COUNTERS
  // Both the register names and the model's counter names are accepted.
  function automatic bit stat_address(string name, output logic [APB_ADDR_W-1:0] address);
    address = '0;
    case (name.tolower())
      "stat_spectra", "spectra":                                  address = 16'h0400;
      "stat_published0", "published_ring0", "published0":         address = 16'h0404;
      "stat_published1", "published_ring1", "published1":         address = 16'h0408;
      "stat_dropped0", "dropped_ring0", "dropped0":               address = 16'h040C;
      "stat_dropped1", "dropped_ring1", "dropped1":               address = 16'h0410;
      "stat_axi_errors", "axi_errors":                            address = 16'h0414;
      "stat_zero_filled", "zero_filled", "zero_filled_beats":     address = 16'h0418;
      "stat_overrange", "overrange", "overrange_samples":         address = 16'h041C;
      "stat_pattern_errors", "pattern_errors":                    address = 16'h0420;
      "stat_pps_missing", "pps_missing":                          address = 16'h0424;
      "stat_pps_doubled", "pps_doubled":                          address = 16'h0428;
      "stat_fft_overflow", "fft_overflow", "fft_overflow_cycles": address = 16'h042C;
      "stat_saturation", "saturation", "saturation_spectra":      address = 16'h0430;
      "stat_flagged", "flagged", "flagged_channels":              address = 16'h0434;
      "stat_candidates_dropped", "candidates_dropped":            address = 16'h0438;
      default:                                                    return 0;
    endcase
    return 1;
  endfunction

  function automatic bit dropped_address(int unsigned ring, output logic [APB_ADDR_W-1:0] address);
    return stat_address($sformatf("dropped_ring%0d", ring), address);
  endfunction
endpackage
