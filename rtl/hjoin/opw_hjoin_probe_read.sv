// =============================================================================
// opw_hjoin_probe_read.sv : Probe dispatch, bucket reads and compare
// =============================================================================

module opw_hjoin_probe_read
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
(
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  job_id_t                                           job_i,
    input  logic                                              long_i,
    input  logic                                              go_i,
    input  hj_key_t      [     Lanes-1:0]                     in_i,
    input  logic         [     Lanes-1:0]                     in_valid_i,
    input  logic         [     Lanes-1:0]                     in_bloom_i,
    output logic                                              dispatch_o,
    // window head and its bucket lines
    output probe_group_t                                      head_o,
    output logic                                              head_valid_o,
    input  logic                                              head_pop_i,
    output spm_rsp_t     [ProbePorts-1:0]                     rsp_head_o,
    output logic         [     Lanes-1:0][2*SlotsPerLine-1:0] lane_match_o,
    output link_t        [ProbePorts-1:0]                     port_link_o,
    output logic         [     Lanes-1:0][               1:0] lane_walk_o,
    output logic                                              head_ready_o,
    output logic                                              head_ecc_o,
    output logic                                              idle_o,
    // chain walk and match-bit reads, sharing the last port
    input  spm_line_t                                         walk_line_i,
    input  logic                                              walk_valid_i,
    output logic                                              walk_ready_o,
    output logic                                              walk_rsp_valid_o,
    input  spm_line_t                                         mark_line_i,
    input  logic                                              mark_valid_i,
    output logic                                              mark_ready_o,
    output logic                                              mark_rsp_valid_o,
    // full-key compare reads of long keys on ports 2 to 5
    input  spm_req_t     [           3:0]                     verify_req_i,
    input  logic         [           3:0]                     verify_req_valid_i,
    output spm_req_t     [ProbePorts-1:0]                     spm_rd_req_o,
    output logic         [ProbePorts-1:0]                     spm_rd_req_valid_o,
    input  logic         [ProbePorts-1:0]                     spm_rd_req_ready_i,
    input  spm_rsp_t     [ProbePorts-1:0]                     spm_rd_rsp_i,
    input  logic         [ProbePorts-1:0]                     spm_rd_rsp_valid_i
);

  localparam int unsigned Ports = ProbePorts;
  localparam int unsigned PortWidth = ProbePortWidth;
  localparam int unsigned WalkPort = Ports - 1;
  localparam int unsigned WalkVerifyPort = 2;
  localparam int unsigned VerifyPort = 4;
  localparam int unsigned RspDepth = 8;
  localparam int unsigned WindowGroups = 16;  // 64 probes
  localparam int unsigned TagDepth = RspDepth + 4;

  /* verilator lint_off PINCONNECTEMPTY */

  // ===========================================================================
  // Dispatch and same-line combining
  // ===========================================================================

  spm_line_t [Ports-1:0] port_line;
  logic [Lanes-1:0] need;
  probe_group_t group_new;
  logic [Ports-1:0] req_ready;
  logic group_ready;
  logic dispatch;

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      port_line[p] = p[0] ? in_i[p/2].line2 : in_i[p/2].line1;
    end
    for (int l = 0; l < Lanes; l++)
    need[l] = in_valid_i[l] && !in_i[l].rec.is_null && in_bloom_i[l];

    // A lane that reads a line already read by a lower lane takes that data
    group_new.valid = in_valid_i;
    group_new.line  = port_line;
    group_new.need  = need;
    for (int l = 0; l < Lanes; l++) group_new.rec[l] = in_i[l].rec;
    for (int p = 0; p < Ports; p++) begin
      group_new.src[p] = PortWidth'(p);
      for (int q = p - 2; q >= 0; q -= 2) begin
        if (need[q/2] && port_line[q] == port_line[p]) group_new.src[p] = PortWidth'(q);
      end
      group_new.push[p] = need[p/2] && group_new.src[p] == PortWidth'(p);
    end
  end

  always_comb begin
    dispatch = in_valid_i[0] && group_ready && go_i;
    for (int p = 0; p < Ports; p++) begin
      if (group_new.push[p] && !req_ready[p]) dispatch = 1'b0;
    end
  end

  assign dispatch_o = dispatch;

  // ===========================================================================
  // Read ports
  // ===========================================================================

  spm_req_t [Ports-1:0] req_head;
  logic [Ports-1:0] req_head_valid;
  logic [Ports-1:0] req_pop;
  spm_rsp_t [Ports-1:0] rsp_head;
  logic [Ports-1:0] rsp_head_valid;
  logic [Ports-1:0] rsp_pop;
  logic [Ports-1:0] rsp_push;
  logic [Ports-1:0] port_idle;

  // Walker and match-bit reads share the last lane port
  logic lane_owner_q;
  logic walk_hold_q;
  logic mark_hold_q;
  logic side_grant;
  logic pick_mark;
  logic [1:0] tag_head;
  logic tag_valid;

  assign pick_mark = mark_valid_i && !walk_hold_q && (mark_hold_q || !walk_valid_i);

  // Long-key groups hold one probe and leave lanes 1 to 3 idle, so ports 4
  // and 5 serve the full-key compare and ports 2 and 3 the chain compare
  for (genvar p = 0; p < Ports; p++) begin : g_port
    opw_hjoin_rdport #(
        .RspDepth(RspDepth)
    ) u_port (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .job_i       (job_i),
        .line_i      (port_line[p]),
        .push_i      (dispatch && group_new.push[p]),
        .ready_o     (req_ready[p]),
        .req_o       (req_head[p]),
        .req_valid_o (req_head_valid[p]),
        .req_pop_i   (req_pop[p]),
        .rsp_i       (spm_rd_rsp_i[p]),
        .rsp_push_i  (rsp_push[p]),
        .head_o      (rsp_head[p]),
        .head_valid_o(rsp_head_valid[p]),
        .head_pop_i  (rsp_pop[p]),
        .idle_o      (port_idle[p])
    );

    if (p == WalkPort) begin : g_shared
      // A request presented and not yet taken keeps the port, so the request
      // stays stable until the scratchpad accepts it
      assign side_grant = (walk_valid_i || mark_valid_i) && !lane_owner_q;
      always_comb begin
        spm_rd_req_valid_o[p] = side_grant || req_head_valid[p];
        spm_rd_req_o[p] = side_grant ?
        '{write: 1'b0, line: pick_mark ? mark_line_i : walk_line_i, wdata: '0, job: job_i}
        : req_head[p];
        req_pop[p] = !side_grant && req_head_valid[p] && spm_rd_req_ready_i[p];
        rsp_push[p] = spm_rd_rsp_valid_i[p] && tag_valid && !tag_head[0];
      end
    end else if (p >= WalkVerifyPort && p < VerifyPort + 2) begin : g_verify
      always_comb begin
        spm_rd_req_valid_o[p] = long_i ? verify_req_valid_i[p-WalkVerifyPort] : req_head_valid[p];
        spm_rd_req_o[p] = long_i ? verify_req_i[p-WalkVerifyPort] : req_head[p];
        req_pop[p] = !long_i && req_head_valid[p] && spm_rd_req_ready_i[p];
        rsp_push[p] = !long_i && spm_rd_rsp_valid_i[p];
      end
    end else begin : g_lane
      assign spm_rd_req_valid_o[p] = req_head_valid[p];
      assign spm_rd_req_o[p] = req_head[p];
      assign req_pop[p] = req_head_valid[p] && spm_rd_req_ready_i[p];
      assign rsp_push[p] = spm_rd_rsp_valid_i[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_owner_q <= 1'b0;
      walk_hold_q  <= 1'b0;
      mark_hold_q  <= 1'b0;
    end else begin
      lane_owner_q <= !side_grant && req_head_valid[WalkPort] && !spm_rd_req_ready_i[WalkPort];
      walk_hold_q  <= side_grant && !pick_mark && !spm_rd_req_ready_i[WalkPort];
      mark_hold_q  <= side_grant && pick_mark && !spm_rd_req_ready_i[WalkPort];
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
      .in_valid_i (spm_rd_req_valid_o[WalkPort] && spm_rd_req_ready_i[WalkPort]),
      .in_ready_o (),
      .out_data_o (tag_head),
      .out_valid_o(tag_valid),
      .out_ready_i(spm_rd_rsp_valid_i[WalkPort]),
      .count_o    ()
  );

  assign walk_ready_o     = spm_rd_req_ready_i[WalkPort] && side_grant && !pick_mark;
  assign mark_ready_o     = spm_rd_req_ready_i[WalkPort] && side_grant && pick_mark;
  assign walk_rsp_valid_o = spm_rd_rsp_valid_i[WalkPort] && tag_valid && tag_head == 2'b01;
  assign mark_rsp_valid_o = spm_rd_rsp_valid_i[WalkPort] && tag_valid && tag_head == 2'b11;
  assign idle_o           = port_idle == '1 && req_head_valid == '0;

  // ===========================================================================
  // Probe window
  // ===========================================================================

  probe_group_t head;
  logic head_valid;
  logic [$clog2(WindowGroups+1)-1:0] window_count;

  opw_fifo #(
      .T    (probe_group_t),
      .Depth(WindowGroups)
  ) u_window (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (group_new),
      .in_valid_i (dispatch),
      .in_ready_o (group_ready),
      .out_data_o (head),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop_i),
      .count_o    (window_count)
  );

  assign head_o       = head;
  assign head_valid_o = head_valid;
  assign rsp_head_o   = rsp_head;

  always_comb begin
    for (int p = 0; p < Ports; p++) rsp_pop[p] = head_pop_i && head.push[p];
  end

  // ===========================================================================
  // Bucket compare
  // ===========================================================================

  logic [Ports-1:0][Lanes-1:0][SlotsPerLine-1:0] port_match;
  link_t [Ports-1:0] port_link;

  always_comb begin
    port_match = '0;
    for (int p = 0; p < Ports; p++) begin
      for (int l = p / 2; l < Lanes; l++) begin
        for (int s = 0; s < SlotsPerLine; s++) begin
          port_match[p][l][s] = slot_is_data(get_slot(rsp_head[p].rdata, s)) &&
              get_slot(rsp_head[p].rdata, s) [63:0] == head.rec[l].key;
        end
      end
      port_link[p] = slot_is_link(get_slot(rsp_head[p].rdata, 3)) ?
          slot_link(get_slot(rsp_head[p].rdata, 3)) : '0;
    end
    for (int l = 0; l < Lanes; l++) begin
      lane_match_o[l] = '0;
      if (head.need[l]) begin
        lane_match_o[l] = {port_match[head.src[2*l+1]][l], port_match[head.src[2*l]][l]};
      end
    end
    for (int l = 0; l < Lanes; l++) begin
      for (int k = 0; k < 2; k++) begin
        lane_walk_o[l][k] = port_link[head.src[2*l+k]].link &&
            port_link[head.src[2*l+k]].keys[key_tag(head.rec[l].key)];
      end
    end
    head_ready_o = head_valid;
    head_ecc_o   = 1'b0;
    for (int p = 0; p < Ports; p++) begin
      if (head.push[p] && !rsp_head_valid[p]) head_ready_o = 1'b0;
      if (head.push[p] && rsp_head[p].uncorrectable) head_ecc_o = 1'b1;
    end
  end

  assign port_link_o = port_link;

  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  window_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(window_count) <= WindowGroups);

  response_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spm_rd_rsp_valid_i[WalkPort] |-> tag_valid);

  pop_with_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_pop_i |-> head_valid && (head.push & ~rsp_head_valid) == '0);

  group_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dispatch |-> in_valid_i inside {4'b0001, 4'b0011, 4'b0111, 4'b1111});
`endif

endmodule
