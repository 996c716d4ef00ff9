// =============================================================================
// opw_sched_stage.sv : Descriptor beats, pass counts and merge geometry
// =============================================================================

module opw_sched_stage
  import opw_pkg::*;
  import opw_sched_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_sync_ni,
    // descriptor and header beats from the descriptor RAM
    input  logic                               load_i,
    input  logic           [              3:0] load_step_i,
    input  logic                               load_cont_i,
    input  beat_t                              desc_rdata_i,
    output beat_t          [              6:0] stage_o,
    output beat_t                              head_o,
    // merge geometry of the selected job
    input  logic           [RunLevelWidth-1:0] level_i,
    input  logic                               merge_calc_i,
    input  job_id_t                            sel_i,
    // Only the geometry fields of the context are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_ctx_t                           ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output leaf_plan_t                         leaf_plan_o,
    output logic           [              5:0] merge_ways_o,
    output logic           [             15:0] merge_sets_o,
    output logic                               merge_to_output_o,
    output addr_t                              merge_out_base_o,
    // pass results
    // Only the join stream of the status and the counts of a partition pass
    // are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  stream_status_t [   NumStreams-1:0] stream_status_i,
    input  part_done_t                         part_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               part_done_valid_i,
    output logic           [             63:0] part_records_o,
    output logic           [             63:0] part_required_o,
    output logic           [             63:0] join_count_o,
    output logic           [             63:0] join_bytes_o,
    output logic                               join_full_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  // ===========================================================================
  // Descriptor beats
  // ===========================================================================

  localparam logic [3:0] HeadStep = 4'd8;

  beat_t stage_q[7];
  beat_t head_q;

  // Descriptor beats arrive one cycle after their read, and a header beat
  // after them. The continuation beat takes the place of beat 0.
  always_ff @(posedge clk_i) begin
    if (load_i && load_step_i != 4'd0 && load_step_i != HeadStep) begin
      stage_q[load_cont_i?3'd0 : 3'(load_step_i-4'd1)] <= desc_rdata_i;
    end
    if (load_i && load_step_i == HeadStep) head_q <= desc_rdata_i;
  end

  for (genvar b = 0; b < 7; b++) begin : g_stage
    assign stage_o[b] = stage_q[b];
  end

  assign head_o = head_q;

  // ===========================================================================
  // Pass counts
  // ===========================================================================

  // The join stream counts are registered to keep the port off the adds of
  // the join steps. They have settled long before the job's pass end is
  // served.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_count_o <= '0;
      join_bytes_o <= '0;
      join_full_o  <= 1'b0;
    end else begin
      join_count_o <= stream_status_i[StreamJoin].rows;
      join_bytes_o <= stream_status_i[StreamJoin].bytes;
      join_full_o  <= stream_status_i[StreamJoin].full;
    end
  end

  // Partition counts of the last histogram or scatter pass, read at its end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_records_o  <= '0;
      part_required_o <= '0;
    end else if (part_done_valid_i) begin
      part_records_o  <= part_done_i.records;
      part_required_o <= part_done_i.required_bytes;
    end
  end

  // ===========================================================================
  // Merge geometry
  // ===========================================================================

  // Runs at level L are ceil(runs / 32^L) and 32^L times longer
  logic  [ 7:0] level_shift_q;
  logic  [63:0] level_runs_q;
  addr_t        merge_in_base;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      level_shift_q <= 8'(level_i) * 8'd5;
    end
    if (merge_calc_i) begin
      level_runs_q <= (ctx_i.runs + ((64'd1 << level_shift_q) - 64'd1)) >> level_shift_q;
    end
  end

  always_comb begin
    merge_ways_o = (level_runs_q > 64'd32) ? 6'd32 : level_runs_q[5:0];
    merge_to_output_o = (level_runs_q <= 64'd32);
    merge_sets_o = 16'((level_runs_q + 64'd31) >> 5);
    merge_in_base = ctx_i.level[0] ? ctx_i.scratch_base + ctx_i.area_bytes : ctx_i.scratch_base;
    merge_out_base_o = ctx_i.level[0] ? ctx_i.scratch_base : ctx_i.scratch_base + ctx_i.area_bytes;

    leaf_plan_o = '0;
    leaf_plan_o.job = sel_i;
    leaf_plan_o.base = merge_in_base;
    leaf_plan_o.run_bytes   = (64'(ctx_i.blocks) * 64'(ctx_i.shape.slot_bytes)) <<
        (level_shift_q + 8'd10);
    leaf_plan_o.run_records = (64'(ctx_i.blocks) << 10) << level_shift_q;
    leaf_plan_o.rows = ctx_i.rows;
    leaf_plan_o.ways = merge_ways_o;
    leaf_plan_o.sets = merge_sets_o;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  load_step_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> load_step_i <= HeadStep);

  cont_in_beat_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_i && load_cont_i |-> load_step_i <= 4'd1);
`endif

endmodule
