// AXI4 write channels between the block and the testbench memory.
interface kfs_axi_if (
    input logic clk,
    input logic sample
);
  import kfs_pkg::*;

  logic                    rst_n;
  logic                    rst_sync_n;  // internal reset after the synchronizer

  logic                    awvalid;
  logic                    awready;
  logic [    AXI_ID_W-1:0] awid;
  logic [  AXI_ADDR_W-1:0] awaddr;
  logic [             7:0] awlen;
  logic [             2:0] awsize;
  logic [             1:0] awburst;
  logic                    awlock;
  logic [             3:0] awcache;
  logic [             2:0] awprot;
  logic [             3:0] awqos;
  logic                    wvalid;
  logic                    wready;
  logic [  AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic                    wlast;
  logic                    bvalid;
  logic                    bready;
  logic [    AXI_ID_W-1:0] bid;
  logic [             1:0] bresp;
  logic                    arvalid;
endinterface
