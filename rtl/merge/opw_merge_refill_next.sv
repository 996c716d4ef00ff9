// =============================================================================
// opw_merge_refill_next.sv : Next leaf runs of the refill
// =============================================================================

module opw_merge_refill_next
  import opw_pkg::*;
  import opw_merge_pkg::*;
#(
    // Every unit module takes the configuration, whether or not it reads a field
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t Cfg = OpwDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic     clk_i,
    input  logic     rst_sync_ni,
    input  mem_run_t run_i,
    input  leaf_t    run_leaf_i,
    input  logic     run_accept_i,
    input  leaf_t    issue_leaf_i,
    output mem_run_t next_run_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  mem_run_t [Leaves-1:0] next_run_q;

  // A run is accepted only while its leaf holds no next run, so a write never
  // replaces a run that is still waiting
  always_ff @(posedge clk_i) begin
    if (run_accept_i) next_run_q[run_leaf_i] <= run_i;
  end

  assign next_run_o = next_run_q[issue_leaf_i];

`ifndef SYNTHESIS
  accepted_run_has_lines :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_accept_i |-> run_i.lines != '0);
`endif

endmodule
