// =============================================================================
// opw_hjoin_probe_read.sv : Probe dispatch, window and bucket compare
// =============================================================================

module opw_hjoin_probe_read
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
(
    input  logic                                              clk_i,
    input  logic                                              rst_sync_ni,
    input  logic                                              go_i,
    input  hj_key_t      [     Lanes-1:0]                     in_i,
    input  logic         [     Lanes-1:0]                     in_valid_i,
    input  logic         [     Lanes-1:0]                     in_bloom_i,
    output logic                                              dispatch_o,
    // window head and its bucket lines
    output probe_group_t                                      head_o,
    output logic                                              head_valid_o,
    input  logic                                              head_pop_i,
    output logic         [     Lanes-1:0][2*SlotsPerLine-1:0] lane_match_o,
    output link_t        [ProbePorts-1:0]                     port_link_o,
    output logic         [     Lanes-1:0][               1:0] lane_walk_o,
    output logic                                              head_ready_o,
    output logic                                              head_ecc_o,
    // bucket read ports
    output spm_line_t    [ProbePorts-1:0]                     port_line_o,
    output logic         [ProbePorts-1:0]                     port_push_o,
    input  logic         [ProbePorts-1:0]                     port_ready_i,
    input  spm_rsp_t     [ProbePorts-1:0]                     port_rsp_i,
    input  logic         [ProbePorts-1:0]                     port_rsp_valid_i,
    output logic         [ProbePorts-1:0]                     port_pop_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned Ports = ProbePorts;
  localparam int unsigned PortWidth = ProbePortWidth;
  localparam int unsigned WindowGroups = 16;  // 64 probes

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

  spm_rsp_t [Ports-1:0] rsp_head;
  logic [Ports-1:0] rsp_head_valid;
  logic [Ports-1:0] rsp_pop;

  assign port_line_o    = port_line;
  assign port_push_o    = dispatch ? group_new.push : '0;
  assign req_ready      = port_ready_i;
  assign rsp_head       = port_rsp_i;
  assign rsp_head_valid = port_rsp_valid_i;
  assign port_pop_o     = rsp_pop;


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

  pop_with_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_pop_i |-> head_valid && (head.push & ~rsp_head_valid) == '0);

  group_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dispatch |-> in_valid_i inside {4'b0001, 4'b0011, 4'b0111, 4'b1111});
`endif

endmodule
