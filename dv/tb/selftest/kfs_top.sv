// Testbench self-test stand-in for kfs_top: registers, rings and a record writer.
module kfs_top
  import kfs_pkg::*;
  import kfs_tb_regs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    input kfs_sample_lanes_t adc_x_data,
    input logic              adc_x_valid,
    input kfs_sample_lanes_t adc_y_data,
    input logic              adc_y_valid,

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

    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [    AXI_ID_W-1:0] m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_awlock,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,
    output logic [             3:0] m_axi_awqos,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    input  logic [    AXI_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,

    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic [           3:0] m_axi_arqos,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,

    input  logic pps,
    output logic noise_diode,
    output logic irq
);

  // PRIVATE REGISTERS OF THE STAND-IN
  localparam logic [APB_ADDR_W-1:0] SELF_START = 16'hF100;
  localparam int unsigned RECORD_LENGTH[RINGS] = '{776, 256};
  localparam int unsigned RECORD_PERIOD[RINGS] = '{700, 300};

  string fault = "none";
  initial void'($value$plusargs("dummy_fault=%s", fault));

  // RESET
  logic rst_sync_n;
  logic rst_meta_n;

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) {rst_sync_n, rst_meta_n} <= 2'b00;
    else {rst_sync_n, rst_meta_n} <= {rst_meta_n, 1'b1};

  // Wires the testbench monitors read
  kfs_frame_t           stokes_sk_frame;
  kfs_stokes_channels_t stokes_sk_data;
  kfs_frame_t           separate_stokes_frame;
  kfs_channels_t        separate_stokes_x;
  kfs_channels_t        separate_stokes_y;
  kfs_release_t         sk_integrator_release;
  kfs_record_ctrl_t     filterbank_dma_ctrl;
  logic                 ctrl_ingress_stop;
  assign sk_integrator_release = '0;
  assign filterbank_dma_ctrl   = '0;
  assign ctrl_ingress_stop     = 1'b0;
  assign stokes_sk_frame       = '0;
  assign stokes_sk_data        = '0;
  assign separate_stokes_frame = '0;
  assign separate_stokes_x     = '0;
  assign separate_stokes_y     = '0;

  // Event wires the interrupt check reads. The stand-in publishes with an event
  // and requests an interrupt one cycle later, as a count of 1 does, and is
  // quiet otherwise.
  logic [         RINGS-1:0] dma_ctrl_published_event;
  logic                      dma_ctrl_axi_error_event;
  logic                      dma_ctrl_axi_halted;
  logic [         RINGS-1:0] dma_ctrl_dropped_event;
  logic [FFT_STAGES_MAX-1:0] fft_ctrl_overflow;
  logic [         RINGS-1:0] dma_ctrl_irq;
  logic                      ingress_ctrl_commit_taken;
  logic [              15:0] ingress_ctrl_config_count;
  logic [              15:0] filterbank_ctrl_config_count;
  logic                      chain_busy;
  logic                      ingress_ctrl_running;
  logic                      dedisp_ctrl_candidate_event;
  logic                      dedisp_ctrl_refused_event;
  logic [         RINGS-1:0] published_event_q;
  logic [         RINGS-1:0] ring_irq_q;
  logic [         RINGS-1:0] ring_irq_late_q;
  assign dma_ctrl_irq                 = fault == "ring_irq_late" ? ring_irq_late_q : ring_irq_q;
  assign ingress_ctrl_commit_taken    = 1'b0;
  assign ingress_ctrl_config_count    = '0;
  assign filterbank_ctrl_config_count = '0;
  assign chain_busy                   = 1'b0;
  assign ingress_ctrl_running         = 1'b0;
  assign dma_ctrl_published_event     = published_event_q;
  assign dma_ctrl_axi_error_event     = 1'b0;
  assign dma_ctrl_axi_halted          = 1'b0;
  assign dma_ctrl_dropped_event       = '0;
  assign fft_ctrl_overflow            = '0;
  assign dedisp_ctrl_candidate_event  = 1'b0;
  assign dedisp_ctrl_refused_event    = 1'b0;

  // REGISTER FILE
  logic   [31:0] registers        [logic   [APB_ADDR_W-1:0]];
  logic   [31:0] head             [RINGS];
  logic   [31:0] published        [RINGS];
  logic   [31:0] dropped          [RINGS];
  logic   [31:0] valid_cycles;
  logic          access_done;
  longint        cycle = 0;
  longint        start_cycle = -1;

  function automatic logic [31:0] read_register(logic [APB_ADDR_W-1:0] address);
    logic [APB_ADDR_W-1:0] stat;
    if (address == REG_ID) return ID_VALUE;
    if (address == REG_STATUS) return 32'h0;
    for (int r = 0; r < RINGS; r++) if (address == ring_head_address(r)) return head[r];
    if (stat_address("spectra", stat) && address == stat) return valid_cycles;
    for (int r = 0; r < RINGS; r++) begin
      if (stat_address($sformatf("published_ring%0d", r), stat) && address == stat)
        return published[r];
      if (stat_address($sformatf("dropped_ring%0d", r), stat) && address == stat) return dropped[r];
    end
    if (stat_address("axi_errors", stat) && address == stat) return 0;
    return registers.exists(address) ? registers[address] : 32'h0;
  endfunction

  function automatic logic [31:0] reg_value(logic [APB_ADDR_W-1:0] address);
    return registers.exists(address) ? registers[address] : 32'h0;
  endfunction

  logic ready_enable;

  always_ff @(posedge clk or negedge rst_sync_n)
    if (!rst_sync_n) ready_enable <= 1'b0;
    else ready_enable <= 1'b1;

  assign apb_pready  = ready_enable && apb_psel && apb_penable && !(fault == "hang" && cycle > 6000)
                     || (fault == "early_ready" && !rst_sync_n && apb_psel && apb_penable);
  assign apb_pslverr = 1'b0;
  assign apb_prdata = apb_psel ? read_register(apb_paddr) : 32'h0;

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      registers.delete();
      valid_cycles <= 0;
      start_cycle  <= -1;
      cycle        <= 0;
    end else begin
      cycle <= cycle + 1;
      if (adc_x_valid && adc_y_valid) valid_cycles <= valid_cycles + 1;
      if (apb_psel && apb_penable && apb_pready && apb_pwrite) begin
        registers[apb_paddr] = apb_pwdata;
        if (apb_paddr == SELF_START && apb_pwdata[0] && start_cycle < 0) start_cycle <= cycle;
      end
    end
  end

  // RECORD CONTENT
  function automatic logic [7:0] payload_byte(int unsigned ring, int unsigned index,
                                              int unsigned offset);
    return 8'((offset * 3 + index * 5 + ring * 11) % 251);
  endfunction

  function automatic logic [127:0] record_line(int unsigned ring, int unsigned index,
                                               int unsigned line, int unsigned drops);
    logic [127:0] value = '0;
    int unsigned length = RECORD_LENGTH[ring];
    if (line < 8) begin
      for (int w = 0; w < 4; w++) begin
        int unsigned word = line * 4 + w;
        logic [31:0] data;
        case (word)
          0: data = {HEADER_MAGIC, HEADER_VERSION, 8'(ring)};
          1: data = length;
          2: data = ring == 0 ? index * 16 : index;
          3: data = 32'h0;
          7: data = drops;
          default: data = index * 256 + word;
        endcase
        value[w*32+:32] = data;
      end
    end else begin
      for (int b = 0; b < 16; b++) begin
        int unsigned offset = (line - 8) * 16 + b;
        if (offset + HEADER_BYTES < length) value[b*8+:8] = payload_byte(ring, index, offset);
      end
    end
    if (fault == "corrupt" && ring == 0 && index == 3 && line == 20) value[5] = ~value[5];
    return value;
  endfunction

  // RING WRITER
  typedef struct {
    logic [63:0] address;
    int unsigned beats;
    int unsigned ring;
    int unsigned index;
    int unsigned first_line;
    int unsigned drops;
    bit          last_of_record;
    logic [31:0] record_end;
  } burst_t;

  burst_t             pending   [    $];
  burst_t             in_flight [    $];
  int unsigned        next_index[RINGS];
  int unsigned        ring_drops[RINGS];
  logic        [31:0] reserve   [RINGS];

  function automatic logic [63:0] ring_base(int unsigned ring);
    return {
      reg_value(ring_register(ring, RING_BASE_HI)), reg_value(ring_register(ring, RING_BASE_LO))
    };
  endfunction

  function automatic bit ring_enabled(int unsigned ring);
    logic [31:0] value = reg_value(ring_register(ring, RING_CONTROL));
    return value[0];
  endfunction

  function automatic logic [31:0] ring_size(int unsigned ring);
    return reg_value(ring_register(ring, RING_SIZE));
  endfunction

  // Cuts one record into bursts at 16 beats and at 4 KB boundaries
  function automatic void make_record(int unsigned ring, int unsigned index);
    int unsigned words = (RECORD_LENGTH[ring] + 15) / 16;
    logic [31:0] size = ring_size(ring);
    logic [31:0] tail = reg_value(ring_tail_address(ring));
    int unsigned free_words = ((tail - reserve[ring]) / 16 + size / 16 - 1) % (size / 16);
    int unsigned order[$];
    int unsigned skip = (fault == "skip" && ring == 1 && index == 5);
    if (words > free_words || skip) begin
      ring_drops[ring]++;
      dropped[ring] = dropped[ring] + 1;
      return;
    end
    for (int line = 8; line < words; line++) order.push_back(line);
    for (int line = 0; line < 8; line++) order.push_back(line);
    while (order.size() > 0) begin
      burst_t burst;
      int unsigned offset = (reserve[ring] + order[0] * 16) % size;
      int unsigned room = (4096 - offset % 4096) / 16;
      int unsigned segment_end = order[0] < 8 ? 8 : words;
      if (fault == "cross4k") room = 16;
      burst.beats = 1;
      while (burst.beats < 16 && burst.beats < room && order[0] + burst.beats < segment_end)
      burst.beats++;
      burst.address = ring_base(ring) + offset;
      burst.ring = ring;
      burst.index = index;
      burst.first_line = order[0];
      burst.drops = ring_drops[ring];
      burst.record_end = (reserve[ring] + words * 16) % size;
      for (int i = 0; i < burst.beats && order.size() > 0; i++) void'(order.pop_front());
      burst.last_of_record = order.size() == 0;
      pending.push_back(burst);
    end
    ring_drops[ring] = 0;
    reserve[ring] = (reserve[ring] + words * 16) % size;
  endfunction

  assign m_axi_awid    = '0;
  assign m_axi_awsize  = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'b0010;
  assign m_axi_awprot  = 3'b010;
  assign m_axi_awqos   = '0;
  assign m_axi_wstrb   = '1;
  assign m_axi_bready  = rst_sync_n;

  // Address, data and responses in one process, one burst at a time on W
  burst_t      current;
  burst_t      completed;
  int unsigned beat;
  bit          sending;

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      m_axi_awvalid <= 1'b0;
      m_axi_wvalid <= 1'b0;
      m_axi_wlast <= 1'b0;
      m_axi_awaddr <= '0;
      m_axi_awlen <= '0;
      m_axi_wdata <= '0;
      published_event_q <= '0;
      sending = 0;
      pending.delete();
      in_flight.delete();
      for (int r = 0; r < RINGS; r++) begin
        head[r]       = 0;
        reserve[r]    = 0;
        published[r]  = 0;
        dropped[r]    = 0;
        next_index[r] = 0;
        ring_drops[r] = 0;
      end
    end else begin
      // Record generation
      for (int r = 0; r < RINGS; r++)
      if (start_cycle >= 0 && ring_enabled(
              r
          ) && cycle == start_cycle + 1 + longint'(next_index[r]) * RECORD_PERIOD[r]) begin
        make_record(r, next_index[r]);
        next_index[r]++;
      end

      // Address and data
      if (m_axi_awvalid && m_axi_awready) begin
        m_axi_awvalid <= 1'b0;
        m_axi_wvalid  <= 1'b1;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wlast) begin
          m_axi_wvalid <= 1'b0;
          m_axi_wlast  <= 1'b0;
          sending = 0;
        end else begin
          beat++;
          m_axi_wdata <= record_line(
              current.ring, current.index, current.first_line + beat, current.drops
          );
          m_axi_wlast <= beat == current.beats - 1;
        end
      end
      if (!sending && !(m_axi_awvalid && !m_axi_awready) && pending.size() > 0
          && in_flight.size() < 32) begin
        current = pending.pop_front();
        in_flight.push_back(current);
        sending = 1;
        beat = 0;
        m_axi_awvalid <= 1'b1;
        m_axi_awaddr <= current.address;
        m_axi_awlen <= 8'(current.beats - 1);
        m_axi_wdata <= record_line(current.ring, current.index, current.first_line, current.drops);
        m_axi_wlast <= current.beats == 1;
      end

      // Responses publish a record after its header burst
      published_event_q <= '0;
      if (m_axi_bvalid && m_axi_bready && in_flight.size() > 0) begin
        completed = in_flight.pop_front();
        if (completed.last_of_record) begin
          head[completed.ring] = completed.record_end;
          published[completed.ring] = published[completed.ring] + 1;
          published_event_q[completed.ring] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n)
    if (!rst_sync_n) begin
      ring_irq_q      <= '0;
      ring_irq_late_q <= '0;
    end else begin
      ring_irq_q      <= published_event_q;
      ring_irq_late_q <= ring_irq_q;
    end

  assign m_axi_arvalid = 1'b0;
  assign m_axi_arid    = '0;
  assign m_axi_araddr  = '0;
  assign m_axi_arlen   = '0;
  assign m_axi_arsize  = '0;
  assign m_axi_arburst = '0;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = '0;
  assign m_axi_arprot  = '0;
  assign m_axi_arqos   = '0;
  assign m_axi_rready  = 1'b1;
  assign noise_diode   = fault == "diode" && cycle > 5000 && cycle < 5004;
  assign irq           = fault == "irq" && cycle > 5000 && cycle < 5004;

endmodule
