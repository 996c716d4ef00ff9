// =============================================================================
// opw_merge_fetch_issue.sv : Leaf read pick, read tags and code RAM
// =============================================================================

module opw_merge_fetch_issue
  import opw_pkg::*;
  import opw_merge_pkg::*;
#(
    // Every unit module takes the configuration, whether or not it reads a field
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t Cfg = OpwDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                           clk_i,
    input  logic                           rst_sync_ni,
    input  logic                           flush_next_i,
    input  logic                           from_memory_i,
    input  logic                           long_keys_i,
    input  job_id_t                        job_i,
    output logic                           draining_o,
    // leaf runs
    input  leaf_t                          run_leaf_i,
    input  logic                           run_valid_i,
    output logic                           run_ready_o,
    output logic                           run_accept_o,
    input  logic        [      Leaves-1:0] nxt_valid_i,
    input  logic        [      Leaves-1:0] null_done_i,
    input  logic        [      Leaves-1:0] run_half_i,
    output logic        [      Leaves-1:0] run_done_o,
    output logic        [      Leaves-1:0] run_done_half_o,
    // pick
    input  logic        [      Leaves-1:0] eligible_i,
    input  fetch_plan_t [      Leaves-1:0] plan_i,
    output logic                           pick_valid_o,
    output leaf_t                          pick_leaf_o,
    // staging pool lines
    input  spm_line_t   [      Leaves-1:0] pool_line_i,
    output logic                           pool_pop_o,
    output leaf_t                          pool_pop_leaf_o,
    // scratchpad read port
    output spm_req_t                       spm_req_o,
    output logic                           spm_req_valid_o,
    input  logic                           spm_req_ready_i,
    input  spm_rsp_t                       spm_rsp_i,
    input  logic                           spm_rsp_valid_i,
    // leaf storage
    output logic                           store_we_o,
    output leaf_t                          store_leaf_o,
    output store_line_t                    store_line_o,
    output beat_t                          store_data_o,
    output logic        [LanesPerBeat-1:0] store_start_mask_o,
    output logic                           store_spill_o,
    output logic                           store_run_first_o,
    input  code_t       [LanesPerBeat-1:0] line_codes_i,
    // lines into the leaf rings
    output logic                           line_valid_o,
    output leaf_t                          line_leaf_o,
    output code_entry_t                    line_entry_o,
    output line_codes_t                    line_codes_o,
    // code RAM
    input  logic        [      Leaves-1:0] code_to_ram_i,
    input  code_slot_t  [      Leaves-1:0] write_slot_i,
    input  logic        [      Leaves-1:0] fill_want_i,
    input  code_slot_t  [      Leaves-1:0] fill_slot_i,
    output logic        [      Leaves-1:0] fill_back_o,
    output line_codes_t                    fill_data_o,
    output logic                           busy_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  logic flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flush_i <= 1'b0;
    else flush_i <= flush_next_i;
  end

  localparam int unsigned TagDepth = 16;

  typedef struct packed {
    leaf_t                   leaf;
    store_line_t             line;
    logic [LanesPerBeat-1:0] start_mask;
    logic [LanesPerBeat-1:0] last_mask;
    logic                    spill;
    logic                    set_end;
    logic                    half;
    logic                    run_first;
  } tag_t;

  logic                                 draining_q;
  logic                                 load_req;
  logic                                 pick_any;
  logic                                 pick_valid;
  leaf_t                                pick_leaf;
  leaf_t                                last_pick_q;
  fetch_plan_t                          pick_plan;

  logic                                 tag_push;
  logic                                 tag_ready;
  tag_t                                 tag_in;
  tag_t                                 tag_head;
  logic                                 tag_head_valid;
  logic                                 rsp_take;
  logic        [$clog2(TagDepth+1)-1:0] tag_count;

  spm_req_t                             req_q;
  logic                                 req_valid_q;
  logic                                 s1_valid_q;
  tag_t                                 s1_tag_q;
  logic                                 s2_valid_q;
  tag_t                                 s2_tag_q;
  logic                                 direct_push;

  // ===========================================================================
  // Pick and request register
  // ===========================================================================

  assign load_req = !req_valid_q || spm_req_ready_i;

  // Round robin from the leaf after the last pick, as a masked and an open
  // lowest-first search. The lowest set bit comes from a prefix OR of log
  // depth and selects as a one-hot mask.
  function automatic logic [Leaves-1:0] lowest_mask(logic [Leaves-1:0] bits);
    logic [Leaves-1:0] below;
    below = bits;
    for (int step = 1; step < Leaves; step = step * 2) below = below | (below << step);
    return bits & ~(below << 1);
  endfunction

  function automatic leaf_t mask_leaf(logic [Leaves-1:0] mask);
    leaf_t index;
    index = '0;
    for (int l = 0; l < Leaves; l++) begin
      if (mask[l]) index = index | leaf_t'(l);
    end
    return index;
  endfunction

  function automatic logic [Leaves-1:0] round_robin_mask(logic [Leaves-1:0] bits, leaf_t last);
    logic [Leaves-1:0] above;
    for (int l = 0; l < Leaves; l++) above[l] = (l > 32'(last));
    return ((bits & above) != '0) ? lowest_mask(bits & above) : lowest_mask(bits);
  endfunction

  function automatic leaf_t round_robin(logic [Leaves-1:0] bits, leaf_t last);
    return mask_leaf(round_robin_mask(bits, last));
  endfunction

  logic [Leaves-1:0] pick_mask;

  assign pick_mask       = round_robin_mask(eligible_i, last_pick_q);
  assign pick_leaf       = mask_leaf(pick_mask);
  assign pick_any        = (eligible_i != '0);
  assign pick_valid      = pick_any && load_req && tag_ready && (32'(tag_count) < TagDepth - 1);

  assign pick_valid_o    = pick_valid;
  assign pick_leaf_o     = pick_leaf;
  assign pool_pop_o      = pick_valid && from_memory_i;
  assign pool_pop_leaf_o = pick_leaf;

  spm_line_t pick_pool_line;

  always_comb begin
    pick_plan      = '0;
    pick_pool_line = '0;
    for (int l = 0; l < Leaves; l++) begin
      if (pick_mask[l]) begin
        pick_plan      = pick_plan | plan_i[l];
        pick_pool_line = pick_pool_line | pool_line_i[l];
      end
    end
  end

  always_comb begin
    tag_in            = '0;
    tag_in.leaf       = pick_leaf;
    tag_in.line       = pick_plan.store_line;
    tag_in.start_mask = pick_plan.start_mask;
    tag_in.last_mask  = pick_plan.last_mask;
    tag_in.spill      = pick_plan.spill;
    tag_in.set_end    = pick_plan.run_end;
    tag_in.half       = pick_plan.half;
    tag_in.run_first  = pick_plan.run_first;
  end

  assign tag_push = pick_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      last_pick_q <= leaf_t'(Leaves - 1);
    end else if (load_req) begin
      req_valid_q <= pick_valid;
      if (pick_valid) last_pick_q <= pick_leaf;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_req && pick_valid) begin
      req_q.write <= 1'b0;
      req_q.line  <= from_memory_i ? pick_pool_line : pick_plan.line;
      req_q.wdata <= '0;
      req_q.job   <= job_i;
    end
  end

  assign spm_req_o       = req_q;
  assign spm_req_valid_o = req_valid_q;

  // ===========================================================================
  // Leaf runs
  // ===========================================================================

  assign run_ready_o     = !nxt_valid_i[run_leaf_i] && !draining_q;
  assign run_accept_o    = run_valid_i && run_ready_o;

  always_comb begin
    run_done_o      = null_done_i;
    run_done_half_o = run_half_i;
    if (rsp_take && !draining_q && tag_head.set_end) begin
      run_done_o[tag_head.leaf]      = 1'b1;
      run_done_half_o[tag_head.leaf] = tag_head.half;
    end
  end

  // ===========================================================================
  // Read tags and responses
  // ===========================================================================

  // Reads are picked only with room in the tag FIFO, so its ready is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  opw_fifo #(
      .T    (tag_t),
      .Depth(TagDepth)
  ) u_tags (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (tag_in),
      .in_valid_i (tag_push),
      .in_ready_o (tag_ready),
      .out_data_o (tag_head),
      .out_valid_o(tag_head_valid),
      .out_ready_i(spm_rsp_valid_i),
      .count_o    (tag_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign rsp_take = spm_rsp_valid_i;

  // A flush waits for the reads in flight, whose data is then dropped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      draining_q <= 1'b0;
    end else if (flush_i) begin
      draining_q <= 1'b1;
    end else if (draining_q && !req_valid_q && tag_count == '0) begin
      draining_q <= 1'b0;
    end
  end

  assign draining_o = draining_q;
  assign busy_o = draining_q || req_valid_q || (tag_count != '0) || s1_valid_q || s2_valid_q;

  assign store_we_o = rsp_take && !draining_q;
  assign store_leaf_o = tag_head.leaf;
  assign store_line_o = tag_head.line;
  assign store_data_o = spm_rsp_i.rdata;

  // ===========================================================================
  // Key codes
  // ===========================================================================

  // Short-key codes are the first key bytes and go in with the line. Long-key
  // codes come from the leaf storage two cycles later, and the entry waits.
  assign direct_push = store_we_o && !long_keys_i;
  assign store_start_mask_o = tag_head.start_mask;
  assign store_spill_o = tag_head.spill;
  assign store_run_first_o = tag_head.run_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else if (flush_i) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= store_we_o && long_keys_i;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_we_o && long_keys_i) s1_tag_q <= tag_head;
    if (s1_valid_q) s2_tag_q <= s1_tag_q;
  end

  // Halves and run starts are used when the line arrives
  logic unused_tag;
  assign unused_tag = s2_tag_q.half ^ s2_tag_q.run_first;

  // Scratchpad ECC errors reach the scheduler from opw_spm itself
  logic unused_ecc;
  assign unused_ecc = spm_rsp_i.corrected ^ spm_rsp_i.uncorrectable;

  always_comb begin
    line_entry_o = '0;
    line_codes_o = '0;
    if (!long_keys_i) begin
      for (int j = 0; j < LanesPerBeat; j++) begin
        line_codes_o[j] = lane_code(spm_rsp_i.rdata[j*LaneWidth+:LaneWidth]);
      end
      line_leaf_o             = tag_head.leaf;
      line_entry_o.start_mask = tag_head.start_mask;
      line_entry_o.last_mask  = tag_head.last_mask;
      line_entry_o.line       = tag_head.line;
      line_entry_o.spill      = tag_head.spill;
      line_entry_o.set_end    = tag_head.set_end;
    end else begin
      line_codes_o            = line_codes_i;
      line_leaf_o             = s2_tag_q.leaf;
      line_entry_o.start_mask = s2_tag_q.start_mask;
      line_entry_o.last_mask  = s2_tag_q.last_mask;
      line_entry_o.line       = s2_tag_q.line;
      line_entry_o.spill      = s2_tag_q.spill;
      line_entry_o.set_end    = s2_tag_q.set_end;
    end
  end

  assign line_valid_o = direct_push || s2_valid_q;

  // ===========================================================================
  // Code RAM
  // ===========================================================================

  // Entries past the first few keep their codes in one RAM, read back one
  // line a cycle into the front of the leaf that needs it most

  logic                                code_write;
  logic  [LeafWidth+CodeSlotWidth-1:0] code_waddr;
  logic                                fill_valid;
  leaf_t                               fill_leaf;
  logic  [LeafWidth+CodeSlotWidth-1:0] fill_addr;
  logic  [                 Leaves-1:0] fill_back_q;
  leaf_t                               last_fill_q;

  // Only the leaf of the returning line can write the RAM
  assign code_write = |code_to_ram_i;
  assign code_waddr = {line_leaf_o, write_slot_i[line_leaf_o]};

  // Fills go round the leaves from the one after the last fill
  assign fill_valid = (fill_want_i != '0);
  assign fill_leaf  = round_robin(fill_want_i, last_fill_q);
  assign fill_addr  = {fill_leaf, fill_slot_i[fill_leaf]};

  // The returning fill is kept one-hot, because its decode was on the path
  // from the fill pick back to the RAM read address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_back_q <= '0;
      last_fill_q <= leaf_t'(Leaves - 1);
    end else if (flush_i) begin
      fill_back_q <= '0;
    end else begin
      for (int l = 0; l < Leaves; l++) fill_back_q[l] <= fill_valid && (fill_leaf == leaf_t'(l));
      if (fill_valid) last_fill_q <= fill_leaf;
    end
  end

  assign fill_back_o = fill_back_q;

  opw_ram_1r1w #(
      .Depth(Leaves * CodeDepth),
      .Width(LanesPerBeat * CodeWidth)
  ) u_codes (
      .clk_i  (clk_i),
      .we_i   (code_write),
      .waddr_i(code_waddr),
      .wdata_i(line_codes_o),
      .re_i   (fill_valid),
      .raddr_i(fill_addr),
      .rdata_o(fill_data_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  rsp_has_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spm_rsp_valid_i |-> tag_head_valid);

  req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spm_req_valid_o && !spm_req_ready_i |=> spm_req_valid_o && $stable(
      spm_req_o
  ));

  pick_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eligible_i != '0 |-> $onehot(pick_mask));

  pick_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_valid |-> eligible_i[pick_leaf]);

  one_line_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(direct_push && s2_valid_q));

  ram_write_from_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) code_write |-> line_valid_o && $onehot(
      code_to_ram_i
  ) && code_to_ram_i[line_leaf_o]);

  fill_back_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(fill_back_q));
`endif

endmodule
