// =============================================================================
// opw_sched_leaves.sv : Leaf descriptors of a merge pass
// =============================================================================

module opw_sched_leaves
  import opw_pkg::*;
  import opw_sched_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    // The leaves carry no job, so the job field is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  leaf_plan_t  plan_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        start_i,
    input  logic        kill_i,
    output logic        busy_o,
    output merge_leaf_t leaf_o,
    output logic        leaf_valid_o,
    input  logic        leaf_ready_i
);

  // Leaf i of set k reads run 32k+i. Runs past the end are sent with no
  // records so that every set has the same number of leaves.
  logic         active_q;
  logic  [63:0] run_bytes_q;
  logic  [63:0] run_records_q;
  logic  [ 5:0] ways_q;
  logic  [15:0] sets_q;
  addr_t        addr_q;
  logic  [63:0] remaining_q;
  logic  [ 4:0] leaf_q;
  logic  [15:0] set_q;
  logic         last_leaf;
  logic         last_set;
  logic         take;
  logic         more_than_run;

  assign take          = leaf_valid_o && leaf_ready_i;
  assign last_leaf     = (6'(leaf_q) + 6'd1 == ways_q);
  assign last_set      = (set_q + 16'd1 == sets_q);
  assign more_than_run = (remaining_q > run_records_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      leaf_q   <= '0;
      set_q    <= '0;
    end else if (kill_i) begin
      active_q <= 1'b0;
    end else if (start_i) begin
      active_q <= (plan_i.sets != '0) && (plan_i.ways != '0);
      leaf_q   <= '0;
      set_q    <= '0;
    end else if (take) begin
      leaf_q <= last_leaf ? '0 : leaf_q + 5'd1;
      if (last_leaf) set_q <= set_q + 16'd1;
      if (last_leaf && last_set) active_q <= 1'b0;
    end
  end

  // Address and record count walk
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      run_bytes_q   <= plan_i.run_bytes;
      run_records_q <= plan_i.run_records;
      ways_q        <= plan_i.ways;
      sets_q        <= plan_i.sets;
      addr_q        <= plan_i.base;
      remaining_q   <= plan_i.rows;
    end else if (take) begin
      addr_q      <= addr_q + run_bytes_q;
      remaining_q <= more_than_run ? remaining_q - run_records_q : 64'd0;
    end
  end

  always_comb begin
    leaf_o         = '0;
    leaf_o.leaf    = leaf_q;
    leaf_o.addr    = addr_q;
    leaf_o.records = more_than_run ? run_records_q : remaining_q;
    leaf_o.skip    = '0;
  end

  assign leaf_valid_o = active_q;
  assign busy_o       = active_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  leaf_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leaf_valid_o && !leaf_ready_i && !kill_i |=> leaf_valid_o && $stable(
      leaf_o
  ));

  no_start_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !active_q);
`endif

endmodule
