// Frame beats, shift copy and saturation count of the Stokes unit.
module kfs_stokes_frame
  import kfs_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only stokes_shift is used here
    input  kfs_cfg_t                            cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kfs_frame_t                          separate_stokes_frame,
    input  logic       [CHANNELS_PER_CYCLE-1:0] saturated_s5,
    output logic       [                   4:0] shift_s1,
    output kfs_frame_t                          stokes_sk_frame,
    output logic                                stokes_ctrl_saturation_event
);

  // SIZES
  localparam int unsigned STAGES = 7;
  localparam int unsigned COUNT_W = 16;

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

  // Every channel keeps its own copy of the later shift stages.
  always_ff @(posedge clk) begin
    shift_s1 <= shift_s0;
  end

  // STAGE 6, SATURATION COUNT
  logic [        2:0] s6_count;
  logic [COUNT_W-1:0] spectrum_count_q;
  logic [  COUNT_W:0] spectrum_total;
  logic [  COUNT_W:0] status_total;
  logic [COUNT_W-1:0] status_count;

  always_ff @(posedge clk) begin
    s6_count <= 3'($countones(saturated_s5));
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
  kfs_status_t out_status_q;
  logic        out_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_event_q <= 1'b0;
    end else begin
      out_event_q <= end_pipe[5] & (spectrum_total != '0);
    end
  end

  always_ff @(posedge clk) begin
    out_status_q                  <= status_pipe[5];
    out_status_q.saturation_count <= status_count;
  end

  assign stokes_sk_frame.valid        = valid_pipe[6];
  assign stokes_sk_frame.frame_start  = start_pipe[6];
  assign stokes_sk_frame.frame_end    = end_pipe[6];
  assign stokes_sk_frame.tag          = tag_pipe[6];
  assign stokes_sk_frame.status       = out_status_q;
  assign stokes_ctrl_saturation_event = out_event_q;

endmodule
