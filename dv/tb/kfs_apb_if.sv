// APB4 pins between the testbench host and the block.
interface kfs_apb_if (
    input logic clk,
    input logic sample
);
  import kfs_pkg::*;

  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
endinterface
