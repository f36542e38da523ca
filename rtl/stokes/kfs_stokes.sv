// Stokes products of X and Y, scaled, rounded and saturated to 16 bits.
module kfs_stokes
  import kfs_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only stokes_shift is used here
    input  kfs_cfg_t             cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kfs_frame_t           separate_stokes_frame,
    input  kfs_channels_t        separate_stokes_x,
    input  kfs_channels_t        separate_stokes_y,
    output kfs_frame_t           stokes_sk_frame,
    output kfs_stokes_channels_t stokes_sk_data,
    output logic                 stokes_ctrl_saturation_event
);

  // SIZES
  localparam int unsigned CHANNELS = CHANNELS_PER_CYCLE;
  localparam int unsigned SPLIT_W = 9;  // multiplier low part
  localparam int unsigned PARTIAL_W = DATA_W + SPLIT_W + 2;
  localparam int unsigned VALUE_W = 2 * DATA_W + 1;  // 37-bit full-precision sum
  localparam int unsigned CLAMP_W = STOKES_W + 2;
  localparam int unsigned STAGES = 7;
  localparam int unsigned COUNT_W = 16;

  typedef logic signed [DATA_W-1:0] data_t;
  typedef logic signed [PARTIAL_W-1:0] partial_t;
  typedef logic signed [VALUE_W-1:0] value_t;
  typedef logic signed [CLAMP_W-1:0] clamp_t;

  // Products per channel: xx, yy, xy_re, xy_im
  localparam int unsigned PRODUCTS = 4;

  // FRAME DELAY LINE
  logic        [STAGES-1:0] valid_pipe;
  logic        [STAGES-1:0] start_pipe;
  logic        [STAGES-1:0] end_pipe;
  kfs_tag_t    [STAGES-1:0] tag_pipe;
  kfs_status_t [STAGES-2:0] status_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
      start_pipe <= '0;
      end_pipe   <= '0;
    end else begin
      valid_pipe <= {valid_pipe[STAGES-2:0], separate_stokes_frame.valid};
      start_pipe <= {
        start_pipe[STAGES-2:0], separate_stokes_frame.valid & separate_stokes_frame.frame_start
      };
      end_pipe <= {
        end_pipe[STAGES-2:0], separate_stokes_frame.valid & separate_stokes_frame.frame_end
      };
    end
  end

  always_ff @(posedge clk) begin
    tag_pipe    <= {tag_pipe[STAGES-2:0], separate_stokes_frame.tag};
    status_pipe <= {status_pipe[STAGES-3:0], separate_stokes_frame.status};
  end

  // SHIFT REGISTER COPY
  logic                      shift_loaded_q;
  logic [CONFIG_COUNT_W-1:0] shift_count_q;
  logic [               4:0] shift_q;
  logic                      shift_load;
  logic [               4:0] shift_s0;

  assign shift_load = separate_stokes_frame.valid & separate_stokes_frame.frame_start
                    & (~shift_loaded_q
                       | (separate_stokes_frame.tag.config_count != shift_count_q));
  assign shift_s0 = shift_load ? cfg.stokes_shift : shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_loaded_q <= 1'b0;
      shift_count_q  <= '0;
      shift_q        <= '0;
    end else if (shift_load) begin
      shift_loaded_q <= 1'b1;
      shift_count_q  <= separate_stokes_frame.tag.config_count;
      shift_q        <= cfg.stokes_shift;
    end
  end

  // STAGE 1, INPUT REGISTER
  data_t [CHANNELS-1:0] s1_xr;
  data_t [CHANNELS-1:0] s1_xi;
  data_t [CHANNELS-1:0] s1_yr;
  data_t [CHANNELS-1:0] s1_yi;
  logic  [         4:0] s1_shift;

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      s1_xr[c] <= separate_stokes_x[c].re;
      s1_xi[c] <= separate_stokes_x[c].im;
      s1_yr[c] <= separate_stokes_y[c].re;
      s1_yi[c] <= separate_stokes_y[c].im;
    end
    s1_shift <= shift_s0;
  end

  // STAGE 2, PARTIAL PRODUCTS
  // Each 18 x 18 product is split on the second factor into a signed high
  // part and an unsigned 9-bit low part.
  /* verilator lint_off UNUSEDSIGNAL */  // each function uses its own half of b
  function automatic partial_t times_high(data_t a, data_t b);
    logic signed [DATA_W-SPLIT_W-1:0] high;
    high = b[DATA_W-1:SPLIT_W];
    return PARTIAL_W'(a * high);
  endfunction

  function automatic partial_t times_low(data_t a, data_t b);
    logic signed [SPLIT_W:0] low;
    low = {1'b0, b[SPLIT_W-1:0]};
    return PARTIAL_W'(a * low);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Operands of each output, value = a.b + c.d (or a.b - c.d for xy_im)
  data_t [CHANNELS-1:0][PRODUCTS-1:0] factor_a;
  data_t [CHANNELS-1:0][PRODUCTS-1:0] factor_b;
  data_t [CHANNELS-1:0][PRODUCTS-1:0] factor_c;
  data_t [CHANNELS-1:0][PRODUCTS-1:0] factor_d;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      factor_a[c] = {s1_xi[c], s1_xr[c], s1_yr[c], s1_xr[c]};
      factor_b[c] = {s1_yr[c], s1_yr[c], s1_yr[c], s1_xr[c]};
      factor_c[c] = {s1_yi[c], s1_xi[c], s1_yi[c], s1_xi[c]};
      factor_d[c] = {s1_xr[c], s1_yi[c], s1_yi[c], s1_xi[c]};
    end
  end

  // The two products of an output are summed in stage 3, not here, because a
  // multiply followed by a sum did not fit the cycle with the margin.
  partial_t [CHANNELS-1:0][PRODUCTS-1:0] s2_high_ab;
  partial_t [CHANNELS-1:0][PRODUCTS-1:0] s2_low_ab;
  partial_t [CHANNELS-1:0][PRODUCTS-1:0] s2_high_cd;
  partial_t [CHANNELS-1:0][PRODUCTS-1:0] s2_low_cd;
  logic     [         4:0]               s2_shift;

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      for (int p = 0; p < PRODUCTS; p++) begin
        s2_high_ab[c][p] <= times_high(factor_a[c][p], factor_b[c][p]);
        s2_low_ab[c][p]  <= times_low(factor_a[c][p], factor_b[c][p]);
        s2_high_cd[c][p] <= times_high(factor_c[c][p], factor_d[c][p]);
        s2_low_cd[c][p]  <= times_low(factor_c[c][p], factor_d[c][p]);
      end
    end
    s2_shift <= s1_shift;
  end

  // STAGE 3, FULL-PRECISION VALUES
  // The low 9 bits are summed on their own and their carry joins the upper
  // sum, so no adder is wider than 28 bits.
  localparam int unsigned UPPER_W = VALUE_W - SPLIT_W;
  localparam int unsigned XY_IM = 3;

  typedef logic signed [SPLIT_W+1:0] low_t;
  typedef logic signed [UPPER_W-1:0] upper_t;

  value_t [CHANNELS-1:0][PRODUCTS-1:0] s3_value;
  logic   [         4:0]               s3_shift;

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      for (int p = 0; p < PRODUCTS; p++) begin
        low_t   low_ab;
        low_t   low_cd;
        low_t   low_sum;
        low_t   low_carry;
        upper_t upper;
        low_ab = low_t'({1'b0, s2_low_ab[c][p][SPLIT_W-1:0]});
        low_cd = low_t'({1'b0, s2_low_cd[c][p][SPLIT_W-1:0]});
        if (p == XY_IM) begin
          low_sum = low_ab - low_cd;
          low_carry = low_sum >>> SPLIT_W;
          upper = upper_t'(s2_high_ab[c][p]) - upper_t'(s2_high_cd[c][p])
                + upper_t'(s2_low_ab[c][p] >>> SPLIT_W) - upper_t'(s2_low_cd[c][p] >>> SPLIT_W)
                + upper_t'(low_carry);
        end else begin
          low_sum = low_ab + low_cd;
          low_carry = low_sum >>> SPLIT_W;
          upper = upper_t'(s2_high_ab[c][p]) + upper_t'(s2_high_cd[c][p])
                + upper_t'(s2_low_ab[c][p] >>> SPLIT_W) + upper_t'(s2_low_cd[c][p] >>> SPLIT_W)
                + upper_t'(low_carry);
        end
        s3_value[c][p] <= {upper, low_sum[SPLIT_W-1:0]};
      end
    end
    s3_shift <= s2_shift;
  end

  // STAGE 4, SHIFT AND CLAMP
  // Shift by one less than the setting and keep the round bit. Values beyond
  // the clamp saturate whatever the rounding does, so 18 bits are enough.
  localparam clamp_t CLAMP_MAX = (1 <<< (CLAMP_W - 1)) - 1;
  localparam clamp_t CLAMP_MIN = -(1 <<< (CLAMP_W - 1));

  clamp_t [CHANNELS-1:0][PRODUCTS-1:0] s4_value;
  logic                                s4_round;

  always_ff @(posedge clk) begin
    logic [4:0] pre_shift;
    pre_shift = (s3_shift == '0) ? '0 : s3_shift - 1'b1;
    for (int c = 0; c < CHANNELS; c++) begin
      for (int p = 0; p < PRODUCTS; p++) begin
        value_t shifted;
        shifted = s3_value[c][p] >>> pre_shift;
        if (shifted > VALUE_W'(CLAMP_MAX)) begin
          s4_value[c][p] <= CLAMP_MAX;
        end else if (shifted < VALUE_W'(CLAMP_MIN)) begin
          s4_value[c][p] <= CLAMP_MIN;
        end else begin
          s4_value[c][p] <= shifted[CLAMP_W-1:0];
        end
      end
    end
    s4_round <= (s3_shift != '0);
  end

  // STAGE 5, ROUND AND SATURATE
  localparam int unsigned ROUND_W = CLAMP_W + 1;
  typedef logic signed [ROUND_W-1:0] round_t;
  localparam round_t UNSIGNED_MAX = (1 <<< STOKES_W) - 1;
  localparam round_t SIGNED_MAX = (1 <<< (STOKES_W - 1)) - 1;
  localparam round_t SIGNED_MIN = -(1 <<< (STOKES_W - 1));

  kfs_stokes_channels_t s5_data;
  logic [CHANNELS-1:0] s5_saturated;

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      round_t rounded[PRODUCTS];
      logic [PRODUCTS-1:0] saturated;
      for (int p = 0; p < PRODUCTS; p++) begin
        round_t widened;
        widened = ROUND_W'(s4_value[c][p]);
        rounded[p] = s4_round ? (widened + round_t'(1)) >>> 1 : widened;
      end

      saturated[0] = rounded[0] > UNSIGNED_MAX;
      saturated[1] = rounded[1] > UNSIGNED_MAX;
      saturated[2] = (rounded[2] > SIGNED_MAX) | (rounded[2] < SIGNED_MIN);
      saturated[3] = (rounded[3] > SIGNED_MAX) | (rounded[3] < SIGNED_MIN);

      s5_data[c].xx <= saturated[0] ? '1 : rounded[0][STOKES_W-1:0];
      s5_data[c].yy <= saturated[1] ? '1 : rounded[1][STOKES_W-1:0];
      s5_data[c].xy_re <= !saturated[2] ? rounded[2][STOKES_W-1:0]
                        : rounded[2][ROUND_W-1] ? SIGNED_MIN[STOKES_W-1:0] : SIGNED_MAX[STOKES_W-1:0];
      s5_data[c].xy_im <= !saturated[3] ? rounded[3][STOKES_W-1:0]
                        : rounded[3][ROUND_W-1] ? SIGNED_MIN[STOKES_W-1:0] : SIGNED_MAX[STOKES_W-1:0];
      s5_saturated[c] <= |saturated;
    end
  end

  // STAGE 6, SATURATION COUNT
  logic                 [        2:0] s6_count;
  kfs_stokes_channels_t               s6_data;
  logic                 [COUNT_W-1:0] spectrum_count_q;
  logic                 [  COUNT_W:0] spectrum_total;
  logic                 [  COUNT_W:0] status_total;
  logic                 [COUNT_W-1:0] status_count;

  always_ff @(posedge clk) begin
    s6_count <= 3'($countones(s5_saturated));
    s6_data  <= s5_data;
  end

  // Both sums cap at 16 bits, and the spectrum sum restarts on frame_start.
  always_comb begin
    logic [COUNT_W:0] previous;
    previous = start_pipe[5] ? '0 : {1'b0, spectrum_count_q};
    spectrum_total = previous + (COUNT_W + 1)'(s6_count);
    if (spectrum_total[COUNT_W]) begin
      spectrum_total = {1'b0, {COUNT_W{1'b1}}};
    end
    status_total = {1'b0, status_pipe[5].saturation_count} + spectrum_total;
    status_count = status_total[COUNT_W] ? '1 : status_total[COUNT_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[5]) begin
      spectrum_count_q <= spectrum_total[COUNT_W-1:0];
    end
  end

  // STAGE 7, OUTPUT
  kfs_stokes_channels_t out_data_q;
  kfs_status_t          out_status_q;
  logic                 out_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_event_q <= 1'b0;
    end else begin
      out_event_q <= end_pipe[5] & (spectrum_total != '0);
    end
  end

  always_ff @(posedge clk) begin
    out_data_q                    <= s6_data;
    out_status_q                  <= status_pipe[5];
    out_status_q.saturation_count <= status_count;
  end

  assign stokes_sk_frame.valid        = valid_pipe[6];
  assign stokes_sk_frame.frame_start  = start_pipe[6];
  assign stokes_sk_frame.frame_end    = end_pipe[6];
  assign stokes_sk_frame.tag          = tag_pipe[6];
  assign stokes_sk_frame.status       = out_status_q;
  assign stokes_sk_data               = out_data_q;
  assign stokes_ctrl_saturation_event = out_event_q;

endmodule
