// =============================================================================
// opw_rd_readout.sv : Reorder buffer and per-client read-out pick
// =============================================================================

module opw_rd_readout
  import opw_pkg::*;
#(
    parameter  int unsigned NumCtrl       = 4,
    parameter  int unsigned NumBulk       = 3,
    parameter  int unsigned NumRc         = 7,
    parameter  int unsigned NumSlots      = 64,
    parameter  int unsigned RobBeats      = 1024,
    parameter  int unsigned RspDepth      = 3,
    parameter  int unsigned CtrlRspDepth  = 2,
    parameter  int unsigned RspCountWidth = 2,
    parameter  type         ctrl_meta_t   = logic,
    parameter  type         bulk_order_t  = logic,
    parameter  type         rd_meta_t     = logic,
    localparam int unsigned RobAddrWidth  = $clog2(RobBeats)
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // slot state
    input  logic        [             4:0]                    wcount_i       [NumSlots],
    input  logic        [             4:0]                    rcount_i       [NumSlots],
    input  ctrl_meta_t  [     NumCtrl-1:0]                    ctrl_meta_i,
    input  logic        [     NumCtrl-1:0][              3:0] ctrl_index_i,
    input  bulk_order_t [     NumBulk-1:0]                    order_head_i,
    input  logic        [     NumBulk-1:0]                    order_valid_i,
    input  logic                                              keep_beat_i,
    input  logic        [       NumRc-1:0][RspCountWidth-1:0] rc_count_i,
    // write port
    input  logic                                              we_i,
    input  logic        [RobAddrWidth-1:0]                    waddr_i,
    input  logic        [  AxiDataWidth:0]                    wdata_i,
    // pick
    output logic                                              rob_re_o,
    output logic        [             2:0]                    rc_pick_o,
    output axi_id_t                                           rd_slot_o,
    output logic                                              rd_burst_end_o,
    output logic        [     NumCtrl-1:0]                    ctrl_meta_pop_o,
    output logic        [     NumBulk-1:0]                    order_pop_o,
    output logic        [       NumRc-1:0]                    rc_pending_o,
    // read data and its client, one cycle after the pick
    output logic                                              rd2_valid_o,
    output rd_meta_t                                          rd2_o,
    output logic        [  AxiDataWidth:0]                    rdata_o
);

  localparam int unsigned BulkScan = 0;
  localparam int unsigned BulkRefill0 = 1;
  localparam int unsigned RcRefill0 = 4;
  localparam int unsigned RcScan = 6;

  function automatic int unsigned rsp_depth(input int unsigned client);
    return (client < 3) ? CtrlRspDepth : RspDepth;
  endfunction

  logic     [       NumRc-1:0]      rc_req;
  axi_id_t  [       NumRc-1:0]      rc_slot;
  logic     [       NumRc-1:0]      rc_pending_q;
  logic     [             2:0]      rc_last_q;
  logic     [             2:0]      rc_pick;
  logic                             rob_re;
  axi_id_t                          rd_slot;
  logic     [             3:0]      rd_beat;
  logic                             rd_burst_end;
  logic     [RobAddrWidth-1:0]      rob_raddr;
  logic                             rd2_valid_q;
  rd_meta_t                         rd2_q;
  rd_meta_t                         rd1_meta;

  // Each client's beat index and burst end are found before the pick, so that
  // the pick is followed by a 7:1 select and not by another slot lookup
  logic     [       NumRc-1:0][3:0] rc_beat;
  logic     [       NumRc-1:0][4:0] rc_beats;
  logic     [       NumRc-1:0]      rc_end;

  always_comb begin
    for (int c = 0; c < NumCtrl; c++) begin
      rc_slot[c]  = axi_id_t'(c);
      rc_beats[c] = ctrl_meta_i[c].beats;
    end
    rc_slot[RcRefill0]    = order_head_i[BulkRefill0].id;
    rc_slot[RcRefill0+1]  = order_head_i[BulkRefill0+1].id;
    rc_slot[RcScan]       = order_head_i[BulkScan].id;
    rc_beats[RcRefill0]   = order_head_i[BulkRefill0].beats;
    rc_beats[RcRefill0+1] = order_head_i[BulkRefill0+1].beats;
    rc_beats[RcScan]      = order_head_i[BulkScan].beats;
    for (int c = 0; c < NumRc; c++) begin
      rc_beat[c] = rcount_i[rc_slot[c]][3:0];
      rc_req[c]  = (wcount_i[rc_slot[c]] != rcount_i[rc_slot[c]]) &&
          ((32'(rc_count_i[c]) + 32'(rc_pending_q[c])) < rsp_depth(c));
    end
    for (int c = 0; c < NumCtrl; c++) begin
      rc_end[c] = (5'(ctrl_index_i[c]) == rc_beats[c] - 5'd1);
    end
    for (int c = NumCtrl; c < NumRc; c++) begin
      rc_end[c] = (5'(rc_beat[c]) == rc_beats[c] - 5'd1);
    end
    rc_end[RcScan]      = rc_end[RcScan] && !keep_beat_i;
    rc_req[RcRefill0]   = rc_req[RcRefill0] && order_valid_i[BulkRefill0];
    rc_req[RcRefill0+1] = rc_req[RcRefill0+1] && order_valid_i[BulkRefill0+1];
    rc_req[RcScan]      = rc_req[RcScan] && order_valid_i[BulkScan];
  end

  assign rc_pick      = pick_rr8(8'(rc_req), rc_last_q);
  assign rob_re       = (rc_req != '0);
  assign rd_slot      = rc_slot[rc_pick];
  assign rd_beat      = rc_beat[rc_pick];
  assign rd_burst_end = rc_end[rc_pick];
  assign rob_raddr    = {rd_slot, rd_beat};

  always_comb begin
    rd1_meta        = '0;
    rd1_meta.client = rc_pick;
    rd1_meta.slot   = rd_slot;
    ctrl_meta_pop_o = '0;
    order_pop_o     = '0;
    if (rc_pick < 3'(NumCtrl)) begin
      rd1_meta.tag                  = ctrl_meta_i[rc_pick[1:0]].tag;
      rd1_meta.job                  = ctrl_meta_i[rc_pick[1:0]].job;
      rd1_meta.beat_addr            = ctrl_meta_i[rc_pick[1:0]].beat_addr;
      rd1_meta.last                 = rd_burst_end && ctrl_meta_i[rc_pick[1:0]].last;
      ctrl_meta_pop_o[rc_pick[1:0]] = rob_re && rd_burst_end;
    end else begin
      for (int k = 0; k < NumBulk; k++) begin
        if ((k == BulkScan && rc_pick == 3'(RcScan)) ||
            (k != BulkScan && rc_pick == 3'(RcRefill0 + k - BulkRefill0))) begin
          rd1_meta.job   = order_head_i[k].job;
          rd1_meta.last  = rd_burst_end && order_head_i[k].last;
          order_pop_o[k] = rob_re && rd_burst_end;
        end
      end
    end
  end

  opw_ram_1r1w #(
      .Depth(RobBeats),
      .Width(AxiDataWidth + 1)
  ) u_rob (
      .clk_i  (clk_i),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i),
      .re_i   (rob_re),
      .raddr_i(rob_raddr),
      .rdata_o(rdata_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd2_valid_q  <= 1'b0;
      rc_last_q    <= 3'(NumRc - 1);
      rc_pending_q <= '0;
    end else begin
      rd2_valid_q  <= rob_re;
      rc_pending_q <= '0;
      if (rob_re) begin
        rc_last_q             <= rc_pick;
        rc_pending_q[rc_pick] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rob_re) rd2_q <= rd1_meta;
  end


  assign rob_re_o       = rob_re;
  assign rc_pick_o      = rc_pick;
  assign rd_slot_o      = rd_slot;
  assign rd_burst_end_o = rd_burst_end;
  assign rc_pending_o   = rc_pending_q;
  assign rd2_valid_o    = rd2_valid_q;
  assign rd2_o          = rd2_q;

endmodule
