// AXI4 write master shared by both rings, with response tracking and error recovery.
module kfs_dma_axi_write
  import kfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // BURST OFFERS
    input  logic [RINGS-1:0]                 offer_valid,
    input  logic [RINGS-1:0][AXI_ADDR_W-1:0] offer_addr,
    input  logic [RINGS-1:0][           3:0] offer_len,
    input  logic [RINGS-1:0]                 offer_header,
    input  logic [RINGS-1:0]                 offer_last,
    input  logic [RINGS-1:0][           2:0] offer_header_word,
    output logic [RINGS-1:0]                 offer_accept,

    // WRITE DATA READS
    output logic [RINGS-1:0]                 read_valid,
    output logic                             read_header,
    output logic [      2:0]                 read_header_word,
    input  logic [RINGS-1:0][AXI_DATA_W-1:0] read_data,

    // RESPONSES AND RECOVERY
    output logic [RINGS-1:0] publish,
    output logic             error_hold,
    output logic             flush,
    input  logic [RINGS-1:0] recovered,
    output logic             axi_error_event,
    output logic             halted,           // a response broke AXI4, until reset
    output logic [      5:0] outstanding,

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

  localparam int unsigned QUEUE_DEPTH = AXI_OUTSTANDING_MAX;
  // A credit of the output queue comes back RAM_READ_LATENCY + 2 cycles after
  // its read, so the queue holds eight words to keep up with a WREADY that
  // stays high.
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int unsigned OUT_COUNT_W = OUT_PTR_W + 1;
  localparam int unsigned INFLIGHT = RAM_READ_LATENCY;
  localparam int unsigned WRITE_AHEAD = 3;  // bursts accepted ahead of their write data
  localparam logic [1:0] RESP_EXOKAY = 2'b01;

  typedef struct packed {
    logic       ring;
    logic [3:0] len;
    logic       header;
    logic [2:0] header_word;
  } write_entry_t;

  typedef struct packed {
    logic ring;
    logic last;
  } response_entry_t;

  // ERROR STATE
  typedef enum logic [1:0] {
    ERR_NONE,
    ERR_DRAIN,
    ERR_FLUSH,
    ERR_WAIT
  } error_state_e;

  error_state_e                  error_q;
  logic                          write_idle;

  // ADDRESS CHANNEL
  logic                          aw_valid_q;
  logic         [AXI_ADDR_W-1:0] aw_addr_q;
  logic         [           3:0] aw_len_q;
  write_entry_t                  aw_entry_q;
  logic                          aw_last_q;
  logic                          aw_fire;
  logic                          aw_load;
  logic                          grant_ring;
  logic                          priority_q;
  logic         [           5:0] outstanding_q;
  logic                          b_fire;
  logic                          b_answer;  // legal response to the oldest waiting burst
  logic                          halted_q;

  assign aw_fire = aw_valid_q && m_axi_awready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;

  always_comb begin
    grant_ring = priority_q;
    if (!offer_valid[priority_q]) begin
      grant_ring = !priority_q;
    end
  end

  // An address is issued only while few bursts wait for their data. Without
  // this, one ring with a full FIFO takes every outstanding slot in a few
  // cycles, and the other ring waits a whole response latency for a slot.
  logic [5:0] write_backlog;

  assign aw_load = (!aw_valid_q || m_axi_awready) && error_q == ERR_NONE && (|offer_valid)
                 && outstanding_q < 6'(AXI_OUTSTANDING_MAX) && write_backlog < 6'(WRITE_AHEAD);

  always_comb begin
    offer_accept = '0;
    if (aw_load) begin
      offer_accept[grant_ring] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q    <= 1'b0;
      priority_q    <= 1'b0;
      outstanding_q <= '0;
    end else begin
      if (aw_load) begin
        aw_valid_q <= 1'b1;
        priority_q <= !grant_ring;
      end else if (aw_fire) begin
        aw_valid_q <= 1'b0;
      end
      outstanding_q <= outstanding_q + 6'(aw_load) - 6'(b_answer);
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      aw_addr_q              <= offer_addr[grant_ring];
      aw_len_q               <= offer_len[grant_ring];
      aw_last_q              <= offer_last[grant_ring];
      aw_entry_q.ring        <= grant_ring;
      aw_entry_q.len         <= offer_len[grant_ring];
      aw_entry_q.header      <= offer_header[grant_ring];
      aw_entry_q.header_word <= offer_header_word[grant_ring];
    end
  end

  assign outstanding   = outstanding_q;
  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_awid    = '0;
  assign m_axi_awaddr  = aw_addr_q;
  assign m_axi_awlen   = {4'b0, aw_len_q};
  assign m_axi_awsize  = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'b0010;
  assign m_axi_awprot  = 3'b010;
  assign m_axi_awqos   = 4'b0000;

  // BURST QUEUES
  write_entry_t          write_queue_q     [QUEUE_DEPTH];
  response_entry_t       response_queue_q  [QUEUE_DEPTH];
  logic            [5:0] write_wr_ptr_q;
  logic            [5:0] write_rd_ptr_q;
  logic            [5:0] response_wr_ptr_q;
  logic            [5:0] response_rd_ptr_q;
  logic                  write_pop;
  write_entry_t          write_head;
  response_entry_t       response_head;

  // No accepted burst waits for a response. Kept as a flop so that the
  // response path does not compare the pointers.
  logic                  response_empty_q;

  assign write_head    = write_queue_q[write_rd_ptr_q[4:0]];
  assign response_head = response_queue_q[response_rd_ptr_q[4:0]];

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      write_queue_q[write_wr_ptr_q[4:0]]       <= aw_entry_q;
      response_queue_q[response_wr_ptr_q[4:0]] <= '{ring: aw_entry_q.ring, last: aw_last_q};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_wr_ptr_q    <= '0;
      write_rd_ptr_q    <= '0;
      response_wr_ptr_q <= '0;
      response_rd_ptr_q <= '0;
      response_empty_q  <= 1'b1;
    end else begin
      response_empty_q <= response_wr_ptr_q + 6'(aw_fire) == response_rd_ptr_q + 6'(b_answer);
      if (aw_fire) begin
        write_wr_ptr_q    <= write_wr_ptr_q + 6'd1;
        response_wr_ptr_q <= response_wr_ptr_q + 6'd1;
      end
      if (write_pop) begin
        write_rd_ptr_q <= write_rd_ptr_q + 6'd1;
      end
      if (b_answer) begin
        response_rd_ptr_q <= response_rd_ptr_q + 6'd1;
      end
    end
  end

  // WRITE DATA ENGINE
  // Reads return RAM_READ_LATENCY cycles after the request, so a request is
  // issued only while the output queue has room for every read in flight.
  logic                           burst_active_q;
  write_entry_t                   burst_q;
  logic         [            3:0] beat_q;
  logic                           read_fire;
  logic                           read_last;
  logic         [   INFLIGHT-1:0] inflight_valid_q;
  logic         [   INFLIGHT-1:0] inflight_ring_q;
  logic         [   INFLIGHT-1:0] inflight_last_q;
  logic         [OUT_COUNT_W-1:0] out_count_q;
  logic         [  OUT_PTR_W-1:0] out_wr_ptr_q;
  logic         [  OUT_PTR_W-1:0] out_rd_ptr_q;
  logic         [ AXI_DATA_W-1:0] out_data_q       [OUT_DEPTH];
  logic         [  OUT_DEPTH-1:0] out_last_q;
  logic                           out_push;
  logic                           out_pop;
  logic         [OUT_COUNT_W-1:0] inflight_count;

  assign inflight_count = OUT_COUNT_W'($countones(inflight_valid_q));
  assign write_pop = !burst_active_q && write_wr_ptr_q != write_rd_ptr_q;
  assign read_fire = burst_active_q && (out_count_q + inflight_count) < OUT_COUNT_W'(OUT_DEPTH);
  assign read_last = beat_q == burst_q.len;

  always_comb begin
    read_valid = '0;
    read_valid[burst_q.ring] = read_fire;
  end
  assign read_header      = burst_q.header;
  assign read_header_word = burst_q.header_word + 3'(beat_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_active_q   <= 1'b0;
      burst_q          <= '0;
      beat_q           <= '0;
      inflight_valid_q <= '0;
      inflight_ring_q  <= '0;
      inflight_last_q  <= '0;
    end else begin
      if (write_pop) begin
        burst_active_q <= 1'b1;
        burst_q        <= write_head;
        beat_q         <= '0;
      end else if (read_fire) begin
        beat_q <= beat_q + 4'd1;
        if (read_last) begin
          burst_active_q <= 1'b0;
        end
      end
      inflight_valid_q <= {inflight_valid_q[INFLIGHT-2:0], read_fire};
      inflight_ring_q  <= {inflight_ring_q[INFLIGHT-2:0], burst_q.ring};
      inflight_last_q  <= {inflight_last_q[INFLIGHT-2:0], read_last};
    end
  end

  // OUTPUT QUEUE
  assign out_push = inflight_valid_q[INFLIGHT-1];
  assign out_pop  = m_axi_wvalid && m_axi_wready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q  <= '0;
      out_wr_ptr_q <= '0;
      out_rd_ptr_q <= '0;
    end else begin
      out_count_q <= out_count_q + OUT_COUNT_W'(out_push) - OUT_COUNT_W'(out_pop);
      if (out_push) begin
        out_wr_ptr_q <= out_wr_ptr_q + 1'b1;
      end
      if (out_pop) begin
        out_rd_ptr_q <= out_rd_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_push) begin
      out_data_q[out_wr_ptr_q] <= read_data[inflight_ring_q[INFLIGHT-1]];
      out_last_q[out_wr_ptr_q] <= inflight_last_q[INFLIGHT-1];
    end
  end

  assign m_axi_wvalid = out_count_q != 0;
  assign m_axi_wdata = out_data_q[out_rd_ptr_q];
  assign m_axi_wlast = out_last_q[out_rd_ptr_q];
  assign m_axi_wstrb = '1;

  assign write_backlog = write_wr_ptr_q - write_rd_ptr_q + 6'(burst_active_q) + 6'(aw_valid_q);

  assign write_idle = !burst_active_q && write_wr_ptr_q == write_rd_ptr_q
                    && inflight_valid_q == '0 && out_count_q == 0;

  // RESPONSE CHECK
  // Bursts waiting for a response whose WLAST has been taken. W follows AW
  // order, so they are the oldest waiting bursts, and the flag says that the
  // oldest one may be answered. Both are registers, so the response cycle
  // compares no pointer.
  logic [5:0] completed_q;
  logic [5:0] completed_next;
  logic       completed_any_q;
  logic       w_last_fire;
  logic       b_legal;
  logic       b_protocol_error;

  assign w_last_fire    = m_axi_wvalid && m_axi_wready && m_axi_wlast;
  assign completed_next = completed_q + 6'(w_last_fire) - 6'(b_answer);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      completed_q     <= '0;
      completed_any_q <= 1'b0;
    end else begin
      completed_q     <= completed_next;
      completed_any_q <= completed_next != 0;
    end
  end

  assign b_legal = !response_empty_q && completed_any_q && m_axi_bid == '0
                 && m_axi_bresp != RESP_EXOKAY;
  assign b_answer = b_fire && b_legal && !halted_q;
  assign b_protocol_error = b_fire && !b_legal && !halted_q;

  // RESPONSES AND RECOVERY
  // After a protocol error the responses are taken and ignored for good. The
  // recovery then waits only for the address and data channels, and never
  // resumes.
  logic bready_q;
  logic b_error;
  logic drained;

  assign b_error      = (b_answer && m_axi_bresp[1]) || b_protocol_error;
  assign drained      = !aw_valid_q && write_idle && (outstanding_q == 0 || halted_q);
  assign m_axi_bready = bready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q        <= 1'b0;
      error_q         <= ERR_NONE;
      axi_error_event <= 1'b0;
      halted_q        <= 1'b0;
    end else begin
      bready_q        <= 1'b1;
      axi_error_event <= b_error;
      if (b_protocol_error) begin
        halted_q <= 1'b1;
      end
      case (error_q)
        ERR_NONE:  if (b_error) error_q <= ERR_DRAIN;
        ERR_DRAIN: if (drained) error_q <= ERR_FLUSH;
        ERR_FLUSH: error_q <= ERR_WAIT;
        ERR_WAIT:  if (&recovered && !halted_q && !b_protocol_error) error_q <= ERR_NONE;
        default:   error_q <= ERR_NONE;
      endcase
    end
  end

  always_comb begin
    publish = '0;
    publish[response_head.ring] = b_answer && !m_axi_bresp[1] && response_head.last
                                && error_q == ERR_NONE;
  end

  assign error_hold = error_q != ERR_NONE;
  assign flush      = error_q == ERR_FLUSH;
  assign halted     = halted_q;

endmodule
