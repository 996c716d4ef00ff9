// =============================================================================
// opw_sched_leaves.sv : Leaf descriptors of a merge pass
// =============================================================================

module opw_sched_leaves
  import opw_pkg::*;
  import opw_sched_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  leaf_plan_t        plan_i,
    input  logic              start_i,
    input  logic              kill_i,
    output logic              busy_o,
    output merge_leaf_t       leaf_o,
    output logic              leaf_valid_o,
    input  logic              leaf_ready_i,
    // saved run positions of a resumed pass
    output logic              position_read_o,
    output job_id_t           position_job_o,
    output pos_word_t         position_word_o,
    input  logic              position_grant_i,
    input  logic              position_valid_i,
    input  leaf_pos_t   [7:0] position_data_i,
    output logic              refused_o
);

  // Leaf i of set k reads run 32k+i. Runs past the end are sent with no
  // records so that every set has the same number of leaves.
  //
  // A pass resumed from saved positions walks its leaves twice. The first
  // walk checks every position against its run, and the second sends the
  // leaves from those positions, or empty when a check failed, so that a
  // refused pass ends without writing a record.
  typedef enum logic [1:0] {
    WalkIdle,
    WalkCheck,
    WalkSend
  } walk_e;

  walk_e            walk_q;
  logic             positional_q;
  logic             refused_q;
  job_id_t          job_q;
  addr_t            base_q;
  logic      [63:0] rows_q;
  logic      [63:0] run_bytes_q;
  logic      [63:0] run_records_q;
  logic      [ 5:0] ways_q;
  logic      [15:0] sets_q;
  addr_t            addr_q;
  logic      [63:0] remaining_q;
  logic      [ 4:0] leaf_q;
  logic      [15:0] set_q;
  logic             word_valid_q;
  logic             reading_q;
  leaf_pos_t [ 7:0] word_q;
  logic             last_leaf;
  logic             last_set;
  logic             word_ready;
  logic             step;
  logic             take;
  logic             more_than_run;
  logic      [63:0] run_records;
  leaf_pos_t        position;

  assign last_leaf     = (6'(leaf_q) + 6'd1 == ways_q);
  assign last_set      = (set_q + 16'd1 == sets_q);
  assign more_than_run = (remaining_q > run_records_q);
  assign run_records   = more_than_run ? run_records_q : remaining_q;
  assign position      = word_q[leaf_q[2:0]];
  assign word_ready    = !positional_q || word_valid_q;
  assign take          = leaf_valid_o && leaf_ready_i;
  assign step          = take || ((walk_q == WalkCheck) && word_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q       <= WalkIdle;
      positional_q <= 1'b0;
      refused_q    <= 1'b0;
      leaf_q       <= '0;
      set_q        <= '0;
      word_valid_q <= 1'b0;
      reading_q    <= 1'b0;
    end else if (kill_i) begin
      walk_q       <= WalkIdle;
      word_valid_q <= 1'b0;
      reading_q    <= 1'b0;
    end else if (start_i) begin
      positional_q <= plan_i.positional;
      refused_q    <= plan_i.positional &&
          (!plan_i.position_sum_ok || plan_i.position_count != plan_i.ways);
      leaf_q <= '0;
      set_q <= '0;
      word_valid_q <= 1'b0;
      reading_q <= 1'b0;
      if (plan_i.sets == '0 || plan_i.ways == '0) walk_q <= WalkIdle;
      else walk_q <= plan_i.positional ? WalkCheck : WalkSend;
    end else begin
      if (position_read_o && position_grant_i) reading_q <= 1'b1;
      if (position_valid_i) begin
        reading_q    <= 1'b0;
        word_valid_q <= 1'b1;
      end
      if (step) begin
        leaf_q <= last_leaf ? '0 : leaf_q + 5'd1;
        if (leaf_q[2:0] == 3'd7 || last_leaf) word_valid_q <= 1'b0;
        if (last_leaf) set_q <= set_q + 16'd1;
        if (walk_q == WalkCheck && position > leaf_pos_t'(run_records)) refused_q <= 1'b1;
        if (last_leaf && last_set) begin
          set_q  <= '0;
          walk_q <= (walk_q == WalkCheck) ? WalkSend : WalkIdle;
        end
      end
    end
  end

  // One word of eight positions is read ahead of its leaves
  assign position_read_o = (walk_q != WalkIdle) && positional_q && !word_valid_q && !reading_q;
  assign position_job_o  = job_q;
  assign position_word_o = leaf_q[4:3];

  always_ff @(posedge clk_i) begin
    if (position_valid_i) word_q <= position_data_i;
  end

  // Address and record count walk, restarted for the second walk
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      job_q         <= plan_i.job;
      base_q        <= plan_i.base;
      rows_q        <= plan_i.rows;
      run_bytes_q   <= plan_i.run_bytes;
      run_records_q <= plan_i.run_records;
      ways_q        <= plan_i.ways;
      sets_q        <= plan_i.sets;
      addr_q        <= plan_i.base;
      remaining_q   <= plan_i.rows;
    end else if (step && walk_q == WalkCheck && last_leaf && last_set) begin
      addr_q      <= base_q;
      remaining_q <= rows_q;
    end else if (step) begin
      addr_q      <= addr_q + run_bytes_q;
      remaining_q <= more_than_run ? remaining_q - run_records_q : 64'd0;
    end
  end

  always_comb begin
    leaf_o         = '0;
    leaf_o.leaf    = leaf_q;
    leaf_o.addr    = addr_q;
    leaf_o.records = run_records;
    leaf_o.skip    = !positional_q ? '0 : refused_q ? run_records : 64'(position);
  end

  assign leaf_valid_o = (walk_q == WalkSend) && word_ready;
  assign busy_o       = (walk_q != WalkIdle);
  assign refused_o    = refused_q;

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
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> walk_q == WalkIdle);

  one_read_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) position_read_o |-> !reading_q);
`endif

endmodule
