// =============================================================================
// opw_hjoin_probe_ports.sv : Half of the probe bucket read ports
// =============================================================================

module opw_hjoin_probe_ports
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
#(
    // Index of the first probe port of this half. The default is the upper
    // half, which also holds the shared walk port.
    parameter  int unsigned First = ProbePorts / 2,
    localparam int unsigned Ports = ProbePorts / 2
) (
    input  logic                  clk_i,
    input  logic                  rst_sync_ni,
    input  job_id_t               job_i,
    input  logic                  long_i,
    // bucket reads of the probe lanes
    input  spm_line_t [Ports-1:0] line_i,
    input  logic      [Ports-1:0] push_i,
    output logic      [Ports-1:0] ready_o,
    output spm_rsp_t  [Ports-1:0] rsp_head_o,
    output logic      [Ports-1:0] rsp_head_valid_o,
    input  logic      [Ports-1:0] rsp_pop_i,
    output logic                  idle_o,
    // chain walk and match-bit reads, sharing the last port
    input  spm_line_t             walk_line_i,
    input  logic                  walk_valid_i,
    output logic                  walk_ready_o,
    output logic                  walk_rsp_valid_o,
    input  spm_line_t             mark_line_i,
    input  logic                  mark_valid_i,
    output logic                  mark_ready_o,
    output logic                  mark_rsp_valid_o,
    // full-key compare reads of long keys on ports 2 to 5, two in each half
    input  spm_req_t  [      1:0] verify_req_i,
    input  logic      [      1:0] verify_req_valid_i,
    output spm_req_t  [Ports-1:0] spm_rd_req_o,
    output logic      [Ports-1:0] spm_rd_req_valid_o,
    input  logic      [Ports-1:0] spm_rd_req_ready_i,
    input  spm_rsp_t  [Ports-1:0] spm_rd_rsp_i,
    input  logic      [Ports-1:0] spm_rd_rsp_valid_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned WalkPort = ProbePorts - 1;
  localparam int unsigned WalkVerifyPort = 2;
  localparam int unsigned VerifyPort = 4;
  localparam int unsigned VerifyFirst = (First < VerifyPort) ? WalkVerifyPort : VerifyPort;
  localparam bit HasWalk = (WalkPort >= First) && (WalkPort < First + Ports);
  localparam int unsigned WalkLocal = WalkPort - First;
  // Sixteen responses a port cover the window of 16 groups, and they fit the
  // same 32-entry register files as eight
  localparam int unsigned RspDepth = 16;
  localparam int unsigned ReqDepth = 4;
  localparam int unsigned TagDepth = RspDepth + ReqDepth + 2;

  /* verilator lint_off PINCONNECTEMPTY */

  spm_req_t [Ports-1:0] req_head;
  logic [Ports-1:0] req_head_valid;
  logic [Ports-1:0] req_pop;
  logic [Ports-1:0] rsp_push;
  logic [Ports-1:0] port_idle;

  // Long-key groups hold one probe and leave lanes 1 to 3 idle, so ports 4
  // and 5 serve the full-key compare and ports 2 and 3 the chain compare
  for (genvar p = 0; p < Ports; p++) begin : g_port
    opw_hjoin_rdport #(
        .RspDepth(RspDepth),
        .ReqDepth(ReqDepth)
    ) u_port (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .job_i       (job_i),
        .line_i      (line_i[p]),
        .push_i      (push_i[p]),
        .ready_o     (ready_o[p]),
        .req_o       (req_head[p]),
        .req_valid_o (req_head_valid[p]),
        .req_pop_i   (req_pop[p]),
        .rsp_i       (spm_rd_rsp_i[p]),
        .rsp_push_i  (rsp_push[p]),
        .head_o      (rsp_head_o[p]),
        .head_valid_o(rsp_head_valid_o[p]),
        .head_pop_i  (rsp_pop_i[p]),
        .idle_o      (port_idle[p])
    );

    if (First + p >= WalkVerifyPort && First + p < VerifyPort + 2) begin : g_verify
      localparam int unsigned Verify = First + p - VerifyFirst;
      always_comb begin
        spm_rd_req_valid_o[p] = long_i ? verify_req_valid_i[Verify] : req_head_valid[p];
        spm_rd_req_o[p] = long_i ? verify_req_i[Verify] : req_head[p];
        req_pop[p] = !long_i && req_head_valid[p] && spm_rd_req_ready_i[p];
        rsp_push[p] = !long_i && spm_rd_rsp_valid_i[p];
      end
    end else if (!HasWalk || p != WalkLocal) begin : g_lane
      assign spm_rd_req_valid_o[p] = req_head_valid[p];
      assign spm_rd_req_o[p] = req_head[p];
      assign req_pop[p] = req_head_valid[p] && spm_rd_req_ready_i[p];
      assign rsp_push[p] = spm_rd_rsp_valid_i[p];
    end
  end

  assign idle_o = port_idle == '1 && req_head_valid == '0;

  // ===========================================================================
  // Shared walk port
  // ===========================================================================

  // Walker and match-bit reads share the last lane port
  if (HasWalk) begin : g_walk
    logic       lane_owner_q;
    logic       walk_hold_q;
    logic       mark_hold_q;
    logic       side_grant;
    logic       pick_mark;
    logic [1:0] tag_head;
    logic       tag_valid;

    assign pick_mark  = mark_valid_i && !walk_hold_q && (mark_hold_q || !walk_valid_i);
    assign side_grant = (walk_valid_i || mark_valid_i) && !lane_owner_q;

    // A request presented and not yet taken keeps the port, so the request
    // stays stable until the scratchpad accepts it
    always_comb begin
      spm_rd_req_valid_o[WalkLocal] = side_grant || req_head_valid[WalkLocal];
      spm_rd_req_o[WalkLocal] = side_grant ?
      '{write: 1'b0, line: pick_mark ? mark_line_i : walk_line_i, wdata: '0, job: job_i}
      : req_head[WalkLocal];
      req_pop[WalkLocal] = !side_grant && req_head_valid[WalkLocal] && spm_rd_req_ready_i[WalkLocal];
      rsp_push[WalkLocal] = spm_rd_rsp_valid_i[WalkLocal] && tag_valid && !tag_head[0];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_owner_q <= 1'b0;
        walk_hold_q  <= 1'b0;
        mark_hold_q  <= 1'b0;
      end else begin
        lane_owner_q <= !side_grant && req_head_valid[WalkLocal] && !spm_rd_req_ready_i[WalkLocal];
        walk_hold_q  <= side_grant && !pick_mark && !spm_rd_req_ready_i[WalkLocal];
        mark_hold_q  <= side_grant && pick_mark && !spm_rd_req_ready_i[WalkLocal];
      end
    end

    opw_fifo #(
        .T    (logic [1:0]),
        .Depth(TagDepth)
    ) u_tag (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_data_i  ({pick_mark, side_grant}),
        .in_valid_i (spm_rd_req_valid_o[WalkLocal] && spm_rd_req_ready_i[WalkLocal]),
        .in_ready_o (),
        .out_data_o (tag_head),
        .out_valid_o(tag_valid),
        .out_ready_i(spm_rd_rsp_valid_i[WalkLocal]),
        .count_o    ()
    );

    assign walk_ready_o     = spm_rd_req_ready_i[WalkLocal] && side_grant && !pick_mark;
    assign mark_ready_o     = spm_rd_req_ready_i[WalkLocal] && side_grant && pick_mark;
    assign walk_rsp_valid_o = spm_rd_rsp_valid_i[WalkLocal] && tag_valid && tag_head == 2'b01;
    assign mark_rsp_valid_o = spm_rd_rsp_valid_i[WalkLocal] && tag_valid && tag_head == 2'b11;
  end else begin : g_no_walk
    // The lower half has no side port, so its walk and mark inputs are left open
    logic unused_side;

    assign unused_side      = ^{walk_line_i, walk_valid_i, mark_line_i, mark_valid_i};
    assign walk_ready_o     = 1'b0;
    assign mark_ready_o     = 1'b0;
    assign walk_rsp_valid_o = 1'b0;
    assign mark_rsp_valid_o = 1'b0;
  end

  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  if (HasWalk) begin : g_walk_check
    response_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        spm_rd_rsp_valid_i[WalkLocal] |-> g_walk.tag_valid);
  end
`endif

endmodule
