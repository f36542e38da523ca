// Search port into the filterbank accumulator: value store, arbitration and read return.
module kfs_dedisp_port
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // VALUE STORE
    input  kfs_fb_value_t filterbank_dedisp_value,
    input  logic          store_enable,             // the run stages the value store
    output logic          port_walk_store_pending,  // a complete value word waits for its write

    // CLIENTS, in falling priority after the value store
    input  kfs_overlay_req_t                      admission_port_request,   // writes only
    output logic                                  port_admission_grant,
    input  kfs_overlay_req_t                      walk_port_request,
    output logic                                  port_walk_grant,
    output logic                                  port_walk_rdata_valid,
    input  kfs_overlay_req_t                      boxcar_port_request,
    output logic                                  port_boxcar_grant,
    output logic                                  port_boxcar_rdata_valid,
    output logic             [OVERLAY_DATA_W-1:0] port_rdata,

    // OVERLAY
    output kfs_overlay_req_t dedisp_filterbank_overlay,
    input  kfs_overlay_rsp_t filterbank_dedisp_overlay
);

  // SIZES
  localparam int unsigned POINTS = 1 << LOG2_POINTS;
  localparam int unsigned REGION_START = POINTS / 256;
  localparam int unsigned SLOTS_PER_WORD = 25;
  localparam int unsigned INDEX_W = LOG2_POINTS - 7;  // value words of one slot
  localparam int unsigned QUEUE_DEPTH = 2;

  typedef enum logic [1:0] {
    CLIENT_STORE,
    CLIENT_ADMISSION,
    CLIENT_WALK,
    CLIENT_BOXCAR
  } client_e;

  typedef struct packed {
    logic [OVERLAY_ADDR_W-1:0] address;
    logic [OVERLAY_DATA_W-1:0] data;
  } store_write_t;

  function automatic int unsigned value_words_at(int unsigned log2);
    return ((POINTS >> (log2 + 1)) + SLOTS_PER_WORD - 1) / SLOTS_PER_WORD;
  endfunction

  // RUN MARKS
  /* verilator lint_off UNUSEDSIGNAL */  // the port takes the beats and marks only
  kfs_fb_value_t value;
  /* verilator lint_on UNUSEDSIGNAL */
  logic run_open_q;
  logic store_on;
  logic [OVERLAY_ADDR_W-1:0] value_words;

  assign value = filterbank_dedisp_value;
  // The restart mark closes any open record, and store_enable stays low
  // while the old run's last beats arrive.
  assign store_on = store_enable && run_open_q && !value.restart && !value.run_end
                  && value.enable && value.channel_log2 >= 3'd4;

  always_comb begin
    case (value.channel_log2)
      3'd5: value_words = OVERLAY_ADDR_W'(value_words_at(5));
      3'd6: value_words = OVERLAY_ADDR_W'(value_words_at(6));
      default: value_words = OVERLAY_ADDR_W'(value_words_at(4));
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_open_q <= 1'b0;
    end else if (value.restart) begin
      run_open_q <= 1'b1;
    end else if (value.run_end) begin
      run_open_q <= 1'b0;
    end
  end

  // VALUE STAGING
  // Channel o of slot s goes to word R_0 + sQ + o/25, byte o mod 25. A beat
  // that crosses a word boundary completes the staged word and leaves its
  // last values in a fresh one. After the record's last beat that fresh word
  // is written on its own in a following cycle.
  logic [SLOTS_PER_WORD-1:0][7:0] stage_q;
  logic [4:0] stage_slot_q;  // next byte
  logic [INDEX_W-1:0] stage_index_q;
  logic record_open_q;
  logic value_slot_q;  // record parity, t mod 2
  logic flush_q;  // the staged word ends the record
  logic beat_take;
  logic [SLOTS_PER_WORD-1:0][7:0] merged;
  logic [SLOTS_PER_WORD-1:0][7:0] spill;
  logic [4:0] beat_slot;
  logic [INDEX_W-1:0] beat_index;
  logic [5:0] beat_end;  // byte after the beat
  logic beat_fills;
  logic store_push;
  logic flush_push;
  store_write_t push_entry;
  logic [OVERLAY_ADDR_W-1:0] slot_start;

  store_write_t queue_q[QUEUE_DEPTH];
  logic [1:0] queue_count_q;
  logic store_grant;

  assign beat_take  = store_on && value.valid && !flush_q && (value.record_start || record_open_q);
  assign slot_start = OVERLAY_ADDR_W'(REGION_START) + (value_slot_q ? value_words : '0);

  // A record's first beat starts a clean word whatever was staged before.
  assign beat_slot  = value.record_start ? '0 : stage_slot_q;
  assign beat_index = value.record_start ? '0 : stage_index_q;

  always_comb begin
    merged = value.record_start ? '0 : stage_q;
    spill  = '0;
    for (int i = 0; i < CHANNELS_PER_CYCLE; i++) begin
      logic [5:0] byte_index;
      byte_index = 6'(beat_slot) + 6'(i);
      if (byte_index < 6'(SLOTS_PER_WORD)) begin
        merged[5'(byte_index)] = value.value[i];
      end else begin
        spill[5'(byte_index-6'(SLOTS_PER_WORD))] = value.value[i];
      end
    end
    beat_end   = 6'(beat_slot) + 6'(CHANNELS_PER_CYCLE);
    beat_fills = beat_end >= 6'(SLOTS_PER_WORD);
  end

  assign store_push = beat_take && (beat_fills || value.record_end);
  assign flush_push = flush_q && queue_count_q != 2'(QUEUE_DEPTH);

  always_comb begin
    push_entry.address = slot_start + OVERLAY_ADDR_W'(flush_q ? stage_index_q : beat_index);
    push_entry.data = flush_q ? stage_q : merged;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_slot_q  <= '0;
      stage_index_q <= '0;
      record_open_q <= 1'b0;
      value_slot_q  <= 1'b0;
      flush_q       <= 1'b0;
    end else if (!store_on) begin
      stage_slot_q  <= '0;
      stage_index_q <= '0;
      record_open_q <= 1'b0;
      flush_q       <= 1'b0;
      if (value.restart) begin
        value_slot_q <= 1'b0;
      end
    end else if (flush_q) begin
      if (flush_push) begin
        stage_slot_q  <= '0;
        stage_index_q <= '0;
        value_slot_q  <= ~value_slot_q;
        flush_q       <= 1'b0;
      end
    end else if (beat_take) begin
      if (value.record_end && (!beat_fills || beat_end == 6'(SLOTS_PER_WORD))) begin
        stage_slot_q  <= '0;
        stage_index_q <= '0;
        record_open_q <= 1'b0;
        value_slot_q  <= ~value_slot_q;
      end else if (beat_fills) begin
        stage_slot_q  <= 5'(beat_end - 6'(SLOTS_PER_WORD));
        stage_index_q <= beat_index + 1'b1;
        record_open_q <= !value.record_end;
        flush_q       <= value.record_end;
      end else begin
        stage_slot_q  <= 5'(beat_end);
        record_open_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flush_push) begin
      stage_q <= '0;
    end else if (beat_take) begin
      if (beat_fills) begin
        stage_q <= spill;
      end else if (value.record_end) begin
        stage_q <= '0;
      end else begin
        stage_q <= merged;
      end
    end
  end

  // STORE QUEUE
  logic push_slot;

  assign push_slot = (queue_count_q == 2'd2) || (queue_count_q == 2'd1 && !store_grant);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else if (!store_on) begin
      queue_count_q <= '0;
    end else begin
      queue_count_q <= queue_count_q + 2'(store_push || flush_push) - 2'(store_grant);
    end
  end

  always_ff @(posedge clk) begin
    if (store_grant) begin
      queue_q[0] <= queue_q[1];
    end
    if (store_push || flush_push) begin
      queue_q[push_slot] <= push_entry;
    end
  end

  assign port_walk_store_pending = queue_count_q != '0 || flush_q;

  // ARBITRATION
  // The grant returns in the request cycle, so each client holds its request
  // until its grant.
  client_e client;
  logic request_valid;

  always_comb begin
    request_valid = run_open_q && !value.run_end;
    dedisp_filterbank_overlay = '0;
    client = CLIENT_STORE;
    if (queue_count_q != '0) begin
      dedisp_filterbank_overlay.valid   = 1'b1;
      dedisp_filterbank_overlay.write   = 1'b1;
      dedisp_filterbank_overlay.address = queue_q[0].address;
      dedisp_filterbank_overlay.wdata   = queue_q[0].data;
    end else if (admission_port_request.valid) begin
      dedisp_filterbank_overlay = admission_port_request;
      client = CLIENT_ADMISSION;
    end else if (walk_port_request.valid) begin
      dedisp_filterbank_overlay = walk_port_request;
      client = CLIENT_WALK;
    end else if (boxcar_port_request.valid) begin
      dedisp_filterbank_overlay = boxcar_port_request;
      client = CLIENT_BOXCAR;
    end
    dedisp_filterbank_overlay.valid = dedisp_filterbank_overlay.valid && request_valid;
  end

  always_comb begin
    logic grant;
    grant = filterbank_dedisp_overlay.grant && dedisp_filterbank_overlay.valid;
    store_grant = grant && client == CLIENT_STORE;
    port_admission_grant = grant && client == CLIENT_ADMISSION;
    port_walk_grant = grant && client == CLIENT_WALK;
    port_boxcar_grant = grant && client == CLIENT_BOXCAR;
  end

  // READ RETURN
  // Reads in flight at a run end are dropped here, so no client sees data
  // of an abandoned request.
  logic [RAM_READ_LATENCY-1:0] read_walk_q;
  logic [RAM_READ_LATENCY-1:0] read_boxcar_q;
  logic return_walk;
  logic return_boxcar;

  assign return_walk = filterbank_dedisp_overlay.rdata_valid && read_walk_q[RAM_READ_LATENCY-1];
  assign return_boxcar = filterbank_dedisp_overlay.rdata_valid && read_boxcar_q[RAM_READ_LATENCY-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_walk_q             <= '0;
      read_boxcar_q           <= '0;
      port_walk_rdata_valid   <= 1'b0;
      port_boxcar_rdata_valid <= 1'b0;
    end else if (value.run_end) begin
      read_walk_q             <= '0;
      read_boxcar_q           <= '0;
      port_walk_rdata_valid   <= 1'b0;
      port_boxcar_rdata_valid <= 1'b0;
    end else begin
      read_walk_q <= {
        read_walk_q[RAM_READ_LATENCY-2:0], port_walk_grant && !walk_port_request.write
      };
      read_boxcar_q <= {
        read_boxcar_q[RAM_READ_LATENCY-2:0], port_boxcar_grant && !boxcar_port_request.write
      };
      port_walk_rdata_valid <= return_walk;
      port_boxcar_rdata_valid <= return_boxcar;
    end
  end

  always_ff @(posedge clk) begin
    if (return_walk || return_boxcar) begin
      port_rdata <= filterbank_dedisp_overlay.rdata;
    end
  end

endmodule
