// Formal harness for the candidate queue: level, events and the order of the entries.
module kfs_dedisp_formal_queue
  import kfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              push,
    input kfs_search_entry_t entry,
    input logic              pop_read,  // CANDIDATE_DATA3 read
    input logic              follow     // follow the entry pushed in this cycle
);

  localparam int unsigned DEPTH = 64;
  localparam int unsigned LEVEL_W = 7;
  localparam int unsigned POINTER_W = 6;
  localparam int unsigned AHEAD = 4;

  // DESIGN
  kfs_search_entry_t               head;
  logic              [LEVEL_W-1:0] level;
  logic                            candidate_event;
  logic                            dropped_event;

  kfs_dedisp_queue u_queue (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .select_queue_push          (push),
      .select_queue_entry         (entry),
      .ctrl_dedisp_pop            (pop_read),
      .dedisp_ctrl_head           (head),
      .dedisp_ctrl_level          (level),
      .dedisp_ctrl_candidate_event(candidate_event),
      .dedisp_ctrl_dropped_event  (dropped_event)
  );

  // RESET
  // The harness starts in reset and may reset again on any cycle.
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // HOST
  // A pop is the access cycle of an APB read, so two never come in
  // consecutive cycles.
  logic pop_read_q;
  logic pop_read_q2;

  always_ff @(posedge clk) begin
    pop_read_q  <= pop_read;
    pop_read_q2 <= pop_read_q;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end else begin
      assume (!(pop_read && pop_read_q));
    end
  end

  // QUEUE MODEL
  // A pop and a push in one cycle act as the pop followed by the push.
  logic [LEVEL_W-1:0] level_q;
  logic               pop;
  logic               accept;

  assign pop    = pop_read && (level_q != '0);
  assign accept = push && ((level_q != LEVEL_W'(DEPTH)) || pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_q <= '0;
    end else begin
      level_q <= level_q + LEVEL_W'(accept) - LEVEL_W'(pop);
    end
  end

  // FOLLOWED ENTRY
  // One accepted push, chosen freely, is followed with its position behind
  // the head. Its position falls by one at every pop, and the pop at position
  // 0 takes it out.
  logic                              following_q;
  logic              [POINTER_W-1:0] position_q;
  kfs_search_entry_t                 followed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      following_q <= 1'b0;
    end else if (!following_q) begin
      if (accept && follow) begin
        following_q <= 1'b1;
        position_q  <= POINTER_W'(level_q - LEVEL_W'(pop));
        followed_q  <= entry;
      end
    end else if (pop) begin
      if (position_q == '0) begin
        following_q <= 1'b0;
      end else begin
        position_q <= position_q - 1'b1;
      end
    end
  end

  // PROPERTIES
  logic settled;

  assign settled = !first_cycle && rst_n;

  always_comb begin
    if (settled) begin
      level_count : assert (level == level_q);
      level_max : assert (level_q <= LEVEL_W'(DEPTH));
      accept_event : assert (candidate_event == accept);
      drop_event : assert (dropped_event == (push && !accept));
      drop_only_full : assert (!dropped_event || ((level_q == LEVEL_W'(DEPTH)) && !pop_read));
      empty_head_zero : assert ((level_q != '0) || (head == '0));
      followed_in_queue : assert (!following_q || (LEVEL_W'(position_q) < level_q));
      followed_at_head : assert (!(following_q && (position_q == '0)) || (head == followed_q));
    end
  end

  // ARRAY PORTS
  // The register-file macros leave a read of the word written in the same
  // cycle undefined, so the queue must never issue one.
  always_comb begin
    if (settled) begin
      no_read_of_written_word :
      assert (!(u_queue.u_ram.rd_en && u_queue.u_ram.wr_en
                && (u_queue.u_ram.rd_addr == u_queue.u_ram.wr_addr)));
    end
  end

  // WHERE THE FOLLOWED ENTRY IS
  // Invariants for the induction. The followed entry sits in the array, in
  // one of the three read stages, or in its prefetch slot, and the harness
  // follows it by the queue's own fetch and bypass decisions.
  typedef enum logic [2:0] {
    IN_ARRAY,
    IN_READ_PORT,
    IN_ARRAY_WORD,
    IN_READ_WORD,
    IN_SLOT
  } place_e;

  logic              [POINTER_W-1:0] pointer;  // array address of the followed entry
  logic              [POINTER_W-1:0] head_pointer;
  logic              [POINTER_W-1:0] tail_pointer;
  logic              [POINTER_W-1:0] fetch_pointer;
  logic              [          2:0] ahead;
  logic              [          3:1] read_valid;
  logic              [          1:0] slot;
  place_e                            place_q;
  logic                              fetched_q;  // the followed entry came through a read
  kfs_search_entry_t                 array_entry;
  kfs_search_entry_t                 slot_entry;

  assign head_pointer  = u_queue.head_q;
  assign tail_pointer  = u_queue.tail_q;
  assign fetch_pointer = u_queue.fetch_q;
  assign ahead         = u_queue.ahead_q;
  assign read_valid    = u_queue.read_valid_q;
  assign pointer       = head_pointer + position_q;
  assign slot          = pointer[1:0];
  assign array_entry   = u_queue.u_ram.g_flops.mem[pointer];
  assign slot_entry    = u_queue.slot_q[slot];

  always_ff @(posedge clk) begin
    if (!following_q) begin
      place_q   <= u_queue.bypass ? IN_SLOT : IN_ARRAY;
      fetched_q <= 1'b0;
    end else begin
      if (place_q == IN_READ_WORD) begin
        fetched_q <= 1'b1;
      end
      unique case (place_q)
        IN_ARRAY: begin
          if (u_queue.fetch && (fetch_pointer == pointer)) begin
            place_q <= IN_READ_PORT;
          end
        end
        IN_READ_PORT:  place_q <= IN_ARRAY_WORD;
        IN_ARRAY_WORD: place_q <= IN_READ_WORD;
        IN_READ_WORD:  place_q <= IN_SLOT;
        default:       place_q <= IN_SLOT;
      endcase
    end
  end

  always_comb begin
    if (settled) begin
      ahead_max : assert (ahead <= 3'(AHEAD));
      ahead_within_level : assert (LEVEL_W'(ahead) <= level_q);
      ahead_not_empty : assert ((level_q == '0) || (ahead != '0));
      tail_follows_head : assert (tail_pointer == head_pointer + POINTER_W'(level_q));
      fetch_follows_head : assert (fetch_pointer == head_pointer + POINTER_W'(ahead));
      read_port_slot : assert (u_queue.u_ram.g_flops.rd_addr_q[1:0] == u_queue.read_slot_q[1]);
      read_stages :
      assert ((!read_valid[1] || (u_queue.u_ram.g_flops.rd_en_q
                                  && u_queue.u_ram.g_flops.u_read_mux.slice_read_q[0]))
              && (!read_valid[2] || u_queue.u_ram.g_flops.u_read_mux.slice_load_q[0]));

      if (following_q) begin
        followed_ahead : assert ((place_q == IN_ARRAY) == (position_q >= POINTER_W'(ahead)));
        followed_head_in_slot : assert ((position_q != '0) || (place_q == IN_SLOT));
        unique case (place_q)
          IN_ARRAY: begin
            if (u_queue.u_ram.g_flops.wr_en_q && (u_queue.u_ram.g_flops.wr_addr_q == pointer)) begin
              followed_being_written : assert (u_queue.u_ram.g_flops.wr_data_q == followed_q);
            end else begin
              followed_in_array : assert (array_entry == followed_q);
            end
          end
          IN_READ_PORT: begin
            followed_at_read_port :
            assert (read_valid[1] && (u_queue.u_ram.g_flops.rd_addr_q == pointer)
                    && (array_entry == followed_q));
          end
          IN_ARRAY_WORD: begin
            followed_in_array_word :
            assert (read_valid[2] && (u_queue.read_slot_q[2] == slot)
                    && (u_queue.u_ram.g_flops.array_word_q == followed_q));
          end
          IN_READ_WORD: begin
            followed_in_read_word :
            assert (read_valid[3] && (u_queue.read_slot_q[3] == slot)
                    && (u_queue.u_ram.rd_data == followed_q));
          end
          default: begin
            followed_in_slot : assert (slot_entry == followed_q);
            slot_not_refilled :
            assert (!(read_valid[1] && (u_queue.read_slot_q[1] == slot))
                    && !(read_valid[2] && (u_queue.read_slot_q[2] == slot))
                    && !(read_valid[3] && (u_queue.read_slot_q[3] == slot)));
          end
        endcase
      end
    end
  end

`ifdef QUEUE_FORMAL_COVER
  // REACHABILITY
  always_comb begin
    if (settled) begin
      cover_full : cover (level_q == LEVEL_W'(DEPTH));
      cover_drop : cover (dropped_event);
      cover_push_pop_full : cover (push && pop && (level_q == LEVEL_W'(DEPTH)));
      cover_push_pop_one : cover (push && pop && (level_q == LEVEL_W'(1)));
      cover_pop_empty : cover (pop_read && (level_q == '0));
      cover_followed_out :
      cover (following_q && (position_q == '0) && pop && (u_queue.ahead_q == 3'(AHEAD)));
      cover_followed_deep : cover (following_q && (position_q == POINTER_W'(DEPTH - 1)));
      cover_fetched_out_fast :
      cover (following_q && (position_q == '0) && pop && fetched_q && pop_read_q2);
    end
  end
`endif

endmodule
