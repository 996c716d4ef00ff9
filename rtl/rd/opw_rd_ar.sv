// =============================================================================
// opw_rd_ar.sv : Read DMA AR arbitration and ID choice
// =============================================================================

module opw_rd_ar
  import opw_pkg::*;
#(
    parameter int unsigned NumCtrl     = opw_rd_pkg::RdNumCtrl,
    parameter int unsigned NumBulk     = opw_rd_pkg::RdNumBulk,
    parameter int unsigned NumSlots    = opw_rd_pkg::RdNumSlots,
    parameter int unsigned FetchPool   = 16,
    parameter int unsigned CtrlBursts  = opw_rd_pkg::RdCtrlBursts,
    parameter int unsigned ChainBursts = RdChainBursts,
    parameter int unsigned BulkLimit   = 36,
    parameter int unsigned PortLimit   = 64,
    parameter int unsigned CountWidth  = $clog2(NumSlots + 1),
    parameter type         issue_t     = opw_rd_pkg::rd_issue_t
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
    input  logic    [CountWidth-1:0]      lent_i,
    input  logic                          scan_lend_i,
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
  localparam int unsigned IdSignal = 1;
  localparam int unsigned IdSched = 2;
  localparam int unsigned IdChain = 3;
  localparam int unsigned BulkScan = 0;
  localparam int unsigned BulkList = 3;

  // Bursts an ID always has, and bursts it has unless a gather borrows them
  function automatic int unsigned ctrl_hold(input int unsigned c);
    case (c)
      IdFetch:  return opw_rd_pkg::RdFetchKeep;
      IdSignal: return opw_rd_pkg::RdSignalKeep;
      IdSched:  return opw_rd_pkg::RdSchedKeep;
      default:  return opw_rd_pkg::RdChainKeep;
    endcase
  endfunction

  function automatic int unsigned ctrl_share(input int unsigned c);
    return (c == IdFetch) ? FetchPool : CtrlBursts;
  endfunction

  function automatic int unsigned ctrl_max(input int unsigned c);
    case (c)
      IdFetch: return FetchPool;
      IdChain: return ChainBursts;
      default: return CtrlBursts;
    endcase
  endfunction

  // ===========================================================================
  // Eligibility
  // ===========================================================================

  logic    [   NumCtrl-1:0] ctrl_ok;
  logic    [   NumBulk-1:0] bulk_ok;
  logic    [           2:0] ctrl_last_q;
  logic    [           2:0] bulk_last_q;
  logic                     ar_load;
  logic                     any_free;
  axi_ax_t                  ar_q;
  logic                     ar_valid_q;

  // The shared pool holds the bulk bursts within their caps and the chain
  // bursts past the chain share. The port count holds every burst, and for
  // each control ID at least the bursts it always has.
  logic    [CountWidth-1:0] shared_used;
  logic    [CountWidth-1:0] port_used;
  logic                     shared_room;
  logic                     port_room;

  always_comb begin
    shared_used = bulk_out_i - lent_i;
    port_used   = bulk_out_i;
    for (int c = 0; c < NumCtrl; c++) begin
      if (32'(ctrl_out_i[c]) > ctrl_share(c)) begin
        shared_used = shared_used + CountWidth'(ctrl_out_i[c]) - CountWidth'(ctrl_share(c));
      end
      port_used = port_used + ((32'(ctrl_out_i[c]) > ctrl_hold(c)) ? CountWidth'(ctrl_out_i[c]) :
                               CountWidth'(ctrl_hold(c)));
    end
  end

  // The counts are compared a cycle late, because their sums would otherwise
  // lead into the pick. A grant of the last cycle is not in them yet, so each
  // limit is taken one lower after a grant.
  logic shared_below_q;
  logic shared_below2_q;
  logic port_below_q;
  logic port_below2_q;
  logic granted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shared_below_q  <= 1'b1;
      shared_below2_q <= 1'b1;
      port_below_q    <= 1'b1;
      port_below2_q   <= 1'b1;
      granted_q       <= 1'b0;
    end else begin
      shared_below_q  <= 32'(shared_used) < BulkLimit;
      shared_below2_q <= 32'(shared_used) + 1 < BulkLimit;
      port_below_q    <= 32'(port_used) < PortLimit;
      port_below2_q   <= 32'(port_used) + 1 < PortLimit;
      granted_q       <= grant_ctrl_o || grant_bulk_o;
    end
  end

  assign shared_room = granted_q ? shared_below2_q : shared_below_q;
  assign port_room   = granted_q ? port_below2_q : port_below_q;

  // Ring space and caps for control IDs, a free ID and caps for bulk. A scan
  // that has reached its own cap issues only the bursts it borrows.
  always_comb begin
    for (int c = 0; c < NumCtrl; c++) begin
      ctrl_ok[c] = ctrl_valid_i[c] && ctrl_meta_ready_i[c] &&
          (c == IdChain || ctrl_free_i[c] >= ctrl_issue_i[c].beats) &&
          (32'(ctrl_out_i[c]) < ctrl_max(c)) &&
          (32'(ctrl_out_i[c]) < ctrl_hold(c) ||
           (port_room && (32'(ctrl_out_i[c]) < ctrl_share(c) || shared_room)));
    end
    for (int k = 0; k < NumBulk; k++) begin
      bulk_ok[k] = bulk_valid_i[k] && order_ready_i[k] && any_free && port_room &&
          (((k == BulkScan || k == BulkList) && scan_lend_i) || shared_room);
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

  // Packet fetches go ahead of the other control reads
  assign ctrl_pick_o = ctrl_ok[IdFetch] ? 3'(IdFetch) : pick_rr8(8'(ctrl_ok), ctrl_last_q);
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(shared_used) <= BulkLimit);

  port_within_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(port_used) <= PortLimit);

  lent_within_bulk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lent_i <= bulk_out_i);
`endif

endmodule
