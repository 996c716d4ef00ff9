// =============================================================================
// opw_sched_leaves.sv : Leaf descriptors of a merge pass
// =============================================================================

module opw_sched_leaves
  import opw_pkg::*;
  import opw_sched_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  leaf_plan_t     plan_i,
    input  logic           exact_i,           // leaves resume at saved positions
    input  logic           start_i,
    input  logic           kill_i,
    output logic           busy_o,
    output merge_leaf_t    leaf_o,
    output logic           leaf_valid_o,
    input  logic           leaf_ready_i,
    // saved positions, eight leaves a word
    output logic           position_req_o,
    output position_addr_t position_addr_o,
    input  logic           position_grant_i,
    input  position_word_t position_i,
    output logic           bad_position_o,
    output job_id_t        bad_job_o
);

  // Leaf i of set k reads run 32k+i. Runs past the end are sent with no
  // records so that every set has the same number of leaves.
  logic                  active_q;
  logic                  checking_q;
  logic                  exact_q;
  logic                  bad_q;
  job_id_t               job_q;
  logic           [63:0] run_bytes_q;
  logic           [63:0] run_records_q;
  logic           [ 5:0] ways_q;
  logic           [15:0] sets_q;
  addr_t                 base_q;
  logic           [63:0] rows_q;
  addr_t                 addr_q;
  logic           [63:0] remaining_q;
  logic           [ 4:0] leaf_q;
  logic           [15:0] set_q;
  logic                  word_valid_q;
  logic                  word_wait_q;
  position_word_t        word_q;
  logic                  last_leaf;
  logic                  last_set;
  logic                  step;
  logic                  take;
  logic                  more_than_run;
  logic           [63:0] leaf_records;
  position_t             position;
  logic                  word_ready;

  assign last_leaf     = (6'(leaf_q) + 6'd1 == ways_q);
  assign last_set      = (set_q + 16'd1 == sets_q);
  assign more_than_run = (remaining_q > run_records_q);
  assign leaf_records  = more_than_run ? run_records_q : remaining_q;
  assign position      = exact_q ? word_q[leaf_q[2:0]] : '0;
  assign word_ready    = !exact_q || word_valid_q;
  assign take          = leaf_valid_o && leaf_ready_i;
  assign step          = take || (active_q && checking_q && word_ready);

  // ===========================================================================
  // Walk over the leaves, once to check saved positions, once to send
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      checking_q <= 1'b0;
      exact_q    <= 1'b0;
      bad_q      <= 1'b0;
      job_q      <= '0;
      leaf_q     <= '0;
      set_q      <= '0;
    end else if (kill_i) begin
      active_q <= 1'b0;
    end else if (start_i) begin
      active_q   <= (plan_i.sets != '0) && (plan_i.ways != '0);
      checking_q <= exact_i;
      exact_q    <= exact_i;
      bad_q      <= 1'b0;
      job_q      <= plan_i.job;
      leaf_q     <= '0;
      set_q      <= '0;
    end else if (step) begin
      leaf_q <= last_leaf ? '0 : leaf_q + 5'd1;
      if (last_leaf) set_q <= set_q + 16'd1;
      if (checking_q && 64'(position) > leaf_records) bad_q <= 1'b1;
      if (last_leaf && last_set) begin
        active_q   <= checking_q && !(bad_q || 64'(position) > leaf_records);
        checking_q <= 1'b0;
        set_q      <= '0;
      end
    end
  end

  // Address and record count walk
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      run_bytes_q   <= plan_i.run_bytes;
      run_records_q <= plan_i.run_records;
      ways_q        <= plan_i.ways;
      sets_q        <= plan_i.sets;
      base_q        <= plan_i.base;
      rows_q        <= plan_i.rows;
      addr_q        <= plan_i.base;
      remaining_q   <= plan_i.rows;
    end else if (step && last_leaf && last_set && checking_q) begin
      addr_q      <= base_q;
      remaining_q <= rows_q;
    end else if (step) begin
      addr_q      <= addr_q + run_bytes_q;
      remaining_q <= more_than_run ? remaining_q - run_records_q : 64'd0;
    end
  end

  // ===========================================================================
  // Saved positions
  // ===========================================================================

  // A word is read for the first leaf of each group of eight and dropped
  // after the last one, so every leaf sees the word of its own group
  assign position_req_o  = active_q && exact_q && !word_valid_q && !word_wait_q;
  assign position_addr_o = {job_q, leaf_q[4:3]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_wait_q  <= 1'b0;
    end else if (kill_i || start_i) begin
      word_valid_q <= 1'b0;
      word_wait_q  <= 1'b0;
    end else begin
      word_wait_q <= position_req_o && position_grant_i;
      if (word_wait_q) word_valid_q <= 1'b1;
      if (step && (leaf_q[2:0] == 3'd7 || last_leaf)) word_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_wait_q) word_q <= position_i;
  end

  // One pulse at the end of a check that found a leaf beyond its run
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_position_o <= 1'b0;
    end else begin
      bad_position_o <= !kill_i && active_q && checking_q && step && last_leaf && last_set &&
          (bad_q || 64'(position) > leaf_records);
    end
  end

  assign bad_job_o = job_q;

  always_comb begin
    leaf_o         = '0;
    leaf_o.leaf    = leaf_q;
    leaf_o.addr    = addr_q;
    leaf_o.records = leaf_records;
    leaf_o.skip    = 64'(position);
  end

  assign leaf_valid_o = active_q && !checking_q && word_ready;
  assign busy_o       = active_q || bad_position_o;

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

  skip_within_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leaf_valid_o |-> leaf_o.skip <= leaf_o.records);
`endif

endmodule
