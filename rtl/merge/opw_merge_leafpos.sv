// =============================================================================
// opw_merge_leafpos.sv : Run positions of the records a pass emits
// =============================================================================

module opw_merge_leafpos
  import opw_pkg::*;
  import opw_merge_pkg::*;
#(
    // Every unit module takes the configuration, whether or not it reads a field
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t Cfg = OpwDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                      clk_i,
    input  logic                      rst_sync_ni,
    input  logic                      load_i,
    input  logic                      track_i,
    input  logic      [         63:0] region_bytes_i,
    input  logic      [          7:0] record_bytes_i,
    input  logic      [         63:0] skip_records_i,
    input  logic                      leaf_set_i,
    input  leaf_t                     leaf_set_run_i,
    input  leaf_pos_t                 leaf_set_start_i,
    // Only the leaf and end mark of an element are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  elem_t     [RootWidth-1:0] elem_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [RootWidth-1:0] mask_i,
    input  logic                      take_i,
    output logic                      busy_o,
    output leaf_pos_t [   Leaves-1:0] position_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned DivSteps = 64;
  localparam int unsigned PosWidth = $bits(leaf_pos_t);

  // ===========================================================================
  // Records that reach the region, by restoring division at load
  // ===========================================================================

  logic             track_q;
  logic             dividing_q;
  logic      [ 5:0] div_step_q;
  logic      [63:0] dividend_q;
  logic      [62:0] quotient_q;
  logic      [ 7:0] remainder_q;
  logic      [ 8:0] trial;
  logic             trial_fits;
  logic      [63:0] quotient_next;
  logic      [64:0] emit_total;
  leaf_pos_t        emit_left_q;

  assign trial = {remainder_q, dividend_q[63]};
  assign trial_fits = (trial >= {1'b0, record_bytes_i});
  assign quotient_next = {quotient_q, trial_fits};
  assign emit_total = 65'(quotient_next) + 65'(skip_records_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q    <= 1'b0;
      dividing_q <= 1'b0;
      div_step_q <= '0;
    end else if (load_i) begin
      track_q    <= track_i;
      dividing_q <= track_i;
      div_step_q <= '0;
    end else if (dividing_q) begin
      div_step_q <= div_step_q + 6'd1;
      if (div_step_q == 6'(DivSteps - 1)) dividing_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      dividend_q  <= region_bytes_i;
      remainder_q <= '0;
      quotient_q  <= '0;
    end else if (dividing_q) begin
      dividend_q  <= {dividend_q[62:0], 1'b0};
      remainder_q <= trial_fits ? 8'(trial - {1'b0, record_bytes_i}) : trial[7:0];
      quotient_q  <= quotient_next[62:0];
    end
  end

  // ===========================================================================
  // Records of the take that still count
  // ===========================================================================

  // A record counts while the writer would still keep or drop it as already
  // emitted, so the positions stop at the first record that did not fit
  logic [RootWidth-1:0] counted;
  logic [          2:0] counted_total;

  always_comb begin
    logic [2:0] ahead;
    ahead = '0;
    counted = '0;
    counted_total = '0;
    for (int k = 0; k < RootWidth; k++) begin
      if (mask_i[k] && !elem_i[k].end_mark) begin
        if (emit_left_q > leaf_pos_t'(ahead)) begin
          counted[k] = 1'b1;
          counted_total = counted_total + 3'd1;
        end
        ahead = ahead + 3'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dividing_q && div_step_q == 6'(DivSteps - 1)) begin
      emit_left_q <= (emit_total[64:PosWidth] != '0) ? '1 : emit_total[PosWidth-1:0];
    end else if (take_i && track_q) begin
      emit_left_q <= emit_left_q - leaf_pos_t'(counted_total);
    end
  end

  // ===========================================================================
  // Leaf positions
  // ===========================================================================

  // The take is registered first, so the counter adders start from flops
  logic                  counted_valid_q;
  logic  [RootWidth-1:0] counted_q;
  leaf_t [RootWidth-1:0] counted_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_valid_q <= 1'b0;
    end else begin
      counted_valid_q <= take_i && track_q && !load_i;
    end
  end

  always_ff @(posedge clk_i) begin
    counted_q <= counted;
    for (int k = 0; k < RootWidth; k++) counted_run_q[k] <= rank_of(elem_i[k].leaf);
  end

  // A leaf can be taken in the cycle of the load, so its start wins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_o <= '0;
    end else begin
      for (int l = 0; l < Leaves; l++) begin
        logic [2:0] step;
        step = '0;
        for (int k = 0; k < RootWidth; k++) begin
          if (counted_valid_q && counted_q[k] && counted_run_q[k] == leaf_t'(l)) step = step + 3'd1;
        end
        if (leaf_set_i && leaf_set_run_i == leaf_t'(l)) begin
          position_o[l] <= leaf_set_start_i;
        end else if (load_i) begin
          position_o[l] <= '0;
        end else begin
          position_o[l] <= position_o[l] + leaf_pos_t'(step);
        end
      end
    end
  end

  assign busy_o = dividing_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  no_take_while_dividing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dividing_q |-> !take_i);

  no_count_past_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_i && track_q |-> emit_left_q >= leaf_pos_t'(counted_total));
`endif

endmodule
