// =============================================================================
// opw_hjoin_probe_beat.sv : Two record lanes of the probe output beat
// =============================================================================

module opw_hjoin_probe_beat
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
#(
    parameter int unsigned FirstLane = 0  // output lanes FirstLane and FirstLane + 1
) (
    input  logic                                                                  clk_i,
    input  logic                                                                  rst_sync_ni,
    input  join_type_e                                                            join_type_i,
    input  logic                                                                  long_i,
    input  logic                                                                  eop_i,
    // group loaded for emission
    // Only the probe row IDs of the heads and the build rows of the port
    // heads are held here
    /* verilator lint_off UNUSEDSIGNAL */
    input  probe_group_t                                                          head_i,
    input  spm_rsp_t       [    ProbePorts-1:0]                                   rsp_head_i,
    input  probe_confirm_t                                                        confirm_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [2*SlotsPerLine-1:0][          63:0]                   equal_row_i,
    input  logic                                                                  load_i,
    // picks of the output beat
    input  logic           [               3:0][ProbePorts-1:0][SlotsPerLine-1:0] take_slot_i,
    input  logic           [               3:0][     Lanes-1:0]                   take_lane_i,
    input  logic           [               3:0]                                   take_fallback_i,
    input  logic           [               2:0]                                   pick_count_i,
    input  logic                                                                  out_free_i,
    // chain matches
    input  logic                                                                  walk_emit_i,
    input  logic                                                                  walk_emit_all_i,
    input  logic                                                                  walk_fallback_i,
    input  logic           [              63:0]                                   walk_probe_i,
    input  logic           [               1:0]                                   walk_lane_i,
    input  logic           [              63:0]                                   walk_row_i,
    input  logic           [              63:0]                                   chain_row_i,
    input  logic           [    ChainSlots-1:0]                                   walk_matches_i,
    input  logic           [    ChainSlots-1:0][          63:0]                   walk_rows_i,
    output logic           [               1:0][         127:0]                   data_o,
    output logic           [               2:0]                                   lanes_o,
    output logic                                                                  eop_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned Ports = ProbePorts;

  logic semi_like;

  assign semi_like = !(join_type_i inside {JoinInner, JoinLeft, JoinRight});

  // ===========================================================================
  // Probe and build rows of the group
  // ===========================================================================

  logic [Lanes-1:0][63:0] probe_d;
  logic [Ports-1:0][SlotsPerLine-1:0][63:0] row_d;
  logic [Lanes-1:0][63:0] probe_q;
  logic [Ports-1:0][SlotsPerLine-1:0][63:0] row_q;

  always_comb begin
    for (int l = 0; l < Lanes; l++) probe_d[l] = head_i.rec[l].row_id;
    for (int p = 0; p < Ports; p++) begin
      for (int s = 0; s < SlotsPerLine; s++)
      row_d[p][s] = get_slot(rsp_head_i[p].rdata, s) [127:64];
    end
    if (long_i) begin
      probe_d    = '0;
      probe_d[0] = confirm_i.rec.row_id;
      row_d      = '0;
      for (int s = 0; s < 2 * SlotsPerLine; s++) begin
        row_d[s/SlotsPerLine][s%SlotsPerLine] = equal_row_i[s];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      probe_q <= probe_d;
      row_q   <= row_d;
    end
  end

  // ===========================================================================
  // Record lanes
  // ===========================================================================

  localparam int unsigned BeatLanes = 2;

  logic [BeatLanes-1:0][127:0] data_q;
  logic [BeatLanes-1:0][127:0] pick_record;
  logic [2:0] lanes_q;
  logic eop_q;

  // Each pick selects one port slot or the fallback record of its lane
  always_comb begin
    for (int b = 0; b < BeatLanes; b++) begin
      logic [63:0] probe;
      logic [63:0] row;
      int unsigned k;
      k = FirstLane + b;
      probe = '0;
      row = '0;
      for (int l = 0; l < Lanes; l++) begin
        if (take_lane_i[k][l]) probe = probe | probe_q[l];
      end
      for (int p = 0; p < Ports; p++) begin
        for (int s = 0; s < SlotsPerLine; s++) begin
          if (take_slot_i[k][p][s]) row = row | row_q[p][s];
        end
      end
      if (!take_fallback_i[k]) pick_record[b] = {row, probe};
      else if (semi_like) pick_record[b] = {probe, 64'd0};
      else pick_record[b] = {NoRow, probe};
    end
  end

  // A short-key walk leaves after its group, so its probe row comes with its
  // results
  logic [63:0] walk_probe;

  assign walk_probe = long_i ? probe_q[walk_lane_i] : walk_probe_i;

  always_ff @(posedge clk_i) begin
    if (out_free_i) begin
      data_q  <= '0;
      lanes_q <= '0;
      eop_q   <= 1'b0;
      if (pick_count_i != '0) begin
        lanes_q <= pick_count_i;
        data_q  <= pick_record;
      end else if (walk_emit_i) begin
        if (FirstLane == 0) data_q[0] <= {long_i ? chain_row_i : walk_row_i, walk_probe};
        lanes_q <= 3'd1;
      end else if (walk_emit_all_i) begin
        logic [2:0] lanes;
        lanes = '0;
        for (int s = 0; s < ChainSlots; s++) begin
          if (walk_matches_i[s]) begin
            for (int b = 0; b < BeatLanes; b++) begin
              if (32'(lanes) == FirstLane + b) data_q[b] <= {walk_rows_i[s], walk_probe};
            end
            lanes = lanes + 3'd1;
          end
        end
        lanes_q <= lanes;
      end else if (walk_fallback_i) begin
        if (FirstLane == 0) data_q[0] <= semi_like ? {walk_probe, 64'd0} : {NoRow, walk_probe};
        lanes_q <= 3'd1;
      end else if (eop_i) begin
        eop_q <= 1'b1;
      end
    end
  end

  assign data_o  = data_q;
  assign lanes_o = lanes_q;
  assign eop_o   = eop_q;

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The row select is an OR, so a pick may name at most one source
  for (genvar k = FirstLane; k < FirstLane + BeatLanes; k++) begin : g_pick_checks
    one_source :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_free_i && pick_count_i != '0 |-> $onehot0(
        {take_slot_i[k], take_fallback_i[k]}
    ));

    one_lane :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_free_i && pick_count_i != '0 |-> $onehot0(
        take_lane_i[k]
    ));
  end
`endif

endmodule
