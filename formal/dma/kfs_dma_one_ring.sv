// One DMA ring and the shared write master, with the other ring's burst offers left free.
module kfs_dma_one_ring
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = 10,
    parameter int unsigned RING = 0,
    localparam int unsigned OTHER = 1 - RING,
    localparam int unsigned BEAT_W = (RING == RING_INTEGRATOR) ? DUMP_W : AXI_DATA_W
) (
    input logic clk,
    input logic rst_n,

    input kfs_ring_cfg_t    cfg,
    input kfs_record_ctrl_t src_ctrl,

    // OTHER RING
    input logic                  other_offer_valid,
    input logic [AXI_ADDR_W-1:0] other_offer_addr,
    input logic [           3:0] other_offer_len,
    input logic                  other_offer_header,
    input logic                  other_offer_last,
    input logic [           2:0] other_offer_header_word,
    input logic [AXI_DATA_W-1:0] other_read_data,
    input logic                  other_recovered,

    // AXI4 WRITE CHANNELS
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [           1:0] m_axi_bresp
);

  logic [       RINGS-1:0]                 offer_valid;
  logic [       RINGS-1:0][AXI_ADDR_W-1:0] offer_addr;
  logic [       RINGS-1:0][           3:0] offer_len;
  logic [       RINGS-1:0]                 offer_header;
  logic [       RINGS-1:0]                 offer_last;
  logic [       RINGS-1:0][           2:0] offer_header_word;
  logic [       RINGS-1:0]                 offer_accept;
  logic [       RINGS-1:0]                 read_valid;
  logic                                    read_header;
  logic [             2:0]                 read_header_word;
  logic [       RINGS-1:0][AXI_DATA_W-1:0] read_data;
  logic [       RINGS-1:0]                 publish;
  logic                                    error_hold;
  logic                                    flush;
  logic [       RINGS-1:0]                 recovered;
  logic                                    axi_error_event;
  logic [             5:0]                 outstanding;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [            31:0]                 head;
  logic                                    irq;
  logic                                    published_event;
  logic                                    dropped_event;
  logic [            15:0]                 fifo_occupancy;
  logic                                    fifo_write;
  logic [             2:0]                 fifo_write_count;
  logic                                    head_move;
  logic [            27:0]                 head_next;
  logic                                    ring_start;
  logic                                    burst_claim;
  logic [             4:0]                 burst_claim_count;
  logic [            15:0]                 fifo_unclaimed;
  logic                                    fifo_read;
  logic [    AXI_ID_W-1:0]                 m_axi_awid;
  logic [             2:0]                 m_axi_awsize;
  logic [             1:0]                 m_axi_awburst;
  logic                                    m_axi_awlock;
  logic [             3:0]                 m_axi_awcache;
  logic [             2:0]                 m_axi_awprot;
  logic [             3:0]                 m_axi_awqos;
  logic [  AXI_DATA_W-1:0]                 m_axi_wdata;
  logic [AXI_DATA_W/8-1:0]                 m_axi_wstrb;
  /* verilator lint_on UNUSEDSIGNAL */

  // RING UNDER PROOF
  kfs_dma_ring #(
      .LOG2_POINTS(LOG2_POINTS),
      .RING       (RING),
      .BEAT_W     (BEAT_W)
  ) u_ring (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (cfg),
      .src_ctrl            (src_ctrl),
      .src_data            ('0),
      .src_header          ('0),
      .error_hold          (error_hold),
      .flush               (flush),
      .recovered           (recovered[RING]),
      .offer_valid         (offer_valid[RING]),
      .offer_addr          (offer_addr[RING]),
      .offer_len           (offer_len[RING]),
      .offer_header        (offer_header[RING]),
      .offer_last          (offer_last[RING]),
      .offer_header_word   (offer_header_word[RING]),
      .offer_accept        (offer_accept[RING]),
      .read_valid          (read_valid[RING]),
      .read_header         (read_header),
      .read_header_word    (read_header_word),
      .read_data           (read_data[RING]),
      .publish             (publish[RING]),
      .head                (head),
      .irq                 (irq),
      .published_event     (published_event),
      .dropped_event       (dropped_event),
      .fifo_occupancy      (fifo_occupancy),
      .fifo_write          (fifo_write),
      .fifo_write_count    (fifo_write_count),
      .head_move           (head_move),
      .head_next           (head_next),
      .ring_start          (ring_start),
      .burst_claim         (burst_claim),
      .burst_claim_count   (burst_claim_count),
      .fifo_unclaimed_words(fifo_unclaimed),
      .fifo_read           (fifo_read)
  );

  // OTHER RING
  assign offer_valid[OTHER]       = other_offer_valid;
  assign offer_addr[OTHER]        = other_offer_addr;
  assign offer_len[OTHER]         = other_offer_len;
  assign offer_header[OTHER]      = other_offer_header;
  assign offer_last[OTHER]        = other_offer_last;
  assign offer_header_word[OTHER] = other_offer_header_word;
  assign read_data[OTHER]         = other_read_data;
  assign recovered[OTHER]         = other_recovered;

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
      .axi_error_event  (axi_error_event),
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
      .m_axi_bid        ('0),
      .m_axi_bresp      (m_axi_bresp)
  );

endmodule
