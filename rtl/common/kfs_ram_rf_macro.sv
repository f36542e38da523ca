// One ASAP7 two-port stand-in register file of the given shape.
module kfs_ram_rf_macro #(
    parameter  int unsigned SHAPE  = 0,
    localparam int unsigned WIDTH  = kfs_macro_pkg::rf_width(SHAPE),
    localparam int unsigned ADDR_W = $clog2(kfs_macro_pkg::rf_depth(SHAPE))
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

  case (SHAPE)
    0: begin : g_128x64
      fakeregfile_128x64 u_ram (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in ({WIDTH{1'b1}})
      );
    end
    1: begin : g_64x64
      fakeregfile_64x64 u_ram (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in ({WIDTH{1'b1}})
      );
    end
    default:
    begin : g_32x46
      fakeregfile_32x46 u_ram (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in ({WIDTH{1'b1}})
      );
    end
  endcase

endmodule
