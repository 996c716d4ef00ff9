// =============================================================================
// opw_hjoin_probe.sv : Four-lane probe with in-order retirement
// =============================================================================

module opw_hjoin_probe
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          start_i,
    input  job_id_t                       job_i,
    input  pasid_t                        pasid_i,
    input  addr_t                         chain_base_i,
    input  spm_line_t                     area_base_i,
    input  logic         [SpmLineWidth:0] area_lines_i,
    input  spm_line_t                     bitmap_base_i,
    input  join_type_e                    join_type_i,
    input  logic                          long_i,                // keys over 8 bytes
    input  spm_line_t                     tuple_base_i,
    input  logic         [           2:0] slot_lanes_i,
    input  logic         [         511:0] key_i,                 // key bytes 8 to 71
    input  logic                          key_push_i,
    output logic                          key_room_o,
    input  logic                          kill_i,
    input  hj_key_t      [     Lanes-1:0] in_i,
    input  logic         [     Lanes-1:0] in_valid_i,
    input  logic         [     Lanes-1:0] in_bloom_i,
    output logic                          in_ready_o,
    input  logic                          in_done_i,
    output logic                          done_o,
    output status_e                       status_o,
    output slot_beat_t                    stream_o,
    output logic                          stream_valid_o,
    input  logic                          stream_ready_i,
    output spm_req_t     [   2*Lanes-1:0] spm_rd_req_o,
    output logic         [   2*Lanes-1:0] spm_rd_req_valid_o,
    input  logic         [   2*Lanes-1:0] spm_rd_req_ready_i,
    input  spm_rsp_t     [   2*Lanes-1:0] spm_rd_rsp_i,
    input  logic         [   2*Lanes-1:0] spm_rd_rsp_valid_i,
    output spm_req_t                      spm_wr_req_o,
    output logic                          spm_wr_req_valid_o,
    input  logic                          spm_wr_req_ready_i,
    output rd_bulk_req_t                  chain_rd_req_o,
    output logic                          chain_rd_req_valid_o,
    input  logic                          chain_rd_req_ready_i,
    input  line_t                         chain_rd_data_i,
    input  logic                          chain_rd_error_i,
    input  logic                          chain_rd_rsp_valid_i,
    output logic                          chain_rd_rsp_ready_o
);

  localparam int unsigned Ports = 2 * Lanes;
  localparam int unsigned PortWidth = $clog2(Ports);
  localparam int unsigned WalkPort = Ports - 1;
  localparam int unsigned WalkVerifyPort = 2;
  localparam int unsigned VerifyPort = 4;
  localparam int unsigned KeyDepth = 32;  // long-key probes between unpack and confirm
  localparam int unsigned ConfirmDepth = 16;  // long-key probes and compares in flight
  localparam int unsigned RspDepth = 8;
  localparam int unsigned WindowGroups = 16;  // 64 probes
  localparam int unsigned LaneItems = 10;  // eight slots, chain, fallback
  localparam int unsigned Items = Lanes * LaneItems;
  localparam int unsigned ChainItem = 8;
  localparam int unsigned FallbackItem = 9;
  localparam int unsigned TagDepth = RspDepth + 4;

  /* verilator lint_off PINCONNECTEMPTY */

  typedef struct packed {
    logic [Lanes-1:0]                valid;
    logic [Lanes-1:0]                need;
    hj_rec_t [Lanes-1:0]             rec;
    logic [Ports-1:0][PortWidth-1:0] src;
    logic [Ports-1:0]                push;
    spm_line_t [Ports-1:0]           line;
  } group_t;

  logic stop_q;
  status_e status_q;
  logic running_q;
  logic emit_pairs;
  logic fallback_none;
  logic fallback_any;
  logic right;

  assign emit_pairs    = join_type_i inside {JoinInner, JoinLeft, JoinRight};
  assign right         = join_type_i == JoinRight;
  assign fallback_none = join_type_i inside {JoinLeft, JoinAnti};
  assign fallback_any  = join_type_i == JoinSemi;

  // ===========================================================================
  // Dispatch and same-line combining
  // ===========================================================================

  spm_line_t [Ports-1:0] port_line;
  logic [Lanes-1:0] need;
  group_t group_new;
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
    dispatch = in_valid_i[0] && group_ready && running_q && !stop_q;
    for (int p = 0; p < Ports; p++) begin
      if (group_new.push[p] && !req_ready[p]) dispatch = 1'b0;
    end
  end

  assign in_ready_o = dispatch || (stop_q && running_q);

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

  // Walker and match-bit reads share the last lane port
  spm_line_t walk_line;
  logic walk_valid;
  spm_line_t mark_line;
  logic mark_valid;
  logic lane_owner_q;
  logic walk_hold_q;
  logic mark_hold_q;
  logic side_grant;
  logic pick_mark;
  logic [1:0] tag_head;
  logic tag_valid;

  assign pick_mark = mark_valid && !walk_hold_q && (mark_hold_q || !walk_valid);

  // Long-key groups hold one probe and leave lanes 1 to 3 idle, so ports 4
  // and 5 serve the full-key compare and ports 2 and 3 the chain compare
  spm_req_t [3:0] verify_req;
  logic [3:0] verify_req_valid;
  logic [Ports-1:0] port_idle;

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
      assign side_grant = (walk_valid || mark_valid) && !lane_owner_q;
      always_comb begin
        spm_rd_req_valid_o[p] = side_grant || req_head_valid[p];
        spm_rd_req_o[p] = side_grant ?
        '{write: 1'b0, line: pick_mark ? mark_line : walk_line, wdata: '0, job: job_i}
        : req_head[p];
        req_pop[p] = !side_grant && req_head_valid[p] && spm_rd_req_ready_i[p];
        rsp_push[p] = spm_rd_rsp_valid_i[p] && tag_valid && !tag_head[0];
      end
    end else if (p >= WalkVerifyPort && p < VerifyPort + 2) begin : g_verify
      always_comb begin
        spm_rd_req_valid_o[p] = long_i ? verify_req_valid[p-WalkVerifyPort] : req_head_valid[p];
        spm_rd_req_o[p] = long_i ? verify_req[p-WalkVerifyPort] : req_head[p];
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

  // ===========================================================================
  // Probe window
  // ===========================================================================

  group_t head;
  logic head_valid;
  logic head_pop;
  logic [$clog2(WindowGroups+1)-1:0] window_count;

  opw_fifo #(
      .T    (group_t),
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
      .out_ready_i(head_pop),
      .count_o    (window_count)
  );

  // ===========================================================================
  // Bucket compare
  // ===========================================================================

  logic [Ports-1:0][Lanes-1:0][SlotsPerLine-1:0] port_match;
  logic [Lanes-1:0][2*SlotsPerLine-1:0] lane_match;
  link_t [Ports-1:0] port_link;
  logic [Lanes-1:0][1:0] lane_walk;
  logic head_ready;
  logic head_ecc;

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
      lane_match[l] = '0;
      if (head.need[l]) begin
        lane_match[l] = {port_match[head.src[2*l+1]][l], port_match[head.src[2*l]][l]};
      end
    end
    for (int l = 0; l < Lanes; l++) begin
      for (int k = 0; k < 2; k++) begin
        lane_walk[l][k] = port_link[head.src[2*l+k]].link &&
            port_link[head.src[2*l+k]].keys[key_tag(head.rec[l].key)];
      end
    end
    head_ready = head_valid;
    head_ecc   = 1'b0;
    for (int p = 0; p < Ports; p++) begin
      if (head.push[p] && !rsp_head_valid[p]) head_ready = 1'b0;
      if (head.push[p] && rsp_head[p].uncorrectable) head_ecc = 1'b1;
    end
  end

  // ===========================================================================
  // Long keys
  // ===========================================================================

  // The rest of each long probe key waits in a ring, in probe order, until its
  // group reaches the window head. There every prefix match is sent to the
  // full-key compare with its own copy of the key, and the group moves on to
  // the confirm queue, so the compares of many probes overlap. A group is
  // loaded for emission once the results of all its compares are back.
  localparam int unsigned KeyPtrWidth = $clog2(KeyDepth);

  typedef struct packed {
    logic                      valid;
    logic                      need;
    hj_rec_t                   rec;
    logic [2*SlotsPerLine-1:0] compared;  // slots sent to the compare
    logic [1:0]                walk;
    link_t [1:0]               link;
    spm_line_t [1:0]           line;
    logic                      ecc;
    logic                      walk_key;  // key kept for a chain walk
  } confirm_t;

  logic walk_done;
  logic walk_start;
  logic emit_free;
  logic [Items-1:0] items_left;
  logic load;
  logic walk_active_q;
  logic walk_busy;
  logic walk_match_valid;
  logic [PosWidth-1:0] walk_pos;
  logic [63:0] walk_row;

  logic [KeyPtrWidth-1:0] key_wr_q;
  logic [KeyPtrWidth-1:0] key_rd_q;
  logic [KeyPtrWidth-1:0] key_rd_next;
  logic [KeyPtrWidth:0] key_count_q;
  logic [511:0] head_key;
  logic [511:0] walk_key_q;
  logic key_pop;

  assign key_room_o  = 32'(key_count_q) < KeyDepth;
  assign key_rd_next = key_pop ? key_rd_q + 1'b1 : key_rd_q;

  // The read address runs one pop ahead, so the key of a new head is ready
  // in the cycle after the pop
  opw_ram_1r1w #(
      .Depth(KeyDepth),
      .Width(512)
  ) u_keys (
      .clk_i  (clk_i),
      .we_i   (key_push_i),
      .waddr_i(key_wr_q),
      .wdata_i(key_i),
      .re_i   (1'b1),
      .raddr_i(key_rd_next),
      .rdata_o(head_key)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_wr_q    <= '0;
      key_rd_q    <= '0;
      key_count_q <= '0;
    end else if (start_i) begin
      key_wr_q    <= '0;
      key_rd_q    <= '0;
      key_count_q <= '0;
    end else begin
      if (key_push_i) key_wr_q <= key_wr_q + 1'b1;
      key_rd_q    <= key_rd_next;
      key_count_q <= key_count_q + (KeyPtrWidth + 1)'(key_push_i) - (KeyPtrWidth + 1)'(key_pop);
    end
  end

  // Compare issue at the window head, lowest slot first
  logic [2*SlotsPerLine-1:0] issued_q;
  logic [2*SlotsPerLine-1:0] to_issue;
  logic [2*SlotsPerLine-1:0] issue_pick;
  logic [2:0] issue_slot;
  tuple_t issue_index;
  logic verify_valid;
  logic verify_ready;
  logic verify_issue;
  logic verify_equal;
  logic [63:0] verify_row;
  logic verify_bad;
  logic verify_out_valid;
  logic verify_take;
  logic verify_idle;
  logic confirm_go;
  logic confirm_take;
  logic confirm_ready;
  logic walk_key_ready;
  logic walk_key_push;
  confirm_t confirm_new;

  assign to_issue = (head_ecc || stop_q) ? '0 : lane_match[0] & ~issued_q;
  assign issue_pick = to_issue & (~to_issue + 1'b1);
  assign walk_key_push = head.need[0] && lane_walk[0] != '0 && !head_ecc && !stop_q;
  assign confirm_go = long_i && head_ready && confirm_ready && (walk_key_ready || !walk_key_push);
  assign verify_valid = confirm_go && to_issue != '0;
  assign verify_issue = verify_valid && verify_ready;
  assign confirm_take = confirm_go && (to_issue == '0 || (verify_issue && to_issue == issue_pick));
  assign key_pop = long_i && key_count_q != '0 && (confirm_take || stop_q);

  always_comb begin
    issue_slot = '0;
    for (int s = 2 * SlotsPerLine - 1; s >= 0; s--) if (to_issue[s]) issue_slot = 3'(s);
    issue_index =
        tuple_t'(get_slot(rsp_head[head.src[issue_slot[2]]].rdata, 32'(issue_slot[1:0])) [127:64]);
  end

  always_comb begin
    confirm_new.valid    = head.valid[0];
    confirm_new.need     = head.need[0];
    confirm_new.rec      = head.rec[0];
    confirm_new.compared = issued_q | (verify_issue ? issue_pick : '0);
    confirm_new.walk     = lane_walk[0];
    confirm_new.link[0]  = port_link[head.src[0]];
    confirm_new.link[1]  = port_link[head.src[1]];
    confirm_new.line[0]  = head.line[0];
    confirm_new.line[1]  = head.line[1];
    confirm_new.ecc      = head_ecc;
    confirm_new.walk_key = walk_key_push;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else if (start_i || confirm_take) begin
      issued_q <= '0;
    end else if (verify_issue) begin
      issued_q <= issued_q | issue_pick;
    end
  end

  opw_hjoin_verify #(
      .Inflight(ConfirmDepth)
  ) u_verify (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_i             (job_i),
      .base_i            (tuple_base_i),
      .slot_lanes_i      (slot_lanes_i),
      .key_i             (head_key),
      .index_i           (issue_index),
      .valid_i           (verify_valid),
      .ready_o           (verify_ready),
      .equal_o           (verify_equal),
      .row_o             (verify_row),
      .bad_o             (verify_bad),
      .out_valid_o       (verify_out_valid),
      .out_ready_i       (verify_take),
      .idle_o            (verify_idle),
      .spm_rd_req_o      (verify_req[3:2]),
      .spm_rd_req_valid_o(verify_req_valid[3:2]),
      .spm_rd_req_ready_i(spm_rd_req_ready_i[VerifyPort+:2]),
      .spm_rd_rsp_i      (spm_rd_rsp_i[VerifyPort+:2]),
      .spm_rd_rsp_valid_i(spm_rd_rsp_valid_i[VerifyPort+:2] & {2{long_i}})
  );

  // Confirm queue
  confirm_t confirm_head;
  logic confirm_valid;
  logic confirm_pop;

  opw_fifo #(
      .T    (confirm_t),
      .Depth(ConfirmDepth)
  ) u_confirm (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (confirm_new),
      .in_valid_i (confirm_take),
      .in_ready_o (confirm_ready),
      .out_data_o (confirm_head),
      .out_valid_o(confirm_valid),
      .out_ready_i(confirm_pop),
      .count_o    ()
  );

  logic [511:0] walk_key_head;
  logic walk_key_valid;

  opw_fifo #(
      .T    (logic [511:0]),
      .Depth(2)
  ) u_walk_key (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (head_key),
      .in_valid_i (confirm_take && walk_key_push),
      .in_ready_o (walk_key_ready),
      .out_data_o (walk_key_head),
      .out_valid_o(walk_key_valid),
      .out_ready_i(confirm_pop && confirm_head.walk_key),
      .count_o    ()
  );

  // Results of the confirm head, in slot order
  logic [2*SlotsPerLine-1:0] collected_q;
  logic [2*SlotsPerLine-1:0] equal_q;
  logic [2*SlotsPerLine-1:0][63:0] equal_row_q;
  logic [2*SlotsPerLine-1:0] to_collect;
  logic [2*SlotsPerLine-1:0] collect_pick;
  logic [2*SlotsPerLine-1:0] equal_now;
  logic [2*SlotsPerLine-1:0][63:0] equal_row_now;
  logic confirm_complete;

  assign to_collect = confirm_valid ? confirm_head.compared & ~collected_q : '0;
  assign collect_pick = to_collect & (~to_collect + 1'b1);
  assign verify_take = verify_out_valid && to_collect != '0;
  assign confirm_complete = confirm_valid &&
      (to_collect == '0 || (verify_take && to_collect == collect_pick));

  always_comb begin
    equal_now = equal_q;
    equal_row_now = equal_row_q;
    for (int s = 0; s < 2 * SlotsPerLine; s++) begin
      if (verify_take && collect_pick[s]) begin
        equal_now[s] = verify_equal;
        equal_row_now[s] = verify_row;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collected_q <= '0;
      equal_q     <= '0;
    end else if (start_i || confirm_pop) begin
      collected_q <= '0;
      equal_q     <= '0;
    end else if (verify_take) begin
      collected_q <= collected_q | collect_pick;
      equal_q     <= equal_now;
    end
  end

  always_ff @(posedge clk_i) begin
    equal_row_q <= equal_row_now;
  end

  // Chain walk compares, on a second compare unit of their own
  logic wverify_valid;
  logic wverify_ready;
  logic wverify_equal;
  logic [63:0] wverify_row;
  logic wverify_bad;
  logic wverify_out_valid;
  logic wverify_take;
  logic wverify_idle;
  logic walk_take_long;
  logic walk_check_valid;
  logic walk_equal_take;
  logic [PosWidth-1:0] walk_check_pos;
  logic walk_end_q;
  logic walk_equal_found_q;
  logic walk_finish;

  assign wverify_valid = long_i && walk_active_q && walk_match_valid && !stop_q;

  opw_hjoin_verify u_walk_verify (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_i             (job_i),
      .base_i            (tuple_base_i),
      .slot_lanes_i      (slot_lanes_i),
      .key_i             (walk_key_q),
      .index_i           (tuple_t'(walk_row)),
      .valid_i           (wverify_valid),
      .ready_o           (wverify_ready),
      .equal_o           (wverify_equal),
      .row_o             (wverify_row),
      .bad_o             (wverify_bad),
      .out_valid_o       (wverify_out_valid),
      .out_ready_i       (wverify_take),
      .idle_o            (wverify_idle),
      .spm_rd_req_o      (verify_req[1:0]),
      .spm_rd_req_valid_o(verify_req_valid[1:0]),
      .spm_rd_req_ready_i(spm_rd_req_ready_i[WalkVerifyPort+:2]),
      .spm_rd_rsp_i      (spm_rd_rsp_i[WalkVerifyPort+:2]),
      .spm_rd_rsp_valid_i(spm_rd_rsp_valid_i[WalkVerifyPort+:2] & {2{long_i}})
  );

  always_ff @(posedge clk_i) begin
    if (confirm_pop && confirm_head.walk_key) walk_key_q <= walk_key_head;
  end

  // Chain matches: the position of each one waits for its compare
  assign walk_take_long  = walk_match_valid && (stop_q || wverify_ready);
  assign walk_equal_take = walk_active_q && wverify_out_valid && wverify_equal && !stop_q;

  opw_fifo #(
      .T    (logic [PosWidth-1:0]),
      .Depth(8)
  ) u_walk_pos (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (start_i),
      .in_data_i  (walk_pos),
      .in_valid_i (long_i && walk_match_valid && walk_take_long && !stop_q),
      .in_ready_o (),
      .out_data_o (walk_check_pos),
      .out_valid_o(walk_check_valid),
      .out_ready_i(wverify_take),
      .count_o    ()
  );

  always_comb begin
    wverify_take = wverify_out_valid;
    if (wverify_equal && !stop_q && emit_pairs && !emit_free) wverify_take = 1'b0;
  end

  assign walk_finish = long_i ? walk_active_q && (walk_done || walk_end_q) && !walk_busy &&
      wverify_idle && !wverify_out_valid : walk_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_end_q         <= 1'b0;
      walk_equal_found_q <= 1'b0;
    end else if (start_i || walk_start) begin
      walk_end_q         <= 1'b0;
      walk_equal_found_q <= 1'b0;
    end else begin
      if (walk_done) walk_end_q <= 1'b1;
      if (walk_finish) walk_end_q <= 1'b0;
      if (walk_equal_take && wverify_take) walk_equal_found_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Group loaded for emission
  // ===========================================================================

  // Short keys load the window head, long keys the confirm head. The push
  // flags matter only at the window head.
  /* verilator lint_off UNUSEDSIGNAL */
  group_t emit_group;
  /* verilator lint_on UNUSEDSIGNAL */
  link_t [Ports-1:0] emit_link;
  logic [Lanes-1:0][1:0] emit_walk;
  logic [Ports-1:0][SlotsPerLine-1:0][63:0] emit_row;
  logic emit_ready;
  logic emit_ecc;
  logic [Lanes-1:0][2*SlotsPerLine-1:0] load_match;

  always_comb begin
    emit_group = head;
    emit_link  = port_link;
    emit_walk  = lane_walk;
    emit_ready = head_ready;
    emit_ecc   = head_ecc;
    load_match = lane_match;
    for (int p = 0; p < Ports; p++) begin
      for (int s = 0; s < SlotsPerLine; s++)
      emit_row[p][s] = get_slot(rsp_head[p].rdata, s) [127:64];
    end
    if (long_i) begin
      emit_group        = '0;
      emit_group.valid  = Lanes'(confirm_head.valid);
      emit_group.need   = Lanes'(confirm_head.need);
      emit_group.rec[0] = confirm_head.rec;
      for (int p = 0; p < Ports; p++) emit_group.src[p] = PortWidth'(p);
      emit_group.line[0] = confirm_head.line[0];
      emit_group.line[1] = confirm_head.line[1];
      emit_link          = '0;
      emit_link[0]       = confirm_head.link[0];
      emit_link[1]       = confirm_head.link[1];
      emit_walk          = '0;
      emit_walk[0]       = confirm_head.walk;
      emit_ready         = confirm_complete;
      emit_ecc           = confirm_head.ecc;
      load_match         = '0;
      load_match[0]      = equal_now;
      emit_row           = '0;
      for (int s = 0; s < 2 * SlotsPerLine; s++) begin
        emit_row[s/SlotsPerLine][s%SlotsPerLine] = equal_row_now[s];
      end
    end
  end

  // ===========================================================================
  // Emit in probe order
  // ===========================================================================

  logic [Items-1:0] items_q;
  logic [Lanes-1:0][63:0] probe_q;
  logic [Lanes-1:0][63:0] key_q;
  logic [Lanes-1:0] any_q;
  logic [Ports-1:0][PortWidth-1:0] src_q;
  logic [Ports-1:0][SlotsPerLine-1:0][63:0] row_q;
  link_t [Ports-1:0] link_q;
  logic [Lanes-1:0][1:0] walk_q;
  link_t [1:0] walk_links;
  spm_line_t [Ports-1:0] line_q;
  logic [1:0] walk_lane_q;

  slot_beat_t out_q;
  logic out_valid_q;
  logic out_free;
  logic [Items-1:0] allowed;
  logic [3:0][Items-1:0] pick;
  logic [Items-1:0] picked;
  logic [2:0] pick_count;
  logic eop_q;
  logic mark_push_ready;
  logic mark_push;
  logic [PosWidth-1:0] mark_push_pos;

  assign out_free  = !out_valid_q || stream_ready_i;
  assign emit_free = out_free && (!right || mark_push_ready);

  function automatic logic [127:0] item_record(
      int unsigned i, logic [Lanes-1:0][63:0] probe, logic [Ports-1:0][PortWidth-1:0] src,
      logic [Ports-1:0][SlotsPerLine-1:0][63:0] row, logic semi_like);
    int unsigned l;
    int unsigned j;
    l = i / LaneItems;
    j = i % LaneItems;
    if (j < 2 * SlotsPerLine) return {row[src[2*l+j/SlotsPerLine]][j%SlotsPerLine], probe[l]};
    if (semi_like) return {probe[l], 64'd0};
    return {NoRow, probe[l]};
  endfunction

  always_comb begin
    logic [Items-1:0] chain_bits;
    logic [Items-1:0] rest;
    logic blocked;
    chain_bits = '0;
    for (int l = 0; l < Lanes; l++)
    chain_bits[l*LaneItems+ChainItem] = items_q[l*LaneItems+ChainItem];
    blocked = 1'b0;
    for (int i = 0; i < Items; i++) begin
      if (chain_bits[i]) blocked = 1'b1;
      allowed[i] = items_q[i] && !blocked;
    end
    rest = emit_free ? allowed : '0;
    picked = '0;
    pick_count = '0;
    // A right outer join emits one match a cycle, one match bit each
    for (int k = 0; k < 4; k++) begin
      pick[k] = (k == 0 || !right) ? rest & (~rest + 1'b1) : '0;
      rest = rest & ~pick[k];
      picked = picked | pick[k];
      if (pick[k] != '0) pick_count = pick_count + 3'd1;
    end
    items_left = items_q & ~picked;
  end

  // Walker
  logic walk_found;
  logic walk_emit;
  logic walk_take_all;
  logic walk_emit_all;
  logic [ChainSlots-1:0] walk_matches;
  logic [ChainSlots-1:0][63:0] walk_rows;
  logic [63:0] walk_emit_row;
  logic [PosWidth-1:0] walk_emit_pos;
  logic walk_any;
  logic walk_ecc;
  logic walk_mem;
  logic walk_take;
  logic [1:0] chain_lane;
  logic chain_first;

  always_comb begin
    chain_lane  = '0;
    chain_first = 1'b0;
    for (int l = Lanes - 1; l >= 0; l--) begin
      if (items_q[l*LaneItems+ChainItem]) chain_lane = 2'(l);
    end
    // the first pending item is a chain item
    chain_first = items_q != '0 && allowed == '0;
  end

  always_comb begin
    walk_links[0] = link_q[src_q[2*chain_lane]];
    walk_links[1] = link_q[src_q[2*chain_lane+1]];
    walk_links[0].link = walk_q[chain_lane][0];
    walk_links[1].link = walk_q[chain_lane][1];
  end

  assign walk_start = chain_first && !walk_active_q && !walk_busy && !stop_q;
  // Short keys take every match of a chain line at once, except in a right
  // outer join, whose match bits are set one a cycle
  assign walk_take = long_i ? walk_take_long :
      right && walk_match_valid && (stop_q || !emit_pairs || emit_free);
  assign walk_take_all = !long_i && !right && walk_match_valid &&
      (stop_q || !emit_pairs || emit_free);
  assign walk_emit_all = walk_take_all && emit_pairs && !stop_q;
  assign walk_emit = long_i ? walk_equal_take && wverify_take && emit_pairs :
      walk_take && emit_pairs && !stop_q;
  assign walk_emit_row = long_i ? wverify_row : walk_row;
  assign walk_emit_pos = long_i ? walk_check_pos : walk_pos;
  assign walk_any = long_i ? walk_equal_found_q : walk_found;

  opw_hjoin_walk u_walk (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .job_i               (job_i),
      .pasid_i             (pasid_i),
      .chain_base_i        (chain_base_i),
      .area_base_i         (area_base_i),
      .area_lines_i        (area_lines_i),
      .kill_i              (kill_i),
      .start_i             (walk_start),
      .key_i               (key_q[chain_lane]),
      .links_i             (walk_links),
      .busy_o              (walk_busy),
      .found_o             (walk_found),
      .done_o              (walk_done),
      .ecc_error_o         (walk_ecc),
      .mem_error_o         (walk_mem),
      .row_o               (walk_row),
      .pos_o               (walk_pos),
      .match_valid_o       (walk_match_valid),
      .match_take_i        (walk_take),
      .matches_o           (walk_matches),
      .rows_o              (walk_rows),
      .take_all_i          (walk_take_all),
      .spm_line_o          (walk_line),
      .spm_valid_o         (walk_valid),
      .spm_ready_i         (spm_rd_req_ready_i[WalkPort] && side_grant && !pick_mark),
      .spm_data_i          (spm_rd_rsp_i[WalkPort].rdata),
      .spm_bad_i           (spm_rd_rsp_i[WalkPort].uncorrectable),
      .spm_rsp_valid_i     (spm_rd_rsp_valid_i[WalkPort] && tag_valid && tag_head == 2'b01),
      .chain_rd_req_o      (chain_rd_req_o),
      .chain_rd_req_valid_o(chain_rd_req_valid_o),
      .chain_rd_req_ready_i(chain_rd_req_ready_i),
      .chain_rd_data_i     (chain_rd_data_i),
      .chain_rd_error_i    (chain_rd_error_i),
      .chain_rd_rsp_valid_i(chain_rd_rsp_valid_i),
      .chain_rd_rsp_ready_o(chain_rd_rsp_ready_o)
  );

  assign load = emit_ready && items_left == '0 && !walk_active_q && !walk_busy;
  assign confirm_pop = long_i && load;
  assign head_pop = long_i ? confirm_take : load;

  always_comb begin
    for (int p = 0; p < Ports; p++) rsp_pop[p] = head_pop && head.push[p];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      items_q       <= '0;
      walk_active_q <= 1'b0;
      walk_lane_q   <= '0;
      out_valid_q   <= 1'b0;
      any_q         <= '0;
    end else if (start_i) begin
      items_q       <= '0;
      walk_active_q <= 1'b0;
      out_valid_q   <= 1'b0;
    end else begin
      logic [Items-1:0] next_items;
      next_items = items_left;
      if (stream_ready_i) out_valid_q <= 1'b0;

      if (pick_count != '0) out_valid_q <= 1'b1;
      if (walk_emit || walk_emit_all) out_valid_q <= 1'b1;

      if (walk_start) begin
        walk_active_q <= 1'b1;
        walk_lane_q   <= chain_lane;
      end
      if (walk_finish) begin
        walk_active_q <= 1'b0;
        next_items[walk_lane_q*LaneItems+ChainItem] = 1'b0;
        next_items[walk_lane_q*LaneItems+FallbackItem] =
            (fallback_none && !(any_q[walk_lane_q] || walk_any)) ||
            (fallback_any && (any_q[walk_lane_q] || walk_any));
      end

      if (load) begin
        for (int l = 0; l < Lanes; l++) begin
          logic any;
          logic chain;
          any = load_match[l] != '0;
          chain = emit_group.need[l] && emit_walk[l] != '0 && !(fallback_any && any) &&
              !(join_type_i == JoinAnti && any);
          walk_q[l] <= emit_walk[l];
          any_q[l]  <= any;
          next_items[l*LaneItems+:2*SlotsPerLine] = emit_pairs ? load_match[l] : '0;
          next_items[l*LaneItems+ChainItem] = chain;
          next_items[l*LaneItems+FallbackItem] = emit_group.valid[l] && !chain &&
              ((fallback_none && !any) || (fallback_any && any));
        end
      end
      if (stop_q) next_items = '0;
      items_q <= next_items;

      if (eop_q && out_free) out_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      for (int l = 0; l < Lanes; l++) begin
        probe_q[l] <= emit_group.rec[l].row_id;
        key_q[l]   <= emit_group.rec[l].key;
      end
      src_q  <= emit_group.src;
      line_q <= emit_group.line;
      link_q <= emit_link;
      row_q  <= emit_row;
    end
    if (out_free) begin
      out_q <= '0;
      if (pick_count != '0) begin
        out_q.lanes <= pick_count;
        for (int k = 0; k < 4; k++) begin
          logic [127:0] record;
          record = '0;
          for (int i = 0; i < Items; i++) begin
            if (pick[k][i]) record = record | item_record(i, probe_q, src_q, row_q, !emit_pairs);
          end
          out_q.data[k*128+:128] <= record;
        end
      end else if (walk_emit) begin
        out_q.data[127:0] <= {walk_emit_row, probe_q[walk_lane_q]};
        out_q.lanes <= 3'd1;
      end else if (walk_emit_all) begin
        logic [2:0] lanes;
        lanes = '0;
        for (int s = 0; s < ChainSlots; s++) begin
          if (walk_matches[s]) begin
            out_q.data[lanes*128+:128] <= {walk_rows[s], probe_q[walk_lane_q]};
            lanes = lanes + 3'd1;
          end
        end
        out_q.lanes <= lanes;
      end else if (eop_q) begin
        out_q.eop <= 1'b1;
      end
    end
  end

  assign stream_o       = out_q;
  assign stream_valid_o = out_valid_q;

  // ===========================================================================
  // Match bits
  // ===========================================================================

  logic [PosWidth-1:0] mark_pos;
  logic mark_pos_valid;
  logic mark_take;
  logic mark_flush;
  logic mark_idle;
  logic mark_ecc;

  always_comb begin
    mark_push_pos = walk_emit_pos;
    for (int i = 0; i < Items; i++) begin
      if (pick[0][i] && (i % LaneItems) < 2 * SlotsPerLine) begin
        mark_push_pos = PosWidth'(line_q[src_q[2*(i/LaneItems)+(i%LaneItems)/SlotsPerLine]] -
                                  area_base_i) << 2 | PosWidth'((i % LaneItems) % SlotsPerLine);
      end
    end
    mark_push = right && !stop_q && (pick_count != '0 || (long_i ? walk_emit : walk_take));
  end

  opw_fifo #(
      .T    (logic [PosWidth-1:0]),
      .Depth(4)
  ) u_mark_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (mark_push_pos),
      .in_valid_i (mark_push),
      .in_ready_o (mark_push_ready),
      .out_data_o (mark_pos),
      .out_valid_o(mark_pos_valid),
      .out_ready_i(mark_take),
      .count_o    ()
  );

  opw_hjoin_mark u_mark (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .job_i         (job_i),
      .bitmap_base_i (bitmap_base_i),
      .pos_i         (mark_pos),
      .pos_valid_i   (mark_pos_valid),
      .pos_ready_o   (mark_take),
      .flush_i       (mark_flush),
      .idle_o        (mark_idle),
      .ecc_error_o   (mark_ecc),
      .rd_line_o     (mark_line),
      .rd_valid_o    (mark_valid),
      .rd_ready_i    (spm_rd_req_ready_i[WalkPort] && side_grant && pick_mark),
      .rd_data_i     (spm_rd_rsp_i[WalkPort].rdata),
      .rd_bad_i      (spm_rd_rsp_i[WalkPort].uncorrectable),
      .rd_rsp_valid_i(spm_rd_rsp_valid_i[WalkPort] && tag_valid && tag_head == 2'b11),
      .wr_req_o      (spm_wr_req_o),
      .wr_valid_o    (spm_wr_req_valid_o),
      .wr_ready_i    (spm_wr_req_ready_i)
  );

  // ===========================================================================
  // Pass control
  // ===========================================================================

  logic drained;
  logic eop_sent_q;

  always_comb begin
    mark_flush = running_q && !head_valid && !confirm_valid && items_q == '0 && !walk_busy &&
        !walk_active_q && !mark_pos_valid;
    drained = mark_flush && mark_idle && !out_valid_q && !eop_q && req_head_valid == '0;
    if (port_idle != '1 || !verify_idle || !wverify_idle) drained = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      stop_q    <= 1'b0;
      status_q  <= StatusOk;
      eop_q     <= 1'b0;
      done_o    <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (start_i) begin
        running_q <= 1'b1;
        stop_q    <= 1'b0;
        status_q  <= StatusOk;
        eop_q     <= 1'b0;
      end else if (running_q) begin
        if (!stop_q && load && emit_ecc) begin
          stop_q   <= 1'b1;
          status_q <= StatusEccError;
        end
        if (!stop_q && (walk_ecc || mark_ecc)) begin
          stop_q   <= 1'b1;
          status_q <= StatusEccError;
        end
        if (!stop_q && long_i && ((verify_take && verify_bad) || (wverify_take && wverify_bad)))
        begin
          stop_q   <= 1'b1;
          status_q <= StatusEccError;
        end
        if (!stop_q && walk_mem) begin
          stop_q   <= 1'b1;
          status_q <= StatusMemoryError;
        end
        if (kill_i) begin
          stop_q   <= 1'b1;
          status_q <= StatusAborted;
        end
        if (eop_q && out_free) eop_q <= 1'b0;
        if (drained && (in_done_i || status_q == StatusAborted)) begin
          if (status_q == StatusAborted || eop_sent_q) begin
            running_q <= 1'b0;
            done_o    <= 1'b1;
          end else begin
            eop_q <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eop_sent_q <= 1'b0;
    end else if (start_i) begin
      eop_sent_q <= 1'b0;
    end else if (eop_q && out_free) begin
      eop_sent_q <= 1'b1;
    end
  end

  assign status_o = status_q;

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  stream_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stream_valid_o && !stream_ready_i |=> stream_valid_o && $stable(
      stream_o
  ));

  window_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(window_count) <= WindowGroups);

  response_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spm_rd_rsp_valid_i[WalkPort] |-> tag_valid);

  walk_position_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      long_i && walk_active_q && wverify_take |-> walk_check_valid);

  walk_key_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      confirm_pop && confirm_head.walk_key |-> walk_key_valid);

  compares_in_slot_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      confirm_take |-> !long_i || stop_q || head_ecc || confirm_new.compared == lane_match[0]);

  walker_excludes_picks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_take || walk_take_all |-> pick_count == '0);

  group_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dispatch |-> in_valid_i inside {4'b0001, 4'b0011, 4'b0111, 4'b1111});
`endif

endmodule
