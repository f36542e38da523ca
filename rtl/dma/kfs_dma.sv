// Output DMA from the two record streams into two host rings over AXI4.
module kfs_dma
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    input kfs_ring_cfg_t [RINGS-1:0] ring,

    // RECORD STREAMS
    input kfs_record_ctrl_t                  integrator_dma_ctrl,
    input kfs_dump_data_t                    integrator_dma_data,
    input kfs_header_t                       integrator_dma_header,
    input kfs_record_ctrl_t                  filterbank_dma_ctrl,
    input logic             [AXI_DATA_W-1:0] filterbank_dma_data,
    input kfs_header_t                       filterbank_dma_header,

    // TO CONTROL
    output logic [RINGS-1:0][31:0] dma_ctrl_head,
    output logic [RINGS-1:0]       dma_ctrl_irq,
    output logic [RINGS-1:0]       dma_ctrl_published_event,
    output logic [RINGS-1:0]       dma_ctrl_dropped_event,
    output logic                   dma_ctrl_axi_error_event,
    output logic                   dma_ctrl_axi_halted,

    // AXI4 WRITE CHANNELS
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
    input  logic [             1:0] m_axi_bresp
);

  // RING TO BUS
  logic [RINGS-1:0]                 offer_valid;
  logic [RINGS-1:0][AXI_ADDR_W-1:0] offer_addr;
  logic [RINGS-1:0][           3:0] offer_len;
  logic [RINGS-1:0]                 offer_header;
  logic [RINGS-1:0]                 offer_last;
  logic [RINGS-1:0][           2:0] offer_header_word;
  logic [RINGS-1:0]                 offer_accept;
  logic [RINGS-1:0]                 read_valid;
  logic                             read_header;
  logic [      2:0]                 read_header_word;
  logic [RINGS-1:0][AXI_DATA_W-1:0] read_data;
  logic [RINGS-1:0]                 publish;
  logic                             error_hold;
  logic                             flush;
  logic [RINGS-1:0]                 recovered;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [      5:0]                 outstanding;  // read only by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  // CHECKER VIEW
  // Read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RINGS-1:0][          15:0] fifo_occupancy;
  logic [RINGS-1:0]                 fifo_write;
  logic [RINGS-1:0][           2:0] fifo_write_count;
  logic [RINGS-1:0]                 head_move;
  logic [RINGS-1:0][          27:0] head_next;
  logic [RINGS-1:0]                 ring_start;
  logic [RINGS-1:0]                 burst_claim;
  logic [RINGS-1:0][           4:0] burst_claim_count;
  logic [RINGS-1:0][          15:0] fifo_unclaimed;
  logic [RINGS-1:0]                 fifo_read;
  /* verilator lint_on UNUSEDSIGNAL */

  // RING 0, INTEGRATOR
  typedef logic [$clog2(
((5 * (1 << LOG2_POINTS) / 128 > 64) ? 5 * (1 << LOG2_POINTS) / 128 : 64) + 1
)-1:0] kfs_dma_ring_count0_t;
  typedef logic [$clog2(
(((1 << LOG2_POINTS) / 128 > 128) ? (1 << LOG2_POINTS) / 128 : 128) + 1
)-1:0] kfs_dma_ring_count1_t;
  kfs_dma_ring_count0_t occupancy0;
  kfs_dma_ring_count1_t occupancy1;
  kfs_dma_ring_count0_t unclaimed0;
  kfs_dma_ring_count1_t unclaimed1;

  kfs_dma_ring #(
      .LOG2_POINTS(LOG2_POINTS),
      .RING       (RING_INTEGRATOR),
      .BEAT_W     (DUMP_W)
  ) u_ring0 (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (ring[0]),
      .src_ctrl            (integrator_dma_ctrl),
      .src_data            (integrator_dma_data),
      .src_header          (integrator_dma_header),
      .error_hold          (error_hold),
      .flush               (flush),
      .recovered           (recovered[0]),
      .offer_valid         (offer_valid[0]),
      .offer_addr          (offer_addr[0]),
      .offer_len           (offer_len[0]),
      .offer_header        (offer_header[0]),
      .offer_last          (offer_last[0]),
      .offer_header_word   (offer_header_word[0]),
      .offer_accept        (offer_accept[0]),
      .read_valid          (read_valid[0]),
      .read_header         (read_header),
      .read_header_word    (read_header_word),
      .read_data           (read_data[0]),
      .publish             (publish[0]),
      .head                (dma_ctrl_head[0]),
      .irq                 (dma_ctrl_irq[0]),
      .published_event     (dma_ctrl_published_event[0]),
      .dropped_event       (dma_ctrl_dropped_event[0]),
      .fifo_occupancy      (occupancy0),
      .fifo_write          (fifo_write[0]),
      .fifo_write_count    (fifo_write_count[0]),
      .head_move           (head_move[0]),
      .head_next           (head_next[0]),
      .ring_start          (ring_start[0]),
      .burst_claim         (burst_claim[0]),
      .burst_claim_count   (burst_claim_count[0]),
      .fifo_unclaimed_words(unclaimed0),
      .fifo_read           (fifo_read[0])
  );

  // RING 1, FILTERBANK
  kfs_dma_ring #(
      .LOG2_POINTS(LOG2_POINTS),
      .RING       (RING_FILTERBANK),
      .BEAT_W     (AXI_DATA_W)
  ) u_ring1 (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (ring[1]),
      .src_ctrl            (filterbank_dma_ctrl),
      .src_data            (filterbank_dma_data),
      .src_header          (filterbank_dma_header),
      .error_hold          (error_hold),
      .flush               (flush),
      .recovered           (recovered[1]),
      .offer_valid         (offer_valid[1]),
      .offer_addr          (offer_addr[1]),
      .offer_len           (offer_len[1]),
      .offer_header        (offer_header[1]),
      .offer_last          (offer_last[1]),
      .offer_header_word   (offer_header_word[1]),
      .offer_accept        (offer_accept[1]),
      .read_valid          (read_valid[1]),
      .read_header         (read_header),
      .read_header_word    (read_header_word),
      .read_data           (read_data[1]),
      .publish             (publish[1]),
      .head                (dma_ctrl_head[1]),
      .irq                 (dma_ctrl_irq[1]),
      .published_event     (dma_ctrl_published_event[1]),
      .dropped_event       (dma_ctrl_dropped_event[1]),
      .fifo_occupancy      (occupancy1),
      .fifo_write          (fifo_write[1]),
      .fifo_write_count    (fifo_write_count[1]),
      .head_move           (head_move[1]),
      .head_next           (head_next[1]),
      .ring_start          (ring_start[1]),
      .burst_claim         (burst_claim[1]),
      .burst_claim_count   (burst_claim_count[1]),
      .fifo_unclaimed_words(unclaimed1),
      .fifo_read           (fifo_read[1])
  );

  assign fifo_occupancy[0] = 16'(occupancy0);
  assign fifo_occupancy[1] = 16'(occupancy1);
  assign fifo_unclaimed[0] = 16'(unclaimed0);
  assign fifo_unclaimed[1] = 16'(unclaimed1);

  // BUS
  kfs_dma_axi_write u_axi_write (
      .clk              (clk),
      .rst_n            (rst_n),
      .offer_valid      (offer_valid),
      .offer_addr       (offer_addr),
      .offer_len        (offer_len),
      .offer_header     (offer_header),
      .offer_last       (offer_last),
      .offer_header_word(offer_header_word),
      .offer_accept     (offer_accept),
      .read_valid       (read_valid),
      .read_header      (read_header),
      .read_header_word (read_header_word),
      .read_data        (read_data),
      .publish          (publish),
      .error_hold       (error_hold),
      .flush            (flush),
      .recovered        (recovered),
      .axi_error_event  (dma_ctrl_axi_error_event),
      .halted           (dma_ctrl_axi_halted),
      .outstanding      (outstanding),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awqos      (m_axi_awqos),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp)
  );

endmodule
