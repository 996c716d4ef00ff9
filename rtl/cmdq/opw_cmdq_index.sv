// =============================================================================
// opw_cmdq_index.sv : One per-queue packet index table
// =============================================================================

module opw_cmdq_index
  import opw_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg,
    parameter int unsigned NumReads = 3,
    parameter int unsigned NumWrites = 2,
    localparam int unsigned NumQueues = Cfg.NumQueues
) (
    input logic clk_i,
    input logic rst_sync_ni,

    // reads see the table at the start of the cycle
    input  queue_id_t [NumReads-1:0] raddr_i,
    output index_t    [NumReads-1:0] rdata_o,

    // a later write port wins over an earlier one on the same queue
    input logic      [NumWrites-1:0] we_i,
    input queue_id_t [NumWrites-1:0] waddr_i,
    input index_t    [NumWrites-1:0] wdata_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  index_t [NumQueues-1:0] entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      for (int w = 0; w < NumWrites; w++) begin
        if (we_i[w]) entry_q[waddr_i[w]] <= wdata_i[w];
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NumReads; r++) rdata_o[r] = entry_q[raddr_i[r]];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar w = 0; w < NumWrites; w++) begin : gen_write_checks
    write_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) we_i[w] |-> 32'(waddr_i[w]) < NumQueues);
  end
`endif

endmodule
