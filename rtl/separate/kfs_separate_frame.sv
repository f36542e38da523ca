// Frame phase, buffer mappings, reads in flight, tag and status of the reorder buffer.
module kfs_separate_frame
  import kfs_pkg::*;
#(
    parameter  int unsigned LOG2_POINTS = LOG2_POINTS_DEFAULT,
    localparam int unsigned PHASE_W     = LOG2_POINTS - LOG2_LANES
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  kfs_frame_t               fft_separate_frame,
    output logic                     write_s1,
    output logic                     write_end_s1,
    output logic                     write_s2,
    output logic                     read_s1,
    output logic                     start_s1,
    output logic                     write_parity_s1,
    output logic                     read_parity_s1,
    output logic       [PHASE_W-1:0] phase_s1,
    output logic                     returned_start,         // a frame's first reads return
    output logic                     lane_read,
    output logic                     lane_start,
    output kfs_frame_t               separate_stokes_frame,
    output logic                     separate_busy
);

  localparam int unsigned READ_LATENCY = RAM_READ_LATENCY;
  localparam logic [PHASE_W-1:0] LAST_PHASE = '1;

  typedef struct packed {
    logic read;
    logic start;
    logic last;
  } read_control_t;

  // INPUT SIDE CONTROL
  kfs_frame_t                in_frame;
  logic                      in_start;
  logic                      in_end;
  logic        [PHASE_W-1:0] phase_q;
  logic        [PHASE_W-1:0] phase_s0;
  logic                      read_run_q;
  logic                      write_parity_q;
  logic                      read_parity_q;
  kfs_tag_t                  write_tag_q;
  kfs_tag_t                  read_tag_q;
  kfs_status_t               read_status_q;
  kfs_status_t               last_status_q;

  assign in_frame = fft_separate_frame;
  assign in_start = in_frame.valid & in_frame.frame_start;
  assign in_end   = in_frame.valid & in_frame.frame_end;
  assign phase_s0 = in_start ? '0 : phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q        <= '0;
      read_run_q     <= 1'b0;
      write_parity_q <= 1'b0;
      read_parity_q  <= 1'b0;
    end else begin
      if (in_frame.valid || read_run_q) begin
        phase_q <= phase_s0 + 1'b1;
      end

      if (in_end) begin
        read_run_q <= 1'b1;
      end else if (phase_s0 == LAST_PHASE) begin
        read_run_q <= 1'b0;
      end

      if (in_end) begin
        write_parity_q <= ~write_parity_q;
        read_parity_q  <= write_parity_q;
      end
    end
  end

  // A frame is being read out from its last input beat on
  assign separate_busy = read_run_q;

  // TAG AND STATUS
  // The tag of the frame being read stays in read_tag_q for a whole frame,
  // which covers its output start beat. Its status is copied on the last read
  // beat, because read_status_q takes the next frame's status in that cycle.
  always_ff @(posedge clk) begin
    if (in_start) begin
      write_tag_q <= in_frame.tag;
    end
    if (in_end) begin
      read_tag_q    <= write_tag_q;
      read_status_q <= in_frame.status;
    end
    if (read_run_q && phase_s0 == LAST_PHASE) begin
      last_status_q <= read_status_q;
    end
  end

  // STAGE 1 REGISTERS
  logic end_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_s1     <= 1'b0;
      write_end_s1 <= 1'b0;
      read_s1      <= 1'b0;
      start_s1     <= 1'b0;
      end_s1       <= 1'b0;
    end else begin
      write_s1     <= in_frame.valid;
      write_end_s1 <= in_end;
      read_s1      <= read_run_q;
      start_s1     <= read_run_q & (phase_s0 == '0);
      end_s1       <= read_run_q & (phase_s0 == LAST_PHASE);
    end
  end

  always_ff @(posedge clk) begin
    write_parity_s1 <= write_parity_q;
    read_parity_s1  <= read_parity_q;
    phase_s1        <= phase_s0;
  end

  // STAGE 2, WRITES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_s2 <= 1'b0;
    end else begin
      write_s2 <= write_s1;
    end
  end

  // READS IN FLIGHT
  // Entry i describes the reads issued i+1 cycles ago, so the last entry
  // matches the words on the bank outputs.
  read_control_t [READ_LATENCY-1:0] issued_control_q;
  read_control_t                    returned_control;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_control_q <= '0;
    end else begin
      issued_control_q[0] <= '{read: read_s1, start: start_s1, last: end_s1};
      for (int i = 1; i < READ_LATENCY; i++) begin
        issued_control_q[i] <= issued_control_q[i-1];
      end
    end
  end

  assign returned_control = issued_control_q[READ_LATENCY-1];
  assign returned_start   = returned_control.start;

  // LANE REGISTERS
  read_control_t lane_control_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_control_q <= '0;
    end else begin
      lane_control_q <= returned_control;
    end
  end

  assign lane_read  = lane_control_q.read;
  assign lane_start = lane_control_q.start;

  // OUTPUT
  logic        out_valid_q;
  logic        out_start_q;
  logic        out_end_q;
  kfs_tag_t    out_tag_q;
  kfs_status_t out_status_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_start_q <= 1'b0;
      out_end_q   <= 1'b0;
    end else begin
      out_valid_q <= lane_control_q.read;
      out_start_q <= lane_control_q.read & lane_control_q.start;
      out_end_q   <= lane_control_q.read & lane_control_q.last;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_control_q.start) begin
      out_tag_q <= read_tag_q;
    end
    if (lane_control_q.last) begin
      out_status_q <= last_status_q;
    end
  end

  assign separate_stokes_frame.valid       = out_valid_q;
  assign separate_stokes_frame.frame_start = out_start_q;
  assign separate_stokes_frame.frame_end   = out_end_q;
  assign separate_stokes_frame.tag         = out_tag_q;
  assign separate_stokes_frame.status      = out_status_q;

endmodule
