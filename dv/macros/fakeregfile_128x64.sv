// Simulation model of the ASAP7 stand-in register file fakeregfile_128x64.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem[128];

  // A read of the word written in the same cycle is undefined in the macro
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      read_write_collision :
      assert (!(wen_in && raddr_in == waddr_in))
      else $error("fakeregfile_128x64: read and write of word %0d in one cycle", raddr_in);
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
