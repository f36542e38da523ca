// FFT input and output registers with the frame position, schedule load, tag queue and overflow pulses.
module kfs_fft_frame
  import kfs_pkg::*;
#(
    parameter  int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT,
    localparam int unsigned POSITION_W  = LOG2_POINTS - LOG2_LANES
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic               [FFT_STAGES_MAX-1:0] cfg_fft_shift,
    input  kfs_frame_t                              pfb_fft_frame,
    input  kfs_complex_lanes_t                      pfb_fft_data,
    output logic               [    POSITION_W-1:0] frame_position_next,  // to every stage
    output kfs_complex_lanes_t                      lane_data,            // into lane stage 0
    output logic                                    lane_valid,
    output logic               [FFT_STAGES_MAX-1:0] lane_shift,
    input  kfs_complex_lanes_t                      cross_data,
    input  logic                                    cross_valid,
    input  logic                                    cross_last,
    input  logic                                    cross_overflow,       // with cross_last
    input  logic               [    POSITION_W-1:0] stage_saturated,
    input  logic               [    POSITION_W-1:0] rotator_saturated,
    input  logic               [               2:0] cross_saturated,
    output kfs_frame_t                              fft_separate_frame,
    output kfs_complex_lanes_t                      fft_separate_data,
    output logic               [FFT_STAGES_MAX-1:0] fft_ctrl_overflow,
    output logic                                    fft_busy
);

  localparam int unsigned LANE_STAGES = POSITION_W;
  localparam int unsigned TAG_DEPTH = 4;
  localparam int unsigned TAG_POINTER_W = 2;

  // INPUT REGISTER
  // Every pipeline point derives its positions from this counter. It runs
  // freely between frames and is forced to zero by every frame_start.
  logic               [    POSITION_W-1:0] frame_position_q;
  kfs_complex_lanes_t                      input_data_q;
  logic                                    input_valid_q;
  logic               [FFT_STAGES_MAX-1:0] shift_loaded_q;
  logic               [CONFIG_COUNT_W-1:0] config_count_q;
  logic                                    config_loaded_q;
  logic                                    input_start;
  logic                                    new_config;

  assign input_start = pfb_fft_frame.valid & pfb_fft_frame.frame_start;
  assign frame_position_next = input_start ? '0 : frame_position_q + 1'b1;
  assign new_config = !config_loaded_q || (pfb_fft_frame.tag.config_count != config_count_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_position_q <= '0;
      input_valid_q    <= 1'b0;
      shift_loaded_q   <= '0;
      config_count_q   <= '0;
      config_loaded_q  <= 1'b0;
    end else begin
      frame_position_q <= frame_position_next;
      input_valid_q    <= pfb_fft_frame.valid;
      if (input_start && new_config) begin
        shift_loaded_q  <= cfg_fft_shift;
        config_count_q  <= pfb_fft_frame.tag.config_count;
        config_loaded_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    input_data_q <= pfb_fft_data;
  end

  assign lane_data  = input_data_q;
  assign lane_valid = input_valid_q;
  assign lane_shift = shift_loaded_q;

  // TAG QUEUE
  // A frame's tag is written on its first beat and its status on its last.
  kfs_tag_t                        tag_queue       [TAG_DEPTH];
  kfs_status_t                     status_queue    [TAG_DEPTH];
  logic        [TAG_POINTER_W-1:0] write_pointer_q;
  logic        [TAG_POINTER_W-1:0] read_pointer_q;

  always_ff @(posedge clk) begin
    if (input_start) begin
      tag_queue[write_pointer_q] <= pfb_fft_frame.tag;
    end
    if (pfb_fft_frame.valid && pfb_fft_frame.frame_end) begin
      status_queue[write_pointer_q] <= pfb_fft_frame.status;
    end
  end

  // OUTPUT REGISTER
  logic        cross_first_q;
  logic        output_start;
  logic        output_end;
  logic        output_valid_q;
  logic        output_start_q;
  logic        output_end_q;
  kfs_tag_t    output_tag_q;
  kfs_status_t output_status_q;

  assign output_start = cross_valid & cross_first_q;
  assign output_end   = cross_valid & cross_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cross_first_q   <= 1'b0;
      output_valid_q  <= 1'b0;
      output_start_q  <= 1'b0;
      output_end_q    <= 1'b0;
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
    end else begin
      cross_first_q  <= cross_last;
      output_valid_q <= cross_valid;
      output_start_q <= output_start;
      output_end_q   <= output_end;
      if (pfb_fft_frame.valid && pfb_fft_frame.frame_end) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (output_end) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    fft_separate_data <= cross_data;
    if (output_start) begin
      output_tag_q <= tag_queue[read_pointer_q];
    end
    if (output_end) begin
      output_status_q <= status_queue[read_pointer_q];
      output_status_q.fft_overflow <= status_queue[read_pointer_q].fft_overflow | cross_overflow;
    end
  end

  assign fft_separate_frame.valid       = output_valid_q;
  assign fft_separate_frame.frame_start = output_start_q;
  assign fft_separate_frame.frame_end   = output_end_q;
  assign fft_separate_frame.tag         = output_tag_q;
  assign fft_separate_frame.status      = output_status_q;

  // A frame is held from its last input beat to its last output beat, when
  // neither stream valid shows it.
  assign fft_busy                       = write_pointer_q != read_pointer_q;

  // OVERFLOW PULSES
  logic [FFT_STAGES_MAX-1:0] overflow_next;

  always_comb begin
    overflow_next = '0;
    overflow_next[LANE_STAGES-1:0] = stage_saturated | rotator_saturated;
    overflow_next[LANE_STAGES+:3] = cross_saturated;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_ctrl_overflow <= '0;
    end else begin
      fft_ctrl_overflow <= overflow_next;
    end
  end

endmodule
