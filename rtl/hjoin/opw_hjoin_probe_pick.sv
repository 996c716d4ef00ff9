// =============================================================================
// opw_hjoin_probe_pick.sv : Emit order, chain walk control and match bits
// =============================================================================

module opw_hjoin_probe_pick
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input job_id_t job_i,
    input spm_line_t area_base_i,
    input spm_line_t bitmap_base_i,
    input join_type_e join_type_i,
    input logic long_i,
    input logic stop_i,
    input logic eop_i,
    input logic mark_flush_i,
    // window head of short keys
    // The rows of the window head are taken by the beat unit
    /* verilator lint_off UNUSEDSIGNAL */
    input probe_group_t head_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [Lanes-1:0][2*SlotsPerLine-1:0] lane_match_i,
    input link_t [ProbePorts-1:0] port_link_i,
    input logic [Lanes-1:0][1:0] lane_walk_i,
    input logic head_ready_i,
    input logic head_ecc_i,
    // confirm head of long keys
    // The compare flags and the row ID of the confirm head are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input probe_confirm_t confirm_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic complete_i,
    input logic [2*SlotsPerLine-1:0] equal_i,
    output logic load_o,
    output logic load_ecc_o,
    output logic quiet_o,
    output logic mark_idle_o,
    output logic ecc_error_o,
    output logic out_free_o,
    output logic stream_valid_o,
    input logic stream_ready_i,
    // picks of the output beat
    output logic [3:0][ProbePorts-1:0][SlotsPerLine-1:0] take_slot_o,
    output logic [3:0][Lanes-1:0] take_lane_o,
    output logic [3:0] take_fallback_o,
    output logic [2:0] pick_count_o,
    output logic walk_emit_o,
    output logic walk_emit_all_o,
    output logic [1:0] walk_lane_o,
    // chain walker
    output logic walk_start_o,
    output logic [63:0] walk_key_o,
    output link_t [1:0] walk_links_o,
    output logic walk_active_o,
    output logic emit_free_o,
    input logic walk_busy_i,
    input logic walk_found_i,
    input logic walk_done_i,
    input logic walk_ecc_i,
    input logic [PosWidth-1:0] walk_pos_i,
    input logic walk_match_valid_i,
    output logic walk_take_o,
    output logic walk_take_all_o,
    // compared chain matches of long keys
    input logic chain_take_i,
    input logic chain_emit_i,
    input logic [PosWidth-1:0] chain_pos_i,
    input logic chain_found_i,
    input logic chain_finish_i,
    // match-bit reads on the shared last port and bitmap writes
    output spm_line_t mark_line_o,
    output logic mark_valid_o,
    input logic mark_ready_i,
    input logic mark_rsp_valid_i,
    // The corrected-error flag of the shared port is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input spm_rsp_t side_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output spm_req_t spm_wr_req_o,
    output logic spm_wr_req_valid_o,
    input logic spm_wr_req_ready_i
);

  localparam int unsigned Ports = ProbePorts;
  localparam int unsigned PortWidth = ProbePortWidth;
  localparam int unsigned LaneItems = 10;  // eight slots, chain, fallback
  localparam int unsigned Items = Lanes * LaneItems;
  localparam int unsigned ChainItem = 8;
  localparam int unsigned FallbackItem = 9;

  /* verilator lint_off PINCONNECTEMPTY */

  logic emit_pairs;
  logic fallback_none;
  logic fallback_any;
  logic right;

  assign emit_pairs    = join_type_i inside {JoinInner, JoinLeft, JoinRight};
  assign right         = join_type_i == JoinRight;
  assign fallback_none = join_type_i inside {JoinLeft, JoinAnti};
  assign fallback_any  = join_type_i == JoinSemi;

  logic walk_start;
  logic walk_finish;
  logic walk_take;
  logic walk_take_all;
  logic walk_emit;
  logic walk_emit_all;
  logic walk_any;
  logic [PosWidth-1:0] walk_emit_pos;
  logic walk_active_q;
  logic emit_free;
  logic load;
  logic [Items-1:0] items_left;

  // ===========================================================================
  // Group loaded for emission
  // ===========================================================================

  // Short keys load the window head, long keys the confirm head
  logic [Lanes-1:0] emit_valid;
  logic [Lanes-1:0] emit_need;
  logic [Lanes-1:0][63:0] emit_key;
  logic [Ports-1:0][PortWidth-1:0] emit_src;
  spm_line_t [Ports-1:0] emit_line;
  link_t [Ports-1:0] emit_link;
  logic [Lanes-1:0][1:0] emit_walk;
  logic emit_ready;
  logic emit_ecc;
  logic [Lanes-1:0][2*SlotsPerLine-1:0] load_match;

  always_comb begin
    emit_valid = head_i.valid;
    emit_need  = head_i.need;
    for (int l = 0; l < Lanes; l++) emit_key[l] = head_i.rec[l].key;
    emit_src   = head_i.src;
    emit_line  = head_i.line;
    emit_link  = port_link_i;
    emit_walk  = lane_walk_i;
    emit_ready = head_ready_i;
    emit_ecc   = head_ecc_i;
    load_match = lane_match_i;
    if (long_i) begin
      emit_valid  = Lanes'(confirm_i.valid);
      emit_need   = Lanes'(confirm_i.need);
      emit_key    = '0;
      emit_key[0] = confirm_i.rec.key;
      for (int p = 0; p < Ports; p++) emit_src[p] = PortWidth'(p);
      emit_line     = '0;
      emit_line[0]  = confirm_i.line[0];
      emit_line[1]  = confirm_i.line[1];
      emit_link     = '0;
      emit_link[0]  = confirm_i.link[0];
      emit_link[1]  = confirm_i.link[1];
      emit_walk     = '0;
      emit_walk[0]  = confirm_i.walk;
      emit_ready    = complete_i;
      emit_ecc      = confirm_i.ecc;
      load_match    = '0;
      load_match[0] = equal_i;
    end
  end

  // ===========================================================================
  // Emit in probe order
  // ===========================================================================

  logic [Items-1:0] items_q;
  logic [Lanes-1:0][63:0] key_q;
  logic [Lanes-1:0] any_q;
  logic [Ports-1:0][PortWidth-1:0] src_q;
  link_t [Ports-1:0] link_q;
  logic [Lanes-1:0][1:0] walk_q;
  spm_line_t [Ports-1:0] line_q;
  logic [1:0] walk_lane_q;
  logic out_valid_q;
  logic out_free;
  logic mark_push_ready;
  logic mark_push;
  logic [PosWidth-1:0] mark_push_pos;

  logic [Items-1:0] allowed;
  logic [3:0][Items-1:0] pick_all;
  logic [3:0][Items-1:0] pick;
  logic [2:0] pick_count;

  assign out_free  = !out_valid_q || stream_ready_i;
  assign emit_free = out_free && (!right || mark_push_ready);

  // The picks are formed from the registered items alone and gated by the
  // output room afterwards, so the output ready does not run through the four
  // pick stages
  always_comb begin
    logic [Items-1:0] rest;
    logic blocked;
    blocked = 1'b0;
    for (int i = 0; i < Items; i++) begin
      if (i % LaneItems == ChainItem && items_q[i]) blocked = 1'b1;
      allowed[i] = items_q[i] && !blocked;
    end
    rest = allowed;
    // A right outer join emits one match a cycle, one match bit each
    for (int k = 0; k < 4; k++) begin
      pick_all[k] = (k == 0 || !right) ? rest & (~rest + 1'b1) : '0;
      rest = rest & ~pick_all[k];
    end
  end

  always_comb begin
    logic [Items-1:0] picked;
    picked = '0;
    pick_count = '0;
    for (int k = 0; k < 4; k++) begin
      pick[k] = emit_free ? pick_all[k] : '0;
      picked  = picked | pick[k];
      if (pick[k] != '0) pick_count = pick_count + 3'd1;
    end
    items_left = items_q & ~picked;
  end

  // Each pick names the port and slot of its build row, so the beat unit
  // selects rows without a port multiplexer per item
  always_comb begin
    take_slot_o     = '0;
    take_lane_o     = '0;
    take_fallback_o = '0;
    for (int k = 0; k < 4; k++) begin
      for (int l = 0; l < Lanes; l++) begin
        for (int j = 0; j < LaneItems; j++) begin
          if (pick_all[k][l*LaneItems+j]) begin
            take_lane_o[k][l] = 1'b1;
            if (j < 2 * SlotsPerLine) begin
              take_slot_o[k][src_q[2*l+j/SlotsPerLine]][j%SlotsPerLine] = 1'b1;
            end else begin
              take_fallback_o[k] = 1'b1;
            end
          end
        end
      end
    end
  end

  assign pick_count_o = pick_count;

  // ===========================================================================
  // Chain walk
  // ===========================================================================

  logic [1:0] chain_lane;
  logic chain_first;

  always_comb begin
    chain_lane = '0;
    for (int l = Lanes - 1; l >= 0; l--) begin
      if (items_q[l*LaneItems+ChainItem]) chain_lane = 2'(l);
    end
    // the first pending item is a chain item
    chain_first = items_q != '0 && allowed == '0;
  end

  always_comb begin
    walk_links_o[0] = link_q[src_q[2*chain_lane]];
    walk_links_o[1] = link_q[src_q[2*chain_lane+1]];
    walk_links_o[0].link = walk_q[chain_lane][0];
    walk_links_o[1].link = walk_q[chain_lane][1];
  end

  assign walk_start = chain_first && !walk_active_q && !walk_busy_i && !stop_i;
  // Short keys take every match of a chain line at once, except in a right
  // outer join, whose match bits are set one a cycle
  assign walk_take = long_i ? chain_take_i :
      right && walk_match_valid_i && (stop_i || !emit_pairs || emit_free);
  assign walk_take_all = !long_i && !right && walk_match_valid_i &&
      (stop_i || !emit_pairs || emit_free);
  assign walk_emit_all = walk_take_all && emit_pairs && !stop_i;
  assign walk_emit = long_i ? chain_emit_i : walk_take && emit_pairs && !stop_i;
  assign walk_emit_pos = long_i ? chain_pos_i : walk_pos_i;
  assign walk_any = long_i ? chain_found_i : walk_found_i;
  assign walk_finish = long_i ? chain_finish_i : walk_done_i;

  assign walk_start_o = walk_start;
  assign walk_key_o = key_q[chain_lane];
  assign walk_active_o = walk_active_q;
  assign emit_free_o = emit_free;
  assign walk_take_o = walk_take;
  assign walk_take_all_o = walk_take_all;
  assign walk_emit_o = walk_emit;
  assign walk_emit_all_o = walk_emit_all;
  assign walk_lane_o = walk_lane_q;

  // The group is done when the picks take every item left. That is decided
  // from the registered items alone, so the command fields and the output
  // ready do not run through the four pick stages to the load outputs.
  logic [$clog2(Items+1)-1:0] item_count;
  logic                       chain_pending;
  logic                       items_done;

  always_comb begin
    item_count    = '0;
    chain_pending = 1'b0;
    for (int i = 0; i < Items; i++) begin
      item_count = item_count + ($clog2(Items + 1))'(items_q[i]);
      if (i % LaneItems == ChainItem && items_q[i]) chain_pending = 1'b1;
    end
    items_done = (items_q == '0) ||
        (emit_free && !chain_pending && (item_count <= (right ? 1 : 4)));
  end

  assign load       = emit_ready && items_done && !walk_active_q && !walk_busy_i;
  assign load_o     = load;
  assign load_ecc_o = load && emit_ecc;

  // ===========================================================================
  // Items and output valid
  // ===========================================================================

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
          chain = emit_need[l] && emit_walk[l] != '0 && !(fallback_any && any) &&
              !(join_type_i == JoinAnti && any);
          any_q[l] <= any;
          next_items[l*LaneItems+:2*SlotsPerLine] = emit_pairs ? load_match[l] : '0;
          next_items[l*LaneItems+ChainItem] = chain;
          next_items[l*LaneItems+FallbackItem] = emit_valid[l] && !chain &&
              ((fallback_none && !any) || (fallback_any && any));
        end
      end
      if (stop_i) next_items = '0;
      items_q <= next_items;

      if (eop_i && out_free) out_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      walk_q <= emit_walk;
      key_q  <= emit_key;
      src_q  <= emit_src;
      line_q <= emit_line;
      link_q <= emit_link;
    end
  end

  assign stream_valid_o = out_valid_q;
  assign out_free_o     = out_free;

  // ===========================================================================
  // Match bits
  // ===========================================================================

  logic [PosWidth-1:0] mark_pos;
  logic mark_pos_valid;
  logic mark_take;
  logic mark_ecc;

  always_comb begin
    mark_push_pos = walk_emit_pos;
    for (int i = 0; i < Items; i++) begin
      if (pick[0][i] && (i % LaneItems) < 2 * SlotsPerLine) begin
        mark_push_pos = PosWidth'(line_q[src_q[2*(i/LaneItems)+(i%LaneItems)/SlotsPerLine]] -
                                  area_base_i) << 2 | PosWidth'((i % LaneItems) % SlotsPerLine);
      end
    end
    mark_push = right && !stop_i && (pick_count != '0 || (long_i ? walk_emit : walk_take));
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
      .flush_i       (mark_flush_i),
      .idle_o        (mark_idle_o),
      .ecc_error_o   (mark_ecc),
      .rd_line_o     (mark_line_o),
      .rd_valid_o    (mark_valid_o),
      .rd_ready_i    (mark_ready_i),
      .rd_data_i     (side_rsp_i.rdata),
      .rd_bad_i      (side_rsp_i.uncorrectable),
      .rd_rsp_valid_i(mark_rsp_valid_i),
      .wr_req_o      (spm_wr_req_o),
      .wr_valid_o    (spm_wr_req_valid_o),
      .wr_ready_i    (spm_wr_req_ready_i)
  );

  assign quiet_o     = items_q == '0 && !walk_busy_i && !walk_active_q && !mark_pos_valid;
  assign ecc_error_o = walk_ecc_i || mark_ecc;

  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  items_done_matches_picks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) items_done == (items_left == '0));

  walker_excludes_picks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_take || walk_take_all |-> pick_count == '0);

  mark_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mark_push |-> mark_push_ready);

  one_take_per_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_count != '0 |-> $countones(
      take_slot_o[0]
  ) + 32'(take_fallback_o[0]) == 1);
`endif

endmodule
