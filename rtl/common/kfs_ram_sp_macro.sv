// One ASAP7 single-port stand-in macro of the given shape.
module kfs_ram_sp_macro #(
    parameter  int unsigned SHAPE  = 0,
    localparam int unsigned WIDTH  = kfs_macro_pkg::sp_width(SHAPE),
    localparam int unsigned ADDR_W = $clog2(kfs_macro_pkg::sp_depth(SHAPE))
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  case (SHAPE)
    0: begin : g_2048x39
      fakeram7_2048x39 u_ram (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    1: begin : g_256x256
      fakeram7_256x256 u_ram (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    2: begin : g_64x256
      fakeram7_64x256 u_ram (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    3: begin : g_128x64
      fakeram7_128x64 u_ram (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    4: begin : g_256x32
      fakeram7_256x32 u_ram (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    5: begin : g_256x34
      fakeram7_256x34 u_ram (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    6: begin : g_64x21
      fakeram7_64x21 u_ram (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    7: begin : g_64x25
      fakeram7_64x25 u_ram (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    default:
    begin : g_64x28
      fakeram7_64x28 u_ram (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
  endcase

endmodule
