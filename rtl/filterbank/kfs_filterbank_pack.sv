// Filterbank gain, offset, requantization and packing into record beats.
module kfs_filterbank_pack
  import kfs_pkg::*;
#(
    parameter int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT,
    localparam int unsigned GROUP_W = LOG2_POINTS - LOG2_LANES
) (
    input logic clk,
    input logic rst_n,
    input logic beat_valid,
    input logic [CHANNELS_PER_CYCLE-1:0][24:0] beat_sum,
    input logic [CHANNELS_PER_CYCLE-1:0][14:0] beat_gain,
    input logic [CHANNELS_PER_CYCLE-1:0][7:0] beat_offset,
    input logic [GROUP_W-1:0] beat_group,  // four output channels per group
    input logic beat_last,  // last group of the record
    input logic [1:0] beat_bits,
    input logic [4:0] beat_shift,
    input logic [2:0] beat_channel_log2,
    input logic abort_request,
    output kfs_record_ctrl_t filterbank_dma_ctrl,
    output logic [AXI_DATA_W-1:0] filterbank_dma_data,
    output logic pack_busy,
    input kfs_fb_value_t tap_marks,  // run marks and loaded settings
    output kfs_fb_value_t filterbank_dedisp_value
);

  // SIZES
  localparam int unsigned LANES_OUT = CHANNELS_PER_CYCLE;
  localparam int unsigned SUM_W = 25;
  localparam int unsigned GAIN_W = 15;
  localparam int unsigned SPLIT_W = 13;  // low part of the accumulator
  localparam int unsigned PRODUCT_W = SUM_W + GAIN_W;
  localparam int unsigned CLAMP_W = 10;
  localparam logic [CLAMP_W-1:0] CLAMP_MAX = '1;
  localparam int unsigned STAGES = 4;

  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic               last;
    logic [1:0]         bits;
    logic [2:0]         channel_log2;
  } beat_info_t;

  // CONTROL DELAY LINE
  logic       [STAGES-1:0] valid_pipe;
  beat_info_t [STAGES-1:0] info_pipe;
  logic       [       4:0] shift_s1;
  logic       [       4:0] shift_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[STAGES-2:0], beat_valid};
    end
  end

  always_ff @(posedge clk) begin
    info_pipe <= {
      info_pipe[STAGES-2:0], beat_info_t'{beat_group, beat_last, beat_bits, beat_channel_log2}
    };
    shift_s1 <= beat_shift;
    shift_s2 <= shift_s1;
  end

  // STAGE 1, PARTIAL PRODUCTS
  logic [LANES_OUT-1:0][SUM_W-SPLIT_W+GAIN_W-1:0] s1_high;
  logic [LANES_OUT-1:0][      SPLIT_W+GAIN_W-1:0] s1_low;
  logic [LANES_OUT-1:0][                     7:0] s1_offset;

  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES_OUT; i++) begin
      s1_high[i]   <= beat_sum[i][SUM_W-1:SPLIT_W] * beat_gain[i];
      s1_low[i]    <= beat_sum[i][SPLIT_W-1:0] * beat_gain[i];
      s1_offset[i] <= beat_offset[i];
    end
  end

  // STAGE 2, PRODUCT
  logic [LANES_OUT-1:0][PRODUCT_W-1:0] s2_product;
  logic [LANES_OUT-1:0][          7:0] s2_offset;

  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES_OUT; i++) begin
      logic [PRODUCT_W-SPLIT_W-1:0] upper;
      upper = (PRODUCT_W - SPLIT_W)'(s1_high[i])
            + (PRODUCT_W - SPLIT_W)'(s1_low[i][SPLIT_W+GAIN_W-1:SPLIT_W]);
      s2_product[i] <= {upper, s1_low[i][SPLIT_W-1:0]};
      s2_offset[i]  <= s1_offset[i];
    end
  end

  // STAGE 3, SHIFT AND CLAMP
  // Shift by one less than the setting and keep the round bit. Anything at
  // the clamp saturates the output whatever the offset, so 10 bits are enough.
  logic [LANES_OUT-1:0][CLAMP_W-1:0] s3_value;
  logic [LANES_OUT-1:0][        7:0] s3_offset;
  logic                              s3_round;

  always_ff @(posedge clk) begin
    logic [4:0] pre_shift;
    pre_shift = (shift_s2 == '0) ? '0 : shift_s2 - 1'b1;
    for (int i = 0; i < LANES_OUT; i++) begin
      logic [PRODUCT_W-1:0] shifted;
      shifted = s2_product[i] >> pre_shift;
      s3_value[i]  <= (shifted > PRODUCT_W'(CLAMP_MAX)) ? CLAMP_MAX : shifted[CLAMP_W-1:0];
      s3_offset[i] <= s2_offset[i];
    end
    s3_round <= (shift_s2 != '0);
  end

  // STAGE 4, ROUND, OFFSET AND CLIP
  logic [LANES_OUT-1:0][7:0] s4_value;

  always_ff @(posedge clk) begin
    logic [7:0] top;
    case (info_pipe[2].bits)
      2'd0:    top = 8'd255;
      2'd1:    top = 8'd15;
      default: top = 8'd3;
    endcase
    for (int i = 0; i < LANES_OUT; i++) begin
      logic        [  CLAMP_W:0] rounded;
      logic signed [CLAMP_W+1:0] total;
      rounded = s3_round ? (CLAMP_W + 1)'((CLAMP_W + 1)'(s3_value[i]) + 1'b1) >> 1
                         : (CLAMP_W + 1)'(s3_value[i]);
      total = $signed({1'b0, rounded}) + (CLAMP_W + 2)'($signed(s3_offset[i]));
      if (total < 0) begin
        s4_value[i] <= '0;
      end else if (total > $signed({4'b0, top})) begin
        s4_value[i] <= top;
      end else begin
        s4_value[i] <= total[7:0];
      end
    end
  end

  // STAGE 5, PACKER
  // A beat holds 4, 8 or 16 groups. A beat is sent when its last group is
  // placed or the record ends, and unused bits stay zero.
  logic       [     AXI_DATA_W-1:0] beat_q;
  logic       [     AXI_DATA_W-1:0] beat_next;
  logic                             beat_send;
  logic                             beat_first;
  logic       [                3:0] group_position;
  logic       [                3:0] groups_per_beat_m1;
  logic       [RECORD_LENGTH_W-1:0] record_length;
  beat_info_t                       info_s4;

  assign info_s4 = info_pipe[3];

  always_comb begin
    logic [AXI_DATA_W-1:0] placed;
    logic [           4:0] payload_log2;
    case (info_s4.bits)
      2'd0:    groups_per_beat_m1 = 4'd3;
      2'd1:    groups_per_beat_m1 = 4'd7;
      default: groups_per_beat_m1 = 4'd15;
    endcase
    group_position = 4'(info_s4.group) & groups_per_beat_m1;

    placed = '0;
    for (int i = 0; i < LANES_OUT; i++) begin
      case (info_s4.bits)
        2'd0:    placed[32*group_position+8*i+:8] = s4_value[i];
        2'd1:    placed[16*group_position+4*i+:4] = s4_value[i][3:0];
        default: placed[8*group_position+2*i+:2] = s4_value[i][1:0];
      endcase
    end
    beat_next = (group_position == '0) ? placed : (beat_q | placed);
    beat_send = valid_pipe[3] & ((group_position == groups_per_beat_m1) | info_s4.last);
    beat_first = (info_s4.group & ~GROUP_W'(groups_per_beat_m1)) == '0;

    // payload bits are 2^(LOG2_POINTS-1-c) values of 8, 4 or 2 bits
    payload_log2 = 5'(LOG2_POINTS - 1) - 5'(info_s4.channel_log2) + 5'(3 - info_s4.bits);
    if (payload_log2 <= 5'd7) begin
      record_length = RECORD_LENGTH_W'(HEADER_BYTES + 16);
    end else begin
      record_length = RECORD_LENGTH_W'(HEADER_BYTES) + (RECORD_LENGTH_W'(1) << (payload_log2 - 5'd3));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[3]) begin
      beat_q <= beat_next;
    end
  end

  // RECORD CONTROL
  logic                       record_open_q;
  logic                       out_valid_q;
  logic                       out_start_q;
  logic                       out_end_q;
  logic                       out_abort_q;
  logic [RECORD_LENGTH_W-1:0] out_length_q;
  logic [     AXI_DATA_W-1:0] out_data_q;
  logic                       abort_now;

  assign abort_now = abort_request & record_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_open_q <= 1'b0;
      out_valid_q   <= 1'b0;
      out_start_q   <= 1'b0;
      out_end_q     <= 1'b0;
      out_abort_q   <= 1'b0;
    end else begin
      out_valid_q <= beat_send & ~abort_now;
      out_start_q <= beat_send & ~abort_now & beat_first;
      out_end_q   <= beat_send & ~abort_now & info_s4.last;
      out_abort_q <= abort_now;
      if (abort_now) begin
        record_open_q <= 1'b0;
      end else if (beat_send) begin
        record_open_q <= ~info_s4.last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_send) begin
      out_data_q   <= beat_next;
      out_length_q <= record_length;
    end
  end

  assign filterbank_dma_ctrl.valid        = out_valid_q;
  assign filterbank_dma_ctrl.record_start = out_start_q;
  assign filterbank_dma_ctrl.record_end   = out_end_q;
  assign filterbank_dma_ctrl.abort        = out_abort_q;
  assign filterbank_dma_ctrl.length       = out_length_q;
  assign filterbank_dma_data              = out_data_q;
  assign pack_busy                        = (|valid_pipe) | record_open_q | out_valid_q;

  // SEARCH TAP
  // Values leave as they are placed, whether or not the DMA takes the record.
  always_comb begin
    filterbank_dedisp_value = tap_marks;
    filterbank_dedisp_value.valid = valid_pipe[3];
    filterbank_dedisp_value.record_start = valid_pipe[3] & (info_s4.group == '0);
    filterbank_dedisp_value.record_end = valid_pipe[3] & info_s4.last;
    filterbank_dedisp_value.record_abort = abort_now;
    filterbank_dedisp_value.group = SEARCH_GROUP_W'(info_s4.group);
    filterbank_dedisp_value.value = s4_value;
  end

endmodule
