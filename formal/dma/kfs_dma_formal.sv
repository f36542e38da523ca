// Formal harness for kfs_dma at the smallest size with a free bus and free sources.
module kfs_dma_formal
  import kfs_pkg::*;
(
    input logic clk,

    input kfs_record_ctrl_t                        integrator_dma_ctrl,
    input kfs_dump_data_t                          integrator_dma_data,
    input kfs_header_t                             integrator_dma_header,
    input kfs_record_ctrl_t                        filterbank_dma_ctrl,
    input logic             [AXI_DATA_W-1:0]       filterbank_dma_data,
    input kfs_header_t                             filterbank_dma_header,
    input logic             [     RINGS-1:0][31:0] host_tail,
    input logic                                    m_axi_awready,
    input logic                                    m_axi_wready,
    input logic                                    m_axi_bvalid,
    input logic             [           1:0]       m_axi_bresp
);

  // RESET
  logic       rst_n = 1'b0;
  logic [1:0] reset_count = '0;

  always_ff @(posedge clk) begin
    if (reset_count != 2'd3) begin
      reset_count <= reset_count + 2'd1;
    end
    rst_n <= reset_count == 2'd3;
  end

  // RINGS
  // Both rings are 4 KB, enabled from reset, so every record splits at the ring end.
  kfs_ring_cfg_t [RINGS-1:0] ring;

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      ring[r].enable      = 1'b1;
      ring[r].base        = 52'(r + 1);
      ring[r].size        = 20'd1;
      ring[r].tail        = host_tail[r];
      ring[r].irq_count   = 16'd1;
      ring[r].irq_timeout = '0;
    end
  end

  logic [       RINGS-1:0][31:0] head;
  logic [       RINGS-1:0]       irq;
  logic [       RINGS-1:0]       published_event;
  logic [       RINGS-1:0]       dropped_event;
  logic                          axi_error_event;
  logic                          m_axi_awvalid;
  logic [    AXI_ID_W-1:0]       m_axi_awid;
  logic [  AXI_ADDR_W-1:0]       m_axi_awaddr;
  logic [             7:0]       m_axi_awlen;
  logic [             2:0]       m_axi_awsize;
  logic [             1:0]       m_axi_awburst;
  logic                          m_axi_awlock;
  logic [             3:0]       m_axi_awcache;
  logic [             2:0]       m_axi_awprot;
  logic [             3:0]       m_axi_awqos;
  logic                          m_axi_wvalid;
  logic [  AXI_DATA_W-1:0]       m_axi_wdata;
  logic [AXI_DATA_W/8-1:0]       m_axi_wstrb;
  logic                          m_axi_wlast;
  logic                          m_axi_bready;

  kfs_dma #(
      .LOG2_POINTS(10)
  ) u_dma (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ring                    (ring),
      .integrator_dma_ctrl     (integrator_dma_ctrl),
      .integrator_dma_data     (integrator_dma_data),
      .integrator_dma_header   (integrator_dma_header),
      .filterbank_dma_ctrl     (filterbank_dma_ctrl),
      .filterbank_dma_data     (filterbank_dma_data),
      .filterbank_dma_header   (filterbank_dma_header),
      .dma_ctrl_head           (head),
      .dma_ctrl_irq            (irq),
      .dma_ctrl_published_event(published_event),
      .dma_ctrl_dropped_event  (dropped_event),
      .dma_ctrl_axi_error_event(axi_error_event),
      .m_axi_awvalid           (m_axi_awvalid),
      .m_axi_awready           (m_axi_awready),
      .m_axi_awid              (m_axi_awid),
      .m_axi_awaddr            (m_axi_awaddr),
      .m_axi_awlen             (m_axi_awlen),
      .m_axi_awsize            (m_axi_awsize),
      .m_axi_awburst           (m_axi_awburst),
      .m_axi_awlock            (m_axi_awlock),
      .m_axi_awcache           (m_axi_awcache),
      .m_axi_awprot            (m_axi_awprot),
      .m_axi_awqos             (m_axi_awqos),
      .m_axi_wvalid            (m_axi_wvalid),
      .m_axi_wready            (m_axi_wready),
      .m_axi_wdata             (m_axi_wdata),
      .m_axi_wstrb             (m_axi_wstrb),
      .m_axi_wlast             (m_axi_wlast),
      .m_axi_bvalid            (m_axi_bvalid),
      .m_axi_bready            (m_axi_bready),
      .m_axi_bid               ('0),
      .m_axi_bresp             (m_axi_bresp)
  );

  // BUS MODEL
  // The slave answers only bursts whose last data beat it has taken.
  logic [6:0] accepted;  // AW handshakes not yet answered
  logic [6:0] completed;  // bursts with WLAST taken, not yet answered
  logic       b_fire;
  logic       aw_fire;
  logic       w_last_fire;

  assign aw_fire     = m_axi_awvalid && m_axi_awready;
  assign w_last_fire = m_axi_wvalid && m_axi_wready && m_axi_wlast;
  assign b_fire      = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted  <= '0;
      completed <= '0;
    end else begin
      accepted  <= accepted + 7'(aw_fire) - 7'(b_fire);
      completed <= completed + 7'(w_last_fire) - 7'(b_fire);
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!m_axi_bvalid || completed != 0);
    end
  end

  // The host holds one aligned tail inside the ring, so the ring fills up
  logic [RINGS-1:0][31:0] tail_first;

  always_ff @(posedge clk) begin
    tail_first <= host_tail;
    if (reset_count != 2'd0) begin
      assume (host_tail == tail_first);
    end
  end

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      assume (host_tail[r] < 32'd4096 && host_tail[r][3:0] == 4'd0);
    end
  end

`ifdef DMA_FORMAL_NARROW
  // The narrow environment keeps ring 0 idle and the bus ready, so that whole
  // ring 1 records reach publication inside the bound.
  always_comb begin
    assume (!integrator_dma_ctrl.valid && !integrator_dma_ctrl.abort);
    assume (m_axi_awready && m_axi_wready);
    assume (filterbank_dma_ctrl.length == 24'd144);
  end
`endif

  // Sources keep lengths small so records finish inside the bound. Data and
  // headers are held at zero because no property reads them, which keeps the
  // solver off the wide datapath.
  always_comb begin
    assume (integrator_dma_data == '0);
    assume (filterbank_dma_data == '0);
    assume (integrator_dma_header == '0);
    assume (filterbank_dma_header == '0);
    assume (integrator_dma_ctrl.length <= 24'd512);
    assume (filterbank_dma_ctrl.length <= 24'd512);
  end

  // PROPERTIES
  logic [     RINGS-1:0][31:0] head_q;
  logic                        b_okay_q;
  logic                        aw_hold_q;
  logic [AXI_ADDR_W-1:0]       aw_addr_q;
  logic [           7:0]       aw_len_q;
  logic                        rst_q;

  always_ff @(posedge clk) begin
    head_q    <= head;
    b_okay_q  <= b_fire && !m_axi_bresp[1];
    aw_hold_q <= m_axi_awvalid && !m_axi_awready;
    aw_addr_q <= m_axi_awaddr;
    aw_len_q  <= m_axi_awlen;
    rst_q     <= rst_n;
  end

  always_ff @(posedge clk) begin
    if (rst_n && rst_q) begin
      // Outstanding-write tracking
      assert (accepted <= 7'(AXI_OUTSTANDING_MAX));
      assert (u_dma.outstanding >= 6'(accepted));

      // Record atomicity: head moves only on an OKAY response, and every
      // publication follows one
      for (int r = 0; r < RINGS; r++) begin
        if (head[r] != head_q[r]) begin
          assert (b_okay_q || head[r] == host_tail[r]);
        end
        if (published_event[r]) begin
          assert (b_okay_q);
        end
        assert (head[r][3:0] == 4'd0);
        assert (head[r] < 32'd4096);
      end

      // Address channel
      if (aw_hold_q) begin
        assert (m_axi_awvalid && m_axi_awaddr == aw_addr_q && m_axi_awlen == aw_len_q);
      end
      if (m_axi_awvalid) begin
        assert (13'(m_axi_awaddr[11:0]) + ((13'(m_axi_awlen) + 13'd1) << 4) <= 13'd4096);
      end
    end
    if (!rst_n) begin
      assert (!m_axi_awvalid && !m_axi_wvalid);
    end
  end

`ifdef DMA_FORMAL_REACH
  // Expected to fail: the trace shows a publication inside the bound of the
  // narrow proof.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!published_event[1]);
    end
  end
`endif

endmodule
