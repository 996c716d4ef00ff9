// =============================================================================
// opw_rd_ar.sv : Read DMA AR arbitration and ID choice
// =============================================================================

module opw_rd_ar
  import opw_pkg::*;
#(
    parameter int unsigned NumCtrl    = opw_rd_pkg::RdNumCtrl,
    parameter int unsigned NumBulk    = opw_rd_pkg::RdNumBulk,
    parameter int unsigned NumSlots   = opw_rd_pkg::RdNumSlots,
    parameter int unsigned FetchPool  = 16,
    parameter int unsigned CtrlBursts = opw_rd_pkg::RdCtrlBursts,
    parameter int unsigned ChainBursts = RdChainBursts,
    parameter int unsigned BulkLimit  = 36,
    parameter int unsigned CountWidth = $clog2(NumSlots + 1),
    parameter type         issue_t    = opw_rd_pkg::rd_issue_t
) (
    input  logic                          clk_i,
    input  logic                          rst_sync_ni,
    // control IDs, one each
    input  issue_t  [   NumCtrl-1:0]      ctrl_issue_i,
    input  logic    [   NumCtrl-1:0]      ctrl_valid_i,
    input  logic    [   NumCtrl-1:0]      ctrl_meta_ready_i,
    input  logic    [   NumCtrl-1:0][4:0] ctrl_free_i,
    input  logic    [   NumCtrl-1:0][4:0] ctrl_out_i,
    // bulk sources on the shared IDs
    input  issue_t  [   NumBulk-1:0]      bulk_issue_i,
    input  logic    [   NumBulk-1:0]      bulk_valid_i,
    input  logic    [   NumBulk-1:0]      order_ready_i,
    input  logic    [  NumSlots-1:0]      id_free_i,
    input  logic    [CountWidth-1:0]      bulk_out_i,
    // grant
    output logic    [   NumCtrl-1:0]      ctrl_take_o,
    output logic    [   NumBulk-1:0]      bulk_take_o,
    output logic                          grant_ctrl_o,
    output logic                          grant_bulk_o,
    output logic    [           2:0]      ctrl_pick_o,
    output logic    [           2:0]      bulk_pick_o,
    output issue_t                        grant_req_o,
    output axi_id_t                       free_id_o,
    // AXI4 AR channel
    output axi_ax_t                       ar_o,
    output logic                          ar_valid_o,
    input  logic                          ar_ready_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned IdFetch = 0;
  localparam int unsigned IdChain = 3;

  // ===========================================================================
  // Eligibility
  // ===========================================================================

  logic    [NumCtrl-1:0] ctrl_ok;
  logic    [NumBulk-1:0] bulk_ok;
  logic    [        2:0] ctrl_last_q;
  logic    [        2:0] bulk_last_q;
  logic                  ar_load;
  logic                  any_free;
  axi_ax_t               ar_q;
  logic                  ar_valid_q;

  // Chain bursts past the reserved ones count against the bulk limit
  logic [CountWidth-1:0] chain_extra;
  logic                  shared_room;

  assign chain_extra = (32'(ctrl_out_i[IdChain]) > CtrlBursts) ?
      CountWidth'(ctrl_out_i[IdChain]) - CountWidth'(CtrlBursts) : '0;
  assign shared_room = (32'(bulk_out_i) + 32'(chain_extra)) < BulkLimit;

  // Reserved ring space for control IDs, caps for bulk
  always_comb begin
    for (int c = 0; c < NumCtrl; c++) begin
      ctrl_ok[c] = ctrl_valid_i[c] && ctrl_meta_ready_i[c] &&
          (ctrl_free_i[c] >= ctrl_issue_i[c].beats) &&
          (32'(ctrl_out_i[c]) < ((c == IdFetch) ? FetchPool : CtrlBursts));
    end
    ctrl_ok[IdChain] = ctrl_valid_i[IdChain] && ctrl_meta_ready_i[IdChain] &&
        (32'(ctrl_out_i[IdChain]) < ChainBursts) &&
        (32'(ctrl_out_i[IdChain]) < CtrlBursts || shared_room);
    for (int k = 0; k < NumBulk; k++) begin
      bulk_ok[k] = bulk_valid_i[k] && order_ready_i[k] && any_free && shared_room;
    end
  end

  always_comb begin
    free_id_o = '0;
    any_free  = 1'b0;
    for (int i = NumSlots - 1; i >= NumCtrl; i--) begin
      if (id_free_i[i]) begin
        free_id_o = axi_id_t'(i);
        any_free  = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Pick and AR register
  // ===========================================================================

  assign ctrl_pick_o = pick_rr8(8'(ctrl_ok), ctrl_last_q);
  assign bulk_pick_o = pick_rr8(8'(bulk_ok), bulk_last_q);
  assign ar_load = !ar_valid_q || ar_ready_i;
  assign grant_ctrl_o = ar_load && (ctrl_ok != '0);
  assign grant_bulk_o = ar_load && (ctrl_ok == '0) && (bulk_ok != '0);
  assign grant_req_o  = grant_ctrl_o ? ctrl_issue_i[ctrl_pick_o[1:0]] :
      bulk_issue_i[bulk_pick_o[1:0]];

  always_comb begin
    ctrl_take_o = '0;
    bulk_take_o = '0;
    ctrl_take_o[ctrl_pick_o[1:0]] = grant_ctrl_o;
    bulk_take_o[bulk_pick_o[1:0]] = grant_bulk_o;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q  <= 1'b0;
      ctrl_last_q <= 3'(NumCtrl - 1);
      bulk_last_q <= 3'(NumBulk - 1);
    end else begin
      if (ar_load) ar_valid_q <= grant_ctrl_o || grant_bulk_o;
      if (grant_ctrl_o) ctrl_last_q <= ctrl_pick_o;
      if (grant_bulk_o) bulk_last_q <= bulk_pick_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_ctrl_o || grant_bulk_o) begin
      ar_q.id    <= grant_ctrl_o ? axi_id_t'(ctrl_pick_o) : free_id_o;
      ar_q.addr  <= grant_req_o.addr;
      ar_q.len   <= 8'(grant_req_o.beats - 5'd1);
      ar_q.size  <= AxiSize64B;
      ar_q.burst <= AxiBurstIncr;
      ar_q.user  <= grant_req_o.pasid;
    end
  end

  assign ar_o       = ar_q;
  assign ar_valid_o = ar_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));

  one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(grant_ctrl_o && grant_bulk_o));

  shared_within_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(bulk_out_i) + 32'(chain_extra) <= BulkLimit);
`endif

endmodule
