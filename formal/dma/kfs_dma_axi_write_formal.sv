// Formal harness for the DMA write master with free burst offers and a free AXI slave.
module kfs_dma_axi_write_formal
  import kfs_pkg::*;
(
    input logic clk,
    input logic reset_request,

    input logic [   RINGS-1:0]                 offer_valid,
    input logic [   RINGS-1:0][AXI_ADDR_W-1:0] offer_addr,
    input logic [   RINGS-1:0][           3:0] offer_len,
    input logic [   RINGS-1:0]                 offer_header,
    input logic [   RINGS-1:0]                 offer_last,
    input logic [   RINGS-1:0][           2:0] offer_header_word,
    input logic [   RINGS-1:0][AXI_DATA_W-1:0] read_data,
    input logic [   RINGS-1:0]                 recovered,
    input logic                                m_axi_awready,
    input logic                                m_axi_wready,
    input logic                                m_axi_bvalid,
    input logic [AXI_ID_W-1:0]                 m_axi_bid,
    input logic [         1:0]                 m_axi_bresp
);

  // RESET
  // The harness starts in reset, and after that a reset may fall in any cycle.
  logic rst_n;
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started && !reset_request;

  logic [       RINGS-1:0] offer_accept;
  logic [       RINGS-1:0] read_valid;
  logic                    read_header;
  logic [             2:0] read_header_word;
  logic [       RINGS-1:0] publish;
  logic                    error_hold;
  logic                    flush;
  logic                    axi_error_event;
  logic                    halted;
  logic [             5:0] outstanding;
  logic                    m_axi_awvalid;
  logic [    AXI_ID_W-1:0] m_axi_awid;
  logic [  AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [             7:0] m_axi_awlen;
  logic [             2:0] m_axi_awsize;
  logic [             1:0] m_axi_awburst;
  logic                    m_axi_awlock;
  logic [             3:0] m_axi_awcache;
  logic [             2:0] m_axi_awprot;
  logic [             3:0] m_axi_awqos;
  logic                    m_axi_wvalid;
  logic [  AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_DATA_W/8-1:0] m_axi_wstrb;
  logic                    m_axi_wlast;
  logic                    m_axi_bready;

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
      .halted           (halted),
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

  // BUS COUNTS
  // The slave is free and may break the AXI4 response rules. A response is
  // legal when the oldest waiting burst had its AW and WLAST handshakes in
  // earlier cycles, with BID 0 and BRESP not EXOKAY. The first other response
  // halts the design, and from then on no response answers a burst.
  logic       aw_fire;
  logic       w_last_fire;
  logic       b_fire;
  logic       b_legal;
  logic       b_protocol_error;
  logic       b_error;
  logic [6:0] accepted;  // AW handshakes minus legal responses
  logic [6:0] completed;  // WLAST handshakes minus legal responses
  logic       tainted;  // an error came since the last flush
  logic       halted_seen;
  logic       halted_past;
  logic       awvalid_past;
  logic       event_expected;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_last_fire = m_axi_wvalid && m_axi_wready && m_axi_wlast;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign b_legal = b_fire && !halted_seen && accepted != 0 && completed != 0 && m_axi_bid == '0
                 && m_axi_bresp != 2'b01;
  assign b_protocol_error = b_fire && !halted_seen && !b_legal;
  assign b_error = (b_legal && m_axi_bresp[1]) || b_protocol_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted       <= '0;
      completed      <= '0;
      tainted        <= 1'b0;
      halted_seen    <= 1'b0;
      halted_past    <= 1'b0;
      awvalid_past   <= 1'b0;
      event_expected <= 1'b0;
    end else begin
      accepted  <= accepted + 7'(aw_fire) - 7'(b_legal);
      completed <= completed + 7'(w_last_fire) - 7'(b_legal);
      if (b_error) begin
        tainted <= 1'b1;
      end else if (flush) begin
        tainted <= 1'b0;
      end
      if (b_protocol_error) begin
        halted_seen <= 1'b1;
      end
      halted_past    <= halted_seen;
      awvalid_past   <= m_axi_awvalid;
      event_expected <= b_error;
    end
  end

  // RESPONSE ORDER
  // The harness keeps its own queue of the ring and last flag of every burst
  // it saw accepted, to check that a publication answers a record's last burst.
  typedef struct packed {
    logic ring;
    logic last;
  } burst_tag_t;

  burst_tag_t        offer_tag;
  burst_tag_t        address_tag_q;
  burst_tag_t [31:0] tag_queue_q;
  logic       [ 4:0] tag_wr_q;
  logic       [ 4:0] tag_rd_q;
  burst_tag_t        tag_head;

  always_comb begin
    offer_tag.ring = offer_accept[1];
    offer_tag.last = offer_last[offer_accept[1]];
  end

  assign tag_head = tag_queue_q[tag_rd_q];

  always_ff @(posedge clk) begin
    if (|offer_accept) begin
      address_tag_q <= offer_tag;
    end
    if (aw_fire) begin
      tag_queue_q[tag_wr_q] <= address_tag_q;
    end
    if (!rst_n) begin
      tag_wr_q <= '0;
      tag_rd_q <= '0;
    end else begin
      tag_wr_q <= tag_wr_q + 5'(aw_fire);
      tag_rd_q <= tag_rd_q + 5'(b_legal);
    end
  end

  // WRITE ENGINE VIEW
  // Bursts accepted on AW whose WLAST has not been sent yet. The read pipeline
  // is RAM_READ_LATENCY stages long, and OUT_DEPTH is the write master's own
  // output queue depth.
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int unsigned OUT_COUNT_W = OUT_PTR_W + 1;

  logic [            6:0] lasts_waiting;
  logic [            5:0] queued;
  logic [OUT_COUNT_W-1:0] inflight;
  logic [            5:0] responses_due;

  always_comb begin
    queued = u_axi_write.write_wr_ptr_q - u_axi_write.write_rd_ptr_q;
    responses_due = u_axi_write.response_wr_ptr_q - u_axi_write.response_rd_ptr_q;
    lasts_waiting = 7'(queued) + 7'(u_axi_write.burst_active_q);
    inflight = '0;
    for (int i = 0; i < RAM_READ_LATENCY; i++) begin
      inflight = inflight + OUT_COUNT_W'(u_axi_write.inflight_valid_q[i]);
      if (u_axi_write.inflight_valid_q[i] && u_axi_write.inflight_last_q[i]) begin
        lasts_waiting = lasts_waiting + 7'd1;
      end
    end
    for (int i = 0; i < OUT_DEPTH; i++) begin
      if (OUT_COUNT_W'(i) < u_axi_write.out_count_q
          && u_axi_write.out_last_q[OUT_PTR_W'(u_axi_write.out_rd_ptr_q + OUT_PTR_W'(i))]) begin
        lasts_waiting = lasts_waiting + 7'd1;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      // Outstanding-write tracking, exact up to the halt and never below zero
      assert (accepted <= 7'(AXI_OUTSTANDING_MAX));
      assert (outstanding <= 6'(AXI_OUTSTANDING_MAX));
      assert (7'(outstanding) == accepted + 7'(m_axi_awvalid));
      assert (u_axi_write.b_answer == b_legal);
      assert (!u_axi_write.b_answer || (outstanding != 0 && accepted != 0));
      assert (completed <= accepted);

      // Publication and recovery
      for (int r = 0; r < RINGS; r++) begin
        if (publish[r]) begin
          assert (b_legal && !m_axi_bresp[1] && !tainted);
          assert (tag_head.ring == 1'(r) && tag_head.last);
        end
      end
      assert (!(publish[0] && publish[1]));
      if (tainted) begin
        assert (offer_accept == '0);
      end
      if (flush) begin
        assert ((accepted == 0 || halted_seen) && !m_axi_awvalid && !m_axi_wvalid
                && lasts_waiting == 0);
      end

      // Halt after a protocol error
      assert (axi_error_event == event_expected);
      assert (halted == halted_seen);
      if (halted_seen || b_protocol_error) begin
        assert (publish == '0);
      end
      if (halted_seen) begin
        assert (offer_accept == '0 && u_axi_write.error_q != 2'd0);
      end
      if (halted_past && !awvalid_past) begin
        assert (!m_axi_awvalid);
      end

      // Invariants of the write engine
      assert (tag_wr_q == u_axi_write.response_wr_ptr_q[4:0]);
      assert (tag_rd_q == u_axi_write.response_rd_ptr_q[4:0]);
      if (m_axi_awvalid) begin
        assert (address_tag_q.ring == u_axi_write.aw_entry_q.ring
                && address_tag_q.last == u_axi_write.aw_last_q);
      end
      for (int i = 0; i < 32; i++) begin
        if (5'(i) - tag_rd_q < 5'(accepted) || accepted == 32) begin
          assert (tag_queue_q[i].ring == u_axi_write.response_queue_q[i].ring
                  && tag_queue_q[i].last == u_axi_write.response_queue_q[i].last);
        end
      end
      if (!halted_seen) begin
        assert (tainted == (u_axi_write.error_q == 2'd1 || u_axi_write.error_q == 2'd2));
      end
      assert (u_axi_write.halted_q == halted_seen);
      assert (7'(u_axi_write.completed_q) == completed);
      assert (u_axi_write.completed_any_q == (completed != 0));
      assert (u_axi_write.response_empty_q == (accepted == 0));
      assert (u_axi_write.write_wr_ptr_q == u_axi_write.response_wr_ptr_q);
      assert (7'(responses_due) == accepted);
      assert (accepted - completed == lasts_waiting);
      assert (5'(u_axi_write.out_count_q) + 5'(inflight) <= 5'(OUT_DEPTH));
      assert (u_axi_write.out_wr_ptr_q - u_axi_write.out_rd_ptr_q
              == u_axi_write.out_count_q[OUT_PTR_W-1:0]);
      if (u_axi_write.error_q[1]) begin
        assert ((accepted == 0 || halted_seen) && !m_axi_awvalid && lasts_waiting == 0
                && !m_axi_wvalid);
      end
    end
  end

`ifdef DMA_FORMAL_COVER
  // REACHABILITY
  logic recovered_once;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recovered_once <= 1'b0;
    end else if (flush) begin
      recovered_once <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (publish[0] && !m_axi_awready);
      cover (publish[1] && recovered_once);
      cover (b_error && accepted == 7'd2);
      cover (halted_seen && m_axi_awvalid && m_axi_awready && u_axi_write.error_q == 2'd1);
      cover (halted_seen && w_last_fire && accepted == 7'd2);
      cover (b_protocol_error && tainted && accepted == 7'd2);
    end
  end
`endif

endmodule
