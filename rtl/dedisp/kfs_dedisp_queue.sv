// Candidate queue of the transient search, 64 entries with the head prefetched into flops.
module kfs_dedisp_queue
  import kfs_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    select_queue_push,
    input  kfs_search_entry_t       select_queue_entry,
    input  logic                    ctrl_dedisp_pop,              // CANDIDATE_DATA3 read
    output kfs_search_entry_t       dedisp_ctrl_head,             // 0 when empty
    output logic              [6:0] dedisp_ctrl_level,
    output logic                    dedisp_ctrl_candidate_event,
    output logic                    dedisp_ctrl_dropped_event
);

  localparam int unsigned DEPTH = 64;
  localparam int unsigned POINTER_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = POINTER_W + 1;
  localparam int unsigned ENTRY_W = $bits(kfs_search_entry_t);

  // Entries ahead of the RAM, the head included. Entry i sits in flop slot
  // i mod AHEAD. Four cover a read latency of up to five cycles at one pop
  // every second cycle, the fastest APB can read.
  localparam int unsigned AHEAD = 4;
  localparam int unsigned AHEAD_W = $clog2(AHEAD);
  localparam int unsigned LATENCY = RAM_READ_LATENCY;

  if (LATENCY > 5) begin : g_latency_check
    $error("kfs_dedisp_queue: four prefetched entries cover a read latency of five cycles at most");
  end

  // POINTERS
  logic [LEVEL_W-1:0] level_q;
  logic [POINTER_W-1:0] head_q;
  logic [POINTER_W-1:0] tail_q;
  logic [POINTER_W-1:0] fetch_q;  // next entry to read from the RAM
  logic [AHEAD_W:0] ahead_q;  // entries fetched or being fetched, not yet popped
  logic [LATENCY:1] read_valid_q;
  logic [AHEAD_W-1:0] read_slot_q[1:LATENCY];

  logic pop;
  logic accept;
  logic fetch;
  logic bypass;
  logic [LEVEL_W-1:0] in_ram;  // entries not yet fetched

  // A pop and a push in one cycle act as the pop followed by the push
  assign pop = ctrl_dedisp_pop & (level_q != '0);
  assign accept = select_queue_push & ((level_q != LEVEL_W'(DEPTH)) | pop);
  assign in_ram = level_q - LEVEL_W'(ahead_q);

  // The fetch decision uses the registered state only, so the pop does not
  // reach the RAM port in its own cycle.
  assign fetch = (in_ram != '0) & (ahead_q != (AHEAD_W + 1)'(AHEAD));

  // A push that would be the next entry to fetch goes straight to its slot.
  // A push into an empty queue is therefore the head in the next cycle.
  assign bypass = accept & (in_ram == '0) & ((ahead_q - (AHEAD_W + 1)'(pop)) != (AHEAD_W + 1)'(AHEAD));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q      <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      fetch_q      <= '0;
      ahead_q      <= '0;
      read_valid_q <= '0;
    end else begin
      level_q <= level_q + LEVEL_W'(accept) - LEVEL_W'(pop);
      ahead_q <= ahead_q + (AHEAD_W + 1)'(fetch | bypass) - (AHEAD_W + 1)'(pop);
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      if (accept) begin
        tail_q <= tail_q + 1'b1;
      end
      if (fetch || bypass) begin
        fetch_q <= fetch_q + 1'b1;
      end

      read_valid_q <= {read_valid_q[LATENCY-1:1], fetch};
    end
  end

  // ENTRY ARRAY
  logic [ENTRY_W-1:0] read_entry;
  kfs_search_entry_t slot_q[AHEAD];

  kfs_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (fetch),
      .rd_addr(fetch_q),
      .rd_data(read_entry),
      .wr_en  (accept & ~bypass),
      .wr_addr(tail_q),
      .wr_data(select_queue_entry)
  );

  always_ff @(posedge clk) begin
    read_slot_q[1] <= fetch_q[AHEAD_W-1:0];
    for (int stage = 2; stage <= LATENCY; stage++) begin
      read_slot_q[stage] <= read_slot_q[stage-1];
    end

    if (read_valid_q[LATENCY]) begin
      slot_q[read_slot_q[LATENCY]] <= kfs_search_entry_t'(read_entry);
    end
    // A bypass may refill the slot popped in the same cycle
    if (bypass) begin
      slot_q[tail_q[AHEAD_W-1:0]] <= select_queue_entry;
    end
  end

  // OUTPUTS
  assign dedisp_ctrl_head = (level_q != '0) ? slot_q[head_q[AHEAD_W-1:0]] : '0;
  assign dedisp_ctrl_level = level_q;
  assign dedisp_ctrl_candidate_event = accept;
  assign dedisp_ctrl_dropped_event = select_queue_push & ~accept;

endmodule
