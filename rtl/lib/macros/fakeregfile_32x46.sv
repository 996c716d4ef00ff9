// =============================================================================
// fakeregfile_32x46.sv : Simulation model of the ASAP7 fakeregfile_32x46
// =============================================================================

module fakeregfile_32x46 (
    input  logic        wclk,
    input  logic        rclk,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic [ 4:0] waddr_in,
    input  logic [ 4:0] raddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    output logic [45:0] rdata_out
);

  logic [45:0] mem_q[32];

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem_q[raddr_in];
  end

  // A read of the address being written returns the old data
  always_ff @(posedge wclk) begin
    if (wen_in) mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

endmodule
