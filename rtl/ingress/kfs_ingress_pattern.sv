// Alignment-pattern check on the registered pins of both lanes.
module kfs_ingress_pattern
  import kfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              enable,
    input kfs_sample_lanes_t x_data,
    input logic              x_valid,
    input kfs_sample_lanes_t y_data,
    input logic              y_valid,

    output logic pattern_error_event
);

  localparam int unsigned POLS = 2;

  kfs_sample_lanes_t [POLS-1:0]      data;
  logic              [POLS-1:0]      valid;
  logic              [POLS-1:0]      locked_q;
  logic              [POLS-1:0][7:0] reference_q;
  logic              [POLS-1:0]      mismatch;
  logic                              error_q;

  assign data  = {y_data, x_data};
  assign valid = {y_valid, x_valid};

  // LANE COMPARE
  always_comb begin
    for (int pol = 0; pol < POLS; pol++) begin
      mismatch[pol] = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (data[pol][lane] != 8'(reference_q[pol] + 8'(LANES + lane))) begin
          mismatch[pol] = 1'b1;
        end
      end
    end
  end

  // LOCK AND REFERENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q    <= '0;
      reference_q <= '0;
      error_q     <= 1'b0;
    end else begin
      error_q <= 1'b0;
      for (int pol = 0; pol < POLS; pol++) begin
        if (!enable) begin
          locked_q[pol] <= 1'b0;
        end else if (valid[pol]) begin
          locked_q[pol]    <= 1'b1;
          reference_q[pol] <= data[pol][0];
          if (locked_q[pol] && mismatch[pol]) begin
            error_q <= 1'b1;
          end
        end
      end
    end
  end

  assign pattern_error_event = error_q;

endmodule
