// =============================================================================
// opw_tb_mem.sv : AXI4 memory model with latency, stalls and errors
// =============================================================================

module opw_tb_mem
  import opw_pkg::*;
  import opw_tb_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  longint                    cycle_i,
    input  logic   [  AxiIdWidth-1:0] awid,
    input  logic   [AxiAddrWidth-1:0] awaddr,
    input  logic   [             7:0] awlen,
    input  logic   [             2:0] awsize,
    input  logic   [             1:0] awburst,
    input  logic   [  PasidWidth-1:0] awuser,
    input  logic                      awvalid,
    output logic                      awready,
    input  logic   [AxiDataWidth-1:0] wdata,
    input  logic   [AxiStrbWidth-1:0] wstrb,
    input  logic                      wlast,
    input  logic                      wvalid,
    output logic                      wready,
    output logic   [  AxiIdWidth-1:0] bid,
    output logic   [             1:0] bresp,
    output logic                      bvalid,
    input  logic                      bready,
    input  logic   [  AxiIdWidth-1:0] arid,
    input  logic   [AxiAddrWidth-1:0] araddr,
    input  logic   [             7:0] arlen,
    input  logic   [             2:0] arsize,
    input  logic   [             1:0] arburst,
    input  logic   [  PasidWidth-1:0] aruser,
    input  logic                      arvalid,
    output logic                      arready,
    output logic   [  AxiIdWidth-1:0] rid,
    output logic   [AxiDataWidth-1:0] rdata,
    output logic   [             1:0] rresp,
    output logic                      rlast,
    output logic                      rvalid,
    input  logic                      rready
);

  int         next_id;
  int         next_resp;
  int         next_last;
  bit [511:0] next_data;

  // Every channel holds off and drops nothing while the block is in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
      rid     <= '0;
      rdata   <= '0;
      rresp   <= '0;
      rlast   <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
      tb_axi_reset();
    end else begin
      // Requests
      if (arvalid && arready) begin
        tb_ar(int'(arid), longint'(araddr), int'(arlen), int'(arsize), int'(arburst), int'(aruser),
              cycle_i);
      end
      if (awvalid && awready) begin
        tb_aw(int'(awid), longint'(awaddr), int'(awlen), int'(awsize), int'(awburst), int'(awuser),
              cycle_i);
      end
      if (wvalid && wready) begin
        tb_w(wdata, longint'(wstrb), int'(wlast), cycle_i);
      end
      arready <= tb_ready() != 0;
      awready <= tb_ready() != 0;
      wready  <= tb_ready() != 0;

      // Read data
      if (!rvalid || rready) begin
        if (tb_r_next(cycle_i, next_id, next_data, next_resp, next_last) != 0) begin
          rvalid <= 1'b1;
          rid    <= AxiIdWidth'(next_id);
          rdata  <= next_data;
          rresp  <= 2'(next_resp);
          rlast  <= next_last != 0;
        end else begin
          rvalid <= 1'b0;
        end
      end

      // Write responses
      if (bvalid && bready) begin
        tb_b_accept();
      end
      if (!bvalid || bready) begin
        if (tb_b_next(cycle_i, next_id, next_resp) != 0) begin
          bvalid <= 1'b1;
          bid    <= AxiIdWidth'(next_id);
          bresp  <= 2'(next_resp);
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

endmodule
