// Formal harness for kfs_dma at the smallest size with a free bus and free sources.
`ifndef DMA_FORMAL_LENGTH_MAX
`define DMA_FORMAL_LENGTH_MAX 512
`endif

module kfs_dma_formal
  import kfs_pkg::*;
(
    input logic clk,

    input kfs_record_ctrl_t                   integrator_dma_ctrl,
    input kfs_record_ctrl_t                   filterbank_dma_ctrl,
    input logic             [RINGS-1:0][31:0] host_tail,
    input logic             [RINGS-1:0]       host_enable,
    input logic             [RINGS-1:0]       host_base_choice,
    input logic             [RINGS-1:0]       host_size_choice,
    input logic             [RINGS-1:0][11:0] watch_choice,
    input logic                               m_axi_awready,
    input logic                               m_axi_wready,
    input logic                               m_axi_bvalid,
    input logic             [      1:0]       m_axi_bresp,
    input logic             [      4:0]       watch_slot,

    // Offers of the ring left free when only one ring is instantiated
    input logic                  other_offer_valid,
    input logic [AXI_ADDR_W-1:0] other_offer_addr,
    input logic [           3:0] other_offer_len,
    input logic                  other_offer_header,
    input logic                  other_offer_last,
    input logic [           2:0] other_offer_header_word,
    input logic [AXI_DATA_W-1:0] other_read_data,
    input logic                  other_recovered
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
  // The host sets and clears each ring's enable at will. Ring r lies at
  // 4 KB page 4r+1 or 4r+3 and is 4 KB or 8 KB, so the two rings never
  // overlap, records wrap at the ring end and bursts split there.
  kfs_ring_cfg_t [RINGS-1:0] ring;

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      ring[r].enable      = host_enable[r];
      ring[r].base        = 52'(4 * r + 1 + 2 * int'(host_base_choice[r]));
      ring[r].size        = 20'(1 + int'(host_size_choice[r]));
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

`ifdef DMA_FORMAL_ONE_RING
  // Only the ring under proof is built. The other ring is replaced by free
  // burst offers, which include every offer the real ring can make.
  localparam int unsigned ONE_RING = `DMA_FORMAL_ONE_RING;
  localparam int unsigned WATCH_RING = ONE_RING;
  localparam logic [RINGS-1:0] CHECKED = RINGS'(1 << ONE_RING);

  kfs_dma_one_ring #(
      .LOG2_POINTS(10),
      .RING       (ONE_RING)
  ) u_dma (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg                    (ring[ONE_RING]),
      .src_ctrl               (ONE_RING == 0 ? integrator_dma_ctrl : filterbank_dma_ctrl),
      .other_offer_valid      (other_offer_valid),
      .other_offer_addr       (other_offer_addr),
      .other_offer_len        (other_offer_len),
      .other_offer_header     (other_offer_header),
      .other_offer_last       (other_offer_last),
      .other_offer_header_word(other_offer_header_word),
      .other_read_data        (other_read_data),
      .other_recovered        (other_recovered),
      .m_axi_awvalid          (m_axi_awvalid),
      .m_axi_awready          (m_axi_awready),
      .m_axi_awaddr           (m_axi_awaddr),
      .m_axi_awlen            (m_axi_awlen),
      .m_axi_wvalid           (m_axi_wvalid),
      .m_axi_wready           (m_axi_wready),
      .m_axi_wlast            (m_axi_wlast),
      .m_axi_bvalid           (m_axi_bvalid),
      .m_axi_bready           (m_axi_bready),
      .m_axi_bresp            (m_axi_bresp)
  );

  always_comb begin
    head = '0;
    head[ONE_RING] = u_dma.head;
  end
`else
  // Both rings are checked, and the record properties follow the ring
  // named by DMA_FORMAL_RECORD_RING
`ifdef DMA_FORMAL_RECORD_RING
  localparam int unsigned WATCH_RING = `DMA_FORMAL_RECORD_RING;
`else
  localparam int unsigned WATCH_RING = 0;
`endif
  localparam logic [RINGS-1:0] CHECKED = '1;

  kfs_dma #(
      .LOG2_POINTS(10)
  ) u_dma (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ring                    (ring),
      .integrator_dma_ctrl     (integrator_dma_ctrl),
      .integrator_dma_data     ('0),
      .integrator_dma_header   ('0),
      .filterbank_dma_ctrl     (filterbank_dma_ctrl),
      .filterbank_dma_data     ('0),
      .filterbank_dma_header   ('0),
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
`endif

  // BUS MODEL
  // The slave answers only bursts whose last data beat it has taken.
  logic [6:0] accepted;  // AW handshakes not yet answered
  logic [6:0] completed;  // bursts with WLAST taken, not yet answered
  logic       b_fire;
  logic       b_okay;
  logic       aw_fire;
  logic       w_last_fire;

  assign aw_fire     = m_axi_awvalid && m_axi_awready;
  assign w_last_fire = m_axi_wvalid && m_axi_wready && m_axi_wlast;
  assign b_fire      = m_axi_bvalid && m_axi_bready;
  assign b_okay      = b_fire && !m_axi_bresp[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted  <= '0;
      completed <= '0;
    end else begin
      accepted  <= accepted + 7'(aw_fire) - 7'(b_fire);
      completed <= completed + 7'(w_last_fire) - 7'(b_fire);
    end
  end

  // HOST
  // The host keeps each tail aligned and inside the ring. The registers
  // refuse base and size while enable is set, so the host changes them only
  // while enable is 0, in this cycle and the one before. In the system task
  // the host moves a tail only up to the published head while the ring is
  // enabled.
  logic [RINGS-1:0][31:0] tail_q;
  logic [RINGS-1:0]       host_enable_q;
  logic [RINGS-1:0]       base_choice_q;
  logic [RINGS-1:0]       size_choice_q;

  always_ff @(posedge clk) begin
    tail_q        <= host_tail;
    host_enable_q <= host_enable;
    base_choice_q <= host_base_choice;
    size_choice_q <= host_size_choice;
  end

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      assume (host_tail[r] < (32'd4096 << host_size_choice[r]) && host_tail[r][3:0] == 4'd0);
      if ((reset_count != 2'd0 || rst_n) && (host_enable[r] || host_enable_q[r])) begin
        assume (host_base_choice[r] == base_choice_q[r] && host_size_choice[r] == size_choice_q[r]);
      end
`ifndef DMA_FORMAL_SLOT
      if (reset_count == 2'd3 && (host_enable[r] || host_enable_q[r])) begin
        assume (host_tail[r] == tail_q[r] || host_tail[r] == head[r]);
      end
`endif
    end
  end

  // SOURCES
  // Records are short, so that whole records pass inside the bound. Data and
  // headers are tied to zero at the instance because no property reads them,
  // which keeps the solver off the wide datapath.
  always_comb begin
    assume (integrator_dma_ctrl.length <= 24'(`DMA_FORMAL_LENGTH_MAX));
    assume (filterbank_dma_ctrl.length <= 24'(`DMA_FORMAL_LENGTH_MAX));
  end

  // SLAVE
  // A response follows the last data beat of its burst, and is held with its
  // code until it is taken.
  logic       b_hold_q;
  logic [1:0] b_resp_q;

  always_ff @(posedge clk) begin
    b_hold_q <= rst_n && m_axi_bvalid && !m_axi_bready;
    b_resp_q <= m_axi_bresp;
  end

  always_comb begin
    if (rst_n) begin
      assume (!m_axi_bvalid || completed != 0);
      assume (m_axi_bresp != 2'b01);  // no EXOKAY, AWLOCK is 0
      if (b_hold_q) begin
        assume (m_axi_bvalid && m_axi_bresp == b_resp_q);
      end
    end
  end

  // RING VIEW
  `include "kfs_dma_ring_view.svh"

  logic [RINGS-1:0] publish;
  logic [RINGS-1:0] ring_start;

  // The free ring's view repeats the ring under proof, and no property reads it
`ifdef DMA_FORMAL_ONE_RING
  `KFS_DMA_RING_VIEW(ONE_RING, u_dma.u_ring)
  `KFS_DMA_RING_VIEW(1 - ONE_RING, u_dma.u_ring)

  assign publish    = {RINGS{u_dma.u_ring.publish}};
  assign ring_start = {RINGS{u_dma.u_ring.start_ring}};
`else
  `KFS_DMA_RING_VIEW(0, u_dma.u_ring0)
  `KFS_DMA_RING_VIEW(1, u_dma.u_ring1)

  assign publish    = {u_dma.u_ring1.publish, u_dma.u_ring0.publish};
  assign ring_start = {u_dma.u_ring1.start_ring, u_dma.u_ring0.start_ring};
`endif
  `undef KFS_DMA_RING_VIEW

  // Registers and ring copies of the cycle before, the registers taken from
  // the host's choices so that the induction cannot part them
  logic [RINGS-1:0][           27:0] register_size_q;
  logic [RINGS-1:0][AXI_ADDR_W-1:12] register_base_q;
  logic [RINGS-1:0][           27:0] copy_size_q;
  logic [RINGS-1:0][AXI_ADDR_W-1:12] copy_base_q;
  logic [RINGS-1:0]                  ring_idle_q;

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      register_size_q[r] = {20'(1 + int'(size_choice_q[r])), 8'b0};
      register_base_q[r] = 52'(4 * r + 1 + 2 * int'(base_choice_q[r]));
    end
  end

  always_ff @(posedge clk) begin
    copy_size_q <= size_words;
    copy_base_q <= ring_base;
    ring_idle_q <= ring_idle;
  end

  // Internals of the ring whose records are followed
  logic        watch_enable;
  logic        watch_active;
  logic        watch_reload_s1;
  logic        watch_reload_s2;
  logic [27:0] watch_tail_words;
  logic [20:0] watch_length_words;
  logic [ 8:0] watch_boundary;
  logic [27:0] watch_position;

  `define KFS_WATCH_INTERNALS(RING) \
    assign watch_enable       = RING.enable_q; \
    assign watch_active       = RING.active_q; \
    assign watch_reload_s1    = RING.u_ingest.reload_s1_q; \
    assign watch_reload_s2    = RING.u_ingest.reload_s2_q; \
    assign watch_tail_words   = RING.tail_words_q; \
    assign watch_length_words = RING.u_ingest.length_words_s1; \
    assign watch_boundary     = RING.boundary_q; \
    assign watch_position     = RING.position_q;

`ifdef DMA_FORMAL_ONE_RING
  `KFS_WATCH_INTERNALS(u_dma.u_ring)
`else
  if (WATCH_RING == 0) begin : g_watch_ring0
    `KFS_WATCH_INTERNALS(u_dma.u_ring0)
  end else begin : g_watch_ring1
    `KFS_WATCH_INTERNALS(u_dma.u_ring1)
  end
`endif
  `undef KFS_WATCH_INTERNALS

  // WRITE MASTER VIEW
  logic [ 1:0] error_state;
  logic [ 5:0] write_wr_ptr;
  logic [ 5:0] write_rd_ptr;
  logic [ 5:0] response_wr_ptr;
  logic [ 5:0] response_rd_ptr;
  logic [31:0] response_ring;
  logic [31:0] response_last;
  logic        aw_ring;
  logic        aw_last;
  logic [ 5:0] responses_due;
  logic [ 5:0] queued;
  logic [ 6:0] lasts_waiting;
  logic [ 3:0] inflight;

  assign error_state     = u_dma.u_axi_write.error_q;
  assign write_wr_ptr    = u_dma.u_axi_write.write_wr_ptr_q;
  assign write_rd_ptr    = u_dma.u_axi_write.write_rd_ptr_q;
  assign response_wr_ptr = u_dma.u_axi_write.response_wr_ptr_q;
  assign response_rd_ptr = u_dma.u_axi_write.response_rd_ptr_q;
  assign aw_ring         = u_dma.u_axi_write.aw_entry_q.ring;
  assign aw_last         = u_dma.u_axi_write.aw_last_q;
  assign responses_due   = response_wr_ptr - response_rd_ptr;
  assign queued          = write_wr_ptr - write_rd_ptr;

  always_comb begin
    for (int i = 0; i < AXI_OUTSTANDING_MAX; i++) begin
      response_ring[i] = u_dma.u_axi_write.response_queue_q[i].ring;
      response_last[i] = u_dma.u_axi_write.response_queue_q[i].last;
    end
  end

  // Bursts whose WLAST has not been sent, from the write queue to the output
  // queue of eight words behind the three-stage read pipeline
  always_comb begin
    lasts_waiting = 7'(queued) + 7'(u_dma.u_axi_write.burst_active_q);
    inflight = '0;
    for (int i = 0; i < RAM_READ_LATENCY; i++) begin
      inflight = inflight + 4'(u_dma.u_axi_write.inflight_valid_q[i]);
      if (u_dma.u_axi_write.inflight_valid_q[i] && u_dma.u_axi_write.inflight_last_q[i]) begin
        lasts_waiting = lasts_waiting + 7'd1;
      end
    end
    for (int i = 0; i < 8; i++) begin
      if (4'(i) < u_dma.u_axi_write.out_count_q
          && u_dma.u_axi_write.out_last_q[3'(u_dma.u_axi_write.out_rd_ptr_q + 3'(i))]) begin
        lasts_waiting = lasts_waiting + 7'd1;
      end
    end
  end

  // The latest beat read for the bus is not a WLAST beat
  logic youngest_beat_open;

  always_comb begin
    youngest_beat_open = u_dma.u_axi_write.out_count_q != 0
        && !u_dma.u_axi_write.out_last_q[3'(u_dma.u_axi_write.out_wr_ptr_q - 3'd1)];
    for (int i = RAM_READ_LATENCY - 1; i >= 0; i--) begin
      if (u_dma.u_axi_write.inflight_valid_q[i]) begin
        youngest_beat_open = !u_dma.u_axi_write.inflight_last_q[i];
      end
    end
  end

  // BURST TAGS
  // Every burst carries the ring, the last flag and the publish-order pointer
  // of the record slot it was cut from. The harness keeps the tags of the
  // accepted bursts in age order, oldest first, so that no invariant needs a
  // rotating index. Entry 32 is the address being presented, younger than
  // every accepted burst.
  localparam int unsigned QUEUE = AXI_OUTSTANDING_MAX;
  localparam int unsigned TAGS = QUEUE + 1;

  typedef struct packed {
    logic       ring;
    logic       last;
    logic [4:0] slot;
  } tag_t;

  logic [      4:0] aw_slot_q;
  tag_t [QUEUE-1:0] tag_q;
  logic             offer_taken;
  logic             grant;
  logic [      5:0] tag_push_index;
  tag_t [ TAGS-1:0] tag;
  logic [ TAGS-1:0] tag_valid;

  assign offer_taken    = |u_dma.offer_accept;
  assign grant          = u_dma.offer_accept[1];
  assign tag_push_index = responses_due - 6'(b_fire);

  always_ff @(posedge clk) begin
    if (offer_taken) begin
      aw_slot_q <= issue_ptr[grant];
    end
    for (int k = 0; k < QUEUE; k++) begin
      if (aw_fire && 6'(k) == tag_push_index) begin
        tag_q[k] <= '{ring: aw_ring, last: aw_last, slot: aw_slot_q};
      end else if (b_fire) begin
        tag_q[k] <= (k + 1 < QUEUE) ? tag_q[k+1] : tag_q[k];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < QUEUE; k++) begin
      tag[k]       = tag_q[k];
      tag_valid[k] = 6'(k) < responses_due;
    end
    tag[QUEUE]       = '{ring: aw_ring, last: aw_last, slot: aw_slot_q};
    tag_valid[QUEUE] = m_axi_awvalid;
  end

`ifdef DMA_FORMAL_WORDS
  // Record tags of the record tasks, beside the burst tags: whether the
  // slot has not left the table since the burst was cut, the record offset
  // of the burst's first word (payload words first) and its length
  typedef struct packed {
    logic       live;
    logic [5:0] seq;
    logic [4:0] beats;
  } record_tag_t;

  logic                    aw_live_q;
  logic        [      5:0] aw_seq_q;
  record_tag_t [QUEUE-1:0] record_tag_q;
  record_tag_t [ TAGS-1:0] record_tag;
  logic        [ TAGS-1:0] tag_passed;  // the tag's slot leaves the table in this cycle

  always_comb begin
    for (int k = 0; k < QUEUE; k++) begin
      record_tag[k] = record_tag_q[k];
    end
    record_tag[QUEUE] = '{live: aw_live_q, seq: aw_seq_q, beats: 5'(m_axi_awlen) + 5'd1};

    for (int k = 0; k < TAGS; k++) begin
      tag_passed[k] = 1'b0;
      if (CHECKED[tag[k].ring]) begin
        if (publish[tag[k].ring]) begin
          tag_passed[k] = 5'(tag[k].slot - publish_ptr[tag[k].ring]) <= publish_offset[tag[k].ring];
        end else if (publish_skip[tag[k].ring]) begin
          tag_passed[k] = tag[k].slot == publish_ptr[tag[k].ring];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (offer_taken) begin
      aw_seq_q  <= 6'(burst_taken[grant]);
      aw_live_q <= 1'b1;
    end else if (tag_passed[QUEUE]) begin
      aw_live_q <= 1'b0;
    end
    for (int k = 0; k < QUEUE; k++) begin
      if (aw_fire && 6'(k) == tag_push_index) begin
        record_tag_q[k]      <= record_tag[QUEUE];
        record_tag_q[k].live <= aw_live_q && !tag_passed[QUEUE];
      end else if (b_fire) begin
        if (k + 1 < QUEUE) begin
          record_tag_q[k]      <= record_tag[k+1];
          record_tag_q[k].live <= record_tag[k+1].live && !tag_passed[k+1];
        end
      end else begin
        record_tag_q[k].live <= record_tag[k].live && !tag_passed[k];
      end
    end
  end
`endif

  // Last bursts in flight, per ring and slot. A last burst is pending while
  // its ring has offered it but not yet moved its issue pointer past the slot.
  logic [RINGS-1:0][SLOTS-1:0]            last_in_flight;
  logic [RINGS-1:0][ TAGS-1:0]            last_tag;
  logic [RINGS-1:0][ TAGS-1:0][      4:0] last_distance;
  logic [RINGS-1:0][ TAGS-1:0][SLOTS-1:0] last_older;  // slots of older last bursts
  logic [RINGS-1:0][ TAGS-1:0][SLOTS-1:0] live_before;  // slots ahead of the tag's slot

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      last_in_flight[r] = '0;
      for (int k = 0; k < TAGS; k++) begin
        last_tag[r][k] = tag_valid[k] && tag[k].ring == 1'(r) && tag[k].last;
        last_distance[r][k] = tag[k].slot - publish_ptr[r];
        last_older[r][k] = last_in_flight[r];
        live_before[r][k] = '0;
        for (int i = 0; i < SLOTS; i++) begin
          if (5'(i) < last_distance[r][k]) begin
            live_before[r][k][4'(publish_ptr[r][3:0]+4'(i))] = 1'b1;
          end
        end
        if (last_tag[r][k]) begin
          last_in_flight[r][tag[k].slot[3:0]] = 1'b1;
        end
      end
    end
  end

  // The expected target of a publication, found from the slot table alone
  logic [RINGS-1:0] slot_ready;

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      slot_ready[r] = slot_first[r] && publish_offset[r] == slot_first_offset[r]
                    && publish_next_ptr[r] == publish_ptr[r] + slot_first_offset[r]
                    && slot_closed[r][publish_next_ptr[r][3:0]]
                    && tag[0].slot == publish_next_ptr[r];
    end
  end

  // HISTORY
  logic                        rst_q;
  logic                        started_q;
  logic [     RINGS-1:0][31:0] head_q;
  logic [     RINGS-1:0]       publish_q;
  logic [     RINGS-1:0]       ring_start_q;
  logic                        aw_hold_q;
  logic [AXI_ADDR_W-1:0]       aw_addr_q;
  logic [           7:0]       aw_len_q;

  always_ff @(posedge clk) begin
    rst_q        <= rst_n;
    started_q    <= rst_q;
    head_q       <= head;
    publish_q    <= publish;
    ring_start_q <= ring_start;
    aw_hold_q    <= rst_n && m_axi_awvalid && !m_axi_awready;
    aw_addr_q    <= m_axi_awaddr;
    aw_len_q     <= m_axi_awlen;
  end

`ifdef DMA_FORMAL_WATCH
  // WATCHED WORD
  // One free word of host memory is followed for each ring, by its word
  // address (bits [15:4] of the byte address, above which every ring address
  // is zero). Its latest write by the ring must have returned OKAY, after the
  // record that holds it was admitted, before head moves past it. Ring
  // offsets are taken to the word through the ring's copies of base and size.
  logic [RINGS-1:0][11:0] watch_word;
  logic [RINGS-1:0][11:0] watch_first;
  logic [RINGS-1:0]       watch_pending;  // the latest write of the word has no response yet
  logic [RINGS-1:0][ 5:0] watch_ahead;  // responses due before that write's
  logic [RINGS-1:0]       watch_written;  // the latest write returned OKAY
  logic [RINGS-1:0]       watch_covered;
  logic [RINGS-1:0]       watch_admitted;
  logic [RINGS-1:0]       watch_published;
  logic [RINGS-1:0][11:0] watch_offset;  // ring offset of the word
  logic [RINGS-1:0]       watch_inside;
  logic [RINGS-1:0][ 8:0] offset_mask;  // rings are 4 KB or 8 KB
  logic [RINGS-1:0][ 8:0] head_word_q;
  logic [RINGS-1:0][ 8:0] head_word;
  logic [RINGS-1:0]       admit;
  logic [RINGS-1:0][ 8:0] admit_start;
  logic [RINGS-1:0][ 8:0] admit_end;
  logic [      11:0]      aw_word;

  assign watch_word = watch_choice;
  assign aw_word = m_axi_awaddr[15:4];
  assign admit[0] = u_dma.u_ring0.alloc_valid;
  assign admit[1] = u_dma.u_ring1.alloc_valid;
  assign admit_start[0] = u_dma.u_ring0.alloc_start[8:0];
  assign admit_start[1] = u_dma.u_ring1.alloc_start[8:0];
  assign admit_end[0] = u_dma.u_ring0.alloc_end[8:0];
  assign admit_end[1] = u_dma.u_ring1.alloc_end[8:0];

  // A ring offset lies in [first, end), the range wrapping at the ring end,
  // and an empty range when first equals end
  function automatic logic in_range(logic [8:0] offset, logic [8:0] first, logic [8:0] last,
                                    logic [8:0] mask);
    logic [8:0] distance;
    logic [8:0] span;
    distance = (offset - first) & mask;
    span = (last - first) & mask;
    return distance < span;
  endfunction

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      head_word[r] = head[r][12:4];
      offset_mask[r] = size_words[r][8] ? 9'h1FF : 9'h0FF;
      watch_offset[r] = watch_word[r] - {ring_base[r][15:12], 8'b0};
      watch_inside[r] = 28'(watch_offset[r]) < size_words[r];
      watch_covered[r] = aw_fire && aw_ring == 1'(r) && m_axi_awaddr[AXI_ADDR_W-1:16] == '0
          && aw_word <= watch_word[r] && 13'(watch_word[r]) <= 13'(aw_word) + 13'(m_axi_awlen);
      watch_admitted[r] = admit[r] && watch_inside[r]
          && in_range(watch_offset[r][8:0], admit_start[r], admit_end[r], offset_mask[r]);
      watch_published[r] = watch_inside[r]
          && in_range(watch_offset[r][8:0], head_word_q[r], head_word[r], offset_mask[r]);
    end
  end

  always_ff @(posedge clk) begin
    watch_first <= watch_choice;
    head_word_q <= head_word;
    if (!rst_n) begin
      watch_pending <= '0;
      watch_ahead   <= '0;
      watch_written <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        if (watch_covered[r]) begin
          watch_pending[r] <= 1'b1;
          watch_ahead[r]   <= 6'(accepted) - 6'(b_fire);
          watch_written[r] <= 1'b0;
        end else if (b_fire && watch_pending[r]) begin
          if (watch_ahead[r] == 0) begin
            watch_pending[r] <= 1'b0;
            watch_written[r] <= !m_axi_bresp[1];
          end else begin
            watch_ahead[r] <= watch_ahead[r] - 6'd1;
          end
        end
        if (watch_admitted[r] || (rst_q && watch_published[r])) begin
          watch_written[r] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (reset_count != 2'd0) begin
      assume (watch_choice == watch_first);
    end
  end
`endif

  // PROPERTIES
  // The record tasks take the slot tasks' proved properties and invariants
  // as assumptions. This is sound because the slot tasks prove them in every
  // reachable state of the same design, with the boundary distance freer.
`ifdef DMA_FORMAL_LEMMAS
  `define KFS_SLOT_CHECK assume
`else
  `define KFS_SLOT_CHECK assert
`endif

  always_comb begin
    if (rst_n) begin
      // Outstanding-write tracking
      `KFS_SLOT_CHECK(accepted <= 7'(AXI_OUTSTANDING_MAX));
      `KFS_SLOT_CHECK(7'(u_dma.outstanding) == accepted + 7'(m_axi_awvalid));
      `KFS_SLOT_CHECK(!b_fire || accepted != 0);

      // Slot rule
      for (int r = 0; r < RINGS; r++) begin
        if (CHECKED[r] && publish[r]) begin
          `KFS_SLOT_CHECK(b_okay && slot_ready[r]);
        end
      end

      // Ring geometry. The copies follow the registers while the ring is
      // idle and hold otherwise, so an active ring works on the registers.
      for (int r = 0; r < RINGS; r++) begin
        if (CHECKED[r] && rst_q) begin
          `KFS_SLOT_CHECK(ring_enable[r] == host_enable_q[r]);
          if (ring_idle_q[r]) begin
            `KFS_SLOT_CHECK(size_words[r] == register_size_q[r] && ring_base[r] == register_base_q[r]);
          end else begin
            `KFS_SLOT_CHECK(size_words[r] == copy_size_q[r] && ring_base[r] == copy_base_q[r]);
          end
          if (ring_active[r]) begin
            `KFS_SLOT_CHECK(size_words[r] == register_size_q[r] && ring_base[r] == register_base_q[r]);
          end
        end
        if (CHECKED[r] && !rst_q) begin
          `KFS_SLOT_CHECK(!ring_active[r] && !ring_enable[r]);
        end
      end
    end else begin
      `KFS_SLOT_CHECK(!m_axi_awvalid && !m_axi_wvalid);
    end
  end

  // OCCUPANCY
  // The unbounded slot proof closes only for small occupancy, so its tasks
  // bound the records a ring holds and the bursts the slave accepts ahead of
  // their responses. The slave bound is an AXI-legal AWREADY throttle.
`ifdef DMA_FORMAL_RECORDS_MAX
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      if (CHECKED[r]) begin
        assume (allocated_slots[r] <= 5'(`DMA_FORMAL_RECORDS_MAX));
      end
    end
  end
`endif
`ifdef DMA_FORMAL_OUTSTANDING_MAX
  always_comb begin
    if (accepted >= 7'(`DMA_FORMAL_OUTSTANDING_MAX)) begin
      assume (!m_axi_awready);
    end
    if (rst_n) begin
      `KFS_SLOT_CHECK(accepted <= 7'(`DMA_FORMAL_OUTSTANDING_MAX));
    end
  end
`endif

  // BURST CUT
  // In the record tasks the cut distance to the next 4 KB boundary is free,
  // but never zero and never past the boundary, so bursts may end early but
  // never cross it. The slot tasks leave it free, which includes this.
`ifdef DMA_FORMAL_ATOMIC
  always_comb begin
    if (rst_n && burst_state[WATCH_RING] == BURST_FORM) begin
      assume (watch_boundary != 0 && watch_boundary <= 9'd256 - 9'(watch_position[7:0]));
    end
  end
`endif

  // INVARIANTS
  // Each is an asserted property, so the induction proves it too.
`ifdef DMA_FORMAL_SLOT
  always_comb begin
    if (rst_n) begin
      // Write master
      `KFS_SLOT_CHECK(u_dma.outstanding <= 6'(AXI_OUTSTANDING_MAX));
      `KFS_SLOT_CHECK(completed <= accepted);
      `KFS_SLOT_CHECK(write_wr_ptr == response_wr_ptr);
      `KFS_SLOT_CHECK(u_dma.u_axi_write.response_empty_q == (response_wr_ptr == response_rd_ptr));
      `KFS_SLOT_CHECK(7'(responses_due) == accepted);
      `KFS_SLOT_CHECK(accepted - completed == lasts_waiting);
      `KFS_SLOT_CHECK(!u_dma.u_axi_write.halted_q);
      `KFS_SLOT_CHECK(7'(u_dma.u_axi_write.completed_q) == completed);
      `KFS_SLOT_CHECK(u_dma.u_axi_write.completed_any_q == (completed != 0));
      `KFS_SLOT_CHECK(5'(u_dma.u_axi_write.out_count_q) + 5'(inflight) <= 5'd8);
      `KFS_SLOT_CHECK(
          u_dma.u_axi_write.out_wr_ptr_q - u_dma.u_axi_write.out_rd_ptr_q
              == u_dma.u_axi_write.out_count_q[2:0]);
      if (error_state[1]) begin
        `KFS_SLOT_CHECK(accepted == 0 && !m_axi_awvalid && lasts_waiting == 0 && !m_axi_wvalid);
      end
      if (youngest_beat_open) begin
        `KFS_SLOT_CHECK(u_dma.u_axi_write.burst_active_q);
      end

      // The tags follow the write master's response queue
      for (int k = 0; k < QUEUE; k++) begin
        if (tag_valid[k]) begin
          `KFS_SLOT_CHECK(
              tag[k].ring == response_ring[5'(response_rd_ptr[4:0] + 5'(k))]
                  && tag[k].last == response_last[5'(response_rd_ptr[4:0] + 5'(k))]);
        end
      end

      for (int r = 0; r < RINGS; r++) begin
        if (!CHECKED[r]) continue;

        // Slot table
        `KFS_SLOT_CHECK(slot_window_ok[r]);
        `KFS_SLOT_CHECK(slot_table_ok[r]);
        `KFS_SLOT_CHECK(open_record_ok[r]);

        // Burst former
        `KFS_SLOT_CHECK(burst_state[r] <= BURST_OFFER);
        `KFS_SLOT_CHECK(ring_offer_valid[r] == (burst_state[r] == BURST_OFFER));
        if (burst_state[r] != BURST_IDLE) begin
          `KFS_SLOT_CHECK(issued_slots[r] < allocated_slots[r]);
        end
        if (burst_state[r] inside {BURST_FORM, BURST_ADDR_LOW, BURST_ADDR_HIGH, BURST_OFFER}) begin
          if (burst_closed[r]) begin
            `KFS_SLOT_CHECK(
                slot_closed[r][issue_ptr[r][3:0]]
                    && burst_aborted[r] == slot_aborted[r][issue_ptr[r][3:0]]);
          end else begin
            `KFS_SLOT_CHECK(!burst_aborted[r]);
          end
        end
        if (burst_state[r] == BURST_WRAP) begin
          `KFS_SLOT_CHECK(!header_phase[r] && burst_issued[r] == 0);
        end
        if (header_phase[r] && burst_state[r] != BURST_IDLE) begin
          `KFS_SLOT_CHECK(slot_closed[r][issue_ptr[r][3:0]] && !slot_aborted[r][issue_ptr[r][3:0]]);
          if (burst_state[r] == BURST_ADDR_LOW) begin
            `KFS_SLOT_CHECK(21'(burst_issued[r]) + 21'(burst_length[r]) <= 21'(HEADER_WORDS));
            `KFS_SLOT_CHECK(
                burst_last[r] == (burst_issued[r] + 20'(burst_length[r]) == 20'(HEADER_WORDS)));
          end else begin
            `KFS_SLOT_CHECK(burst_issued[r] <= 20'(HEADER_WORDS));
            `KFS_SLOT_CHECK(burst_last[r] == (burst_issued[r] == 20'(HEADER_WORDS)));
          end
          if (burst_state[r] inside {BURST_FORM, BURST_ADDR_LOW, BURST_ADDR_HIGH, BURST_OFFER}) begin
            `KFS_SLOT_CHECK(burst_closed[r] && !burst_aborted[r]);
          end
          if (burst_state[r] == BURST_FORM) begin
            `KFS_SLOT_CHECK(burst_left[r] == 20'(HEADER_WORDS) - burst_issued[r]);
          end
        end
        if (!header_phase[r]) begin
          if (burst_state[r] inside {BURST_ADDR_LOW, BURST_ADDR_HIGH, BURST_OFFER}) begin
            `KFS_SLOT_CHECK(!burst_last[r]);
          end
          if (burst_state[r] != BURST_IDLE && burst_issued[r] != 0) begin
            `KFS_SLOT_CHECK(!burst_last[r]);
          end
          if (burst_state[r] == BURST_FORM && burst_closed[r]) begin
            `KFS_SLOT_CHECK(burst_left[r] == slot_words[r][issue_ptr[r][3:0]] - burst_issued[r]);
          end
        end

        // Recovery
        `KFS_SLOT_CHECK(recovery_state[r] <= REC_DONE);
        if (recovery_state[r] != REC_NORMAL) begin
          `KFS_SLOT_CHECK(burst_state[r] == BURST_IDLE && !record_open[r]);
        end
        if (recovery_state[r] > REC_DISCARD) begin
          `KFS_SLOT_CHECK(allocated_slots[r] == 0 && issued_slots[r] == 0);
        end
        case (error_state)
          ERR_NONE:
          `KFS_SLOT_CHECK(recovery_state[r] == REC_NORMAL || recovery_state[r] == REC_DONE);
          ERR_DRAIN:
          `KFS_SLOT_CHECK(recovery_state[r] == REC_NORMAL || recovery_state[r] == REC_WAIT);
          ERR_FLUSH: `KFS_SLOT_CHECK(recovery_state[r] == REC_WAIT);
          default: `KFS_SLOT_CHECK(recovery_state[r] >= REC_DISCARD);
        endcase

        // Last bursts in flight match the issued slots that are not aborted,
        // in slot order, and a pending last burst has not had its data sent
        if (error_state == ERR_NONE) begin
          `KFS_SLOT_CHECK(last_in_flight[r] == live_slots[r]);
          for (int k = 0; k < TAGS; k++) begin
            if (last_tag[r][k]) begin
              `KFS_SLOT_CHECK(
                  last_distance[r][k] < issued_slots[r]
                      || (last_distance[r][k] == issued_slots[r] && pending[r]));
              `KFS_SLOT_CHECK(
                  slot_closed[r][tag[k].slot[3:0]] && !slot_aborted[r][tag[k].slot[3:0]]);
              for (int j = k + 1; j < TAGS; j++) begin
                if (last_tag[r][j]) begin
                  `KFS_SLOT_CHECK(last_distance[r][k] < last_distance[r][j]);
                end
              end
              // Every slot ahead of it whose last burst is due has that burst
              // further ahead in the queue
              `KFS_SLOT_CHECK((live_slots[r] & live_before[r][k] & ~last_older[r][k]) == '0);
            end
          end
          if (pending[r]) begin
            `KFS_SLOT_CHECK(
                (m_axi_awvalid && aw_ring == 1'(r) && aw_last && aw_slot_q == issue_ptr[r])
                    || (burst_state[r] == BURST_FORM && queued != 0
                        && tag[5'(responses_due-6'd1)] == tag_t
'{ring: 1'(r), last: 1'b1, slot: issue_ptr[r]}));
          end
        end
      end
    end
  end
`endif

`ifdef DMA_FORMAL_SLOT
`ifndef DMA_FORMAL_ONE_RING
  // ARBITRATION
  // A taken offer is one that its ring makes, and when both rings offer, the
  // ring not served last is taken.
  logic served_q;  // ring of the latest offer taken
  logic served_any_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      served_any_q <= 1'b0;
    end else if (offer_taken) begin
      served_any_q <= 1'b1;
    end
    if (offer_taken) begin
      served_q <= grant;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (offer_taken) begin
        `KFS_SLOT_CHECK(!(&u_dma.offer_accept) && u_dma.offer_valid[grant]);
        if ((&u_dma.offer_valid) && served_any_q) begin
          `KFS_SLOT_CHECK(grant != served_q);
        end
      end
      `KFS_SLOT_CHECK(u_dma.u_axi_write.priority_q == (served_any_q && !served_q));
    end
  end
`endif
`endif

  `undef KFS_SLOT_CHECK

`ifdef DMA_FORMAL_ATOMIC
  // RECORD PLACEMENT
  // The record tasks prove the chain of held records first, then the burst
  // addresses and then the word counts, and each takes the groups proved
  // before it as assumptions.
`ifdef DMA_FORMAL_CHAIN_LEMMAS
  `define KFS_CHAIN_CHECK assume
`else
  `define KFS_CHAIN_CHECK assert
`endif
`ifdef DMA_FORMAL_BURST_LEMMAS
  `define KFS_BURST_CHECK assume
`else
  `define KFS_BURST_CHECK assert
`endif

  localparam int unsigned WORDS_MAX = (`DMA_FORMAL_LENGTH_MAX + 15) / 16;

  logic slot_bound_ok;  // every good record held has at most WORDS_MAX words

  always_comb begin
    slot_bound_ok = 1'b1;
    for (int i = 0; i < SLOTS; i++) begin
      logic [3:0] index;
      index = publish_ptr[WATCH_RING][3:0] + 4'(i);
      if (5'(i) < allocated_slots[WATCH_RING] && !slot_aborted[WATCH_RING][index]
          && slot_words[WATCH_RING][index] > 20'(WORDS_MAX - HEADER_WORDS)) begin
        slot_bound_ok = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n && !rst_q) begin
      // First cycle after reset
      `KFS_CHAIN_CHECK(
          allocated_slots[WATCH_RING] == 0 && issued_slots[WATCH_RING] == 0
              && burst_state[WATCH_RING] == BURST_IDLE && !record_open[WATCH_RING]
              && recovery_state[WATCH_RING] == REC_NORMAL && head_words[WATCH_RING] == 0
              && reserve_words[WATCH_RING] == 0 && !watch_enable && !watch_active
              && !watch_reload_s1 && !watch_reload_s2 && responses_due == 0 && !m_axi_awvalid
              && error_state == ERR_NONE);
    end
    if (rst_n) begin
      `KFS_CHAIN_CHECK(watch_length_words <= 21'(WORDS_MAX));
    end
    if (rst_n && rst_q) begin
      // Ring settings
      `KFS_CHAIN_CHECK(watch_tail_words < register_size_q[WATCH_RING]);
      `KFS_CHAIN_CHECK(
          (size_words[WATCH_RING] == 28'd256 || size_words[WATCH_RING] == 28'd512)
              && (ring_base[WATCH_RING] == 52'(4 * WATCH_RING + 1)
                  || ring_base[WATCH_RING] == 52'(4 * WATCH_RING + 3)));

      // Placement
      if (publish[WATCH_RING]) begin
        `KFS_CHAIN_CHECK(publish_span_ok[WATCH_RING]);
      end

      // Invariants
      `KFS_CHAIN_CHECK(slot_chain_ok[WATCH_RING]);
      `KFS_CHAIN_CHECK(slot_bound_ok);
    end

`ifdef DMA_FORMAL_BURSTS
    if (rst_n && rst_q) begin
      if (u_dma.offer_accept[WATCH_RING]) begin
        `KFS_BURST_CHECK(burst_offer_ok[WATCH_RING]);
      end
      `KFS_BURST_CHECK(burst_position_ok[WATCH_RING]);
    end
`endif
  end
  `undef KFS_CHAIN_CHECK
  `undef KFS_BURST_CHECK
`endif

`ifdef DMA_FORMAL_WORDS
  // RECORD WORDS
  // One free slot pointer of the ring under proof is followed. Its count
  // holds the record words answered OKAY since the slot was allocated, and
  // the live tags of the slot carry on from that count in record order.
  logic [4:0] watch_slot_first;
  logic [5:0] watch_done_q;  // words answered OKAY
  logic [3:0] watch_index;
  logic [4:0] watch_distance;
  logic [5:0] watch_total;
  logic [5:0] watch_expect;  // words answered or in flight
  logic       watch_order_ok;
  logic       watch_last_ok;
  logic       watch_bound_ok;
  logic       live_window_ok;
  logic       last_live_ok;

  assign watch_index    = watch_slot[3:0];
  assign watch_distance = watch_slot - publish_ptr[WATCH_RING];
  assign watch_total    = 6'(slot_words[WATCH_RING][watch_index]) + 6'(HEADER_WORDS);

  always_ff @(posedge clk) begin
    watch_slot_first <= watch_slot;
    if (slot_alloc[WATCH_RING] && alloc_ptr[WATCH_RING] == watch_slot) begin
      watch_done_q <= '0;
    end else if (b_okay && tag_valid[0] && record_tag[0].live && tag[0].ring == 1'(WATCH_RING)
                 && tag[0].slot == watch_slot) begin
      watch_done_q <= watch_done_q + 6'(record_tag[0].beats);
    end
  end

  always_comb begin
    if (reset_count != 2'd0) begin
      assume (watch_slot == watch_slot_first);
    end
  end

  always_comb begin
    watch_expect   = watch_done_q;
    watch_order_ok = 1'b1;
    watch_last_ok  = 1'b1;
    watch_bound_ok = watch_done_q <= watch_total;
    live_window_ok = 1'b1;
    last_live_ok   = 1'b1;
    for (int k = 0; k < TAGS; k++) begin
      if (tag_valid[k] && tag[k].ring == 1'(WATCH_RING)) begin
        logic [4:0] distance;
        distance = tag[k].slot - publish_ptr[WATCH_RING];
        if (record_tag[k].live && !(distance < issued_slots[WATCH_RING]
            || (distance == issued_slots[WATCH_RING] && burst_state[WATCH_RING] != BURST_IDLE))) begin
          live_window_ok = 1'b0;
        end
        if (tag[k].last && !record_tag[k].live) begin
          last_live_ok = 1'b0;
        end
        if (record_tag[k].live && tag[k].slot == watch_slot) begin
          if (record_tag[k].seq != watch_expect) begin
            watch_order_ok = 1'b0;
          end
          if (tag[k].last != (record_tag[k].seq + 6'(record_tag[k].beats) == watch_total)) begin
            watch_last_ok = 1'b0;
          end
          if (7'(record_tag[k].seq) + 7'(record_tag[k].beats) > 7'(watch_total)) begin
            watch_bound_ok = 1'b0;
          end
          watch_expect = watch_expect + 6'(record_tag[k].beats);
        end
      end
    end
  end

  always_comb begin
    if (rst_n && rst_q) begin
      // Publication words
      if (publish[WATCH_RING] && publish_next_ptr[WATCH_RING] == watch_slot) begin
        assert (tag_valid[0] && record_tag[0].live && tag[0].ring == 1'(WATCH_RING)
                && tag[0].slot == watch_slot
                && 21'(watch_done_q) + 21'(record_tag[0].beats)
                   == 21'(slot_words[WATCH_RING][watch_index]) + 21'(HEADER_WORDS));
      end

`ifdef DMA_FORMAL_REACH
      // A publication of the followed slot after some of its words returned,
      // reached under every assumption of the record tasks
      cover (publish[WATCH_RING] && publish_next_ptr[WATCH_RING] == watch_slot
             && watch_done_q != 0);

      // A record held across a base or size write is published in its own
      // ring, and an idle ring given a size below its head starts again
      cover (publish[WATCH_RING] && (size_words[WATCH_RING] != register_size_q[WATCH_RING]
             || ring_base[WATCH_RING] != register_base_q[WATCH_RING]));
      cover (ring_start[WATCH_RING] && head_words[WATCH_RING] >= size_words[WATCH_RING]);
`endif

      // Record words
      if (error_state == ERR_NONE) begin
        assert (live_window_ok);
        assert (last_live_ok);
        if (watch_distance < allocated_slots[WATCH_RING]) begin
          if (watch_distance < issued_slots[WATCH_RING]) begin
            if (!slot_aborted[WATCH_RING][watch_index]) begin
              assert (watch_order_ok && watch_last_ok && watch_bound_ok
                      && watch_expect == watch_total);
            end
          end else if (watch_distance == issued_slots[WATCH_RING]) begin
            assert (watch_order_ok && watch_expect == 6'(burst_taken[WATCH_RING]));
            if (!slot_aborted[WATCH_RING][watch_index]) begin
              assert (watch_last_ok && watch_bound_ok);
            end
          end else begin
            assert (watch_done_q == 0);
          end
        end
      end
    end
  end
`endif

`ifdef DMA_FORMAL_PAIR_REACH
  // PUBLICATION BESIDE THE OTHER RING
  // A ring publishes a record while a burst of the other ring waits for its
  // response. Entry 0 is the burst being answered, so the search starts at 1.
  logic [RINGS-1:0] beside;

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      beside[r] = 1'b0;
      for (int k = 1; k < QUEUE; k++) begin
        if (publish[r] && tag_valid[k] && tag[k].ring != 1'(r)) begin
          beside[r] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n && rst_q) begin
      cover (beside[0]);
      cover (beside[1]);
    end
  end
`endif

`ifdef DMA_FORMAL_WATCH
  always_comb begin
    if (rst_n) begin
      for (int r = 0; r < RINGS; r++) begin
        if (started_q && head[r] != head_q[r]) begin
          assert (publish_q[r] || ring_start_q[r]);
        end
        if (started_q && watch_published[r] && !ring_start_q[r]) begin
          assert (watch_written[r]);
        end
        assert (head[r][3:0] == 4'd0);
        if (!ring_idle[r]) begin
          assert (28'(head[r][31:4]) < size_words[r]);
        end
      end

      // Address channel
      if (aw_hold_q) begin
        assert (m_axi_awvalid && m_axi_awaddr == aw_addr_q && m_axi_awlen == aw_len_q);
      end
      if (m_axi_awvalid) begin
        assert (13'(m_axi_awaddr[11:0]) + ((13'(m_axi_awlen) + 13'd1) << 4) <= 13'd4096);
      end
    end
  end
`endif

endmodule
