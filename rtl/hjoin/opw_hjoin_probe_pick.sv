// =============================================================================
// opw_hjoin_probe_pick.sv : Emit order, chain walk control and match bits
// =============================================================================

module opw_hjoin_probe_pick
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
(
    input logic clk_i,
    input logic rst_sync_ni,
    input logic start_i,
    input job_id_t job_i,
    input spm_line_t area_base_i,
    input spm_line_t bitmap_base_i,
    input join_type_e join_type_i,
    input logic long_i,
    input logic stop_i,
    input logic eop_i,
    input logic mark_flush_i,
    input logic probes_done_i,  // input ended and the window is empty
    // window head of short keys
    // The build rows of the window head are taken by the beat unit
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
    output logic walk_fallback_o,
    output logic [1:0] walk_lane_o,
    output logic [63:0] walk_probe_o,
    output logic [63:0] walk_row_o,
    output logic [ChainSlots-1:0] walk_matches_o,
    output logic [ChainSlots-1:0][63:0] walk_rows_o,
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
    input logic [63:0] walk_row_i,
    input logic [ChainSlots-1:0] walk_matches_i,
    input logic [ChainSlots-1:0][63:0] walk_rows_i,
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

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned Ports = ProbePorts;
  localparam int unsigned PortWidth = ProbePortWidth;
  localparam int unsigned LaneItems = 10;  // eight slots, chain, fallback
  localparam int unsigned Items = Lanes * LaneItems;
  localparam int unsigned ChainItem = 8;
  localparam int unsigned FallbackItem = 9;

  // A chain walk of a short key does not hold up the probes behind it. Its
  // matches and its fallback record leave just ahead of the first record of
  // the probe DeferProbes later, or at the end of the pass, so that the
  // output order depends on the input alone and a resumed pass drops exactly
  // the records that were written before.
  localparam int unsigned DeferProbes = 48;
  localparam int unsigned OrderDepth = DeferProbes + 8;
  // Every waiting walk keeps its request, so a group never waits for the
  // walker to take one. A group that waited could keep the probes from the
  // limit of the oldest walk while the walker waits for that walk to leave.
  localparam int unsigned RequestDepth = OrderDepth;
  localparam int unsigned ResultDepth = 8;
  localparam int unsigned OrderSeqWidth = 8;

  typedef logic [OrderSeqWidth-1:0] order_seq_t;

  typedef struct packed {
    logic [63:0] key;
    link_t [1:0] links;
    logic [63:0] probe;
    logic        any;
  } walk_request_t;

  typedef struct packed {
    logic [ChainSlots-1:0]       hits;
    logic [ChainSlots-1:0][63:0] rows;
    logic [PosWidth-1:0]         pos;
    logic                        last;
    logic                        fallback;
    logic [63:0]                 probe;
  } walk_result_t;

  /* verilator lint_off PINCONNECTEMPTY */

  logic emit_pairs;
  logic fallback_none;
  logic fallback_any;
  logic right;

  // The command fields settle cycles before the start of a pass and hold
  // through it, so the picks take registered copies and the input delay of
  // the ports stays out of the four pick stages
  logic emit_pairs_q;
  logic right_q;
  logic fallback_none_q;
  logic fallback_any_q;
  logic long_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_pairs_q    <= 1'b0;
      right_q         <= 1'b0;
      fallback_none_q <= 1'b0;
      fallback_any_q  <= 1'b0;
      long_q          <= 1'b0;
    end else begin
      emit_pairs_q    <= join_type_i inside {JoinInner, JoinLeft, JoinRight};
      right_q         <= join_type_i == JoinRight;
      fallback_none_q <= join_type_i inside {JoinLeft, JoinAnti};
      fallback_any_q  <= join_type_i == JoinSemi;
      long_q          <= long_i;
    end
  end

  assign emit_pairs    = emit_pairs_q;
  assign right         = right_q;
  assign fallback_none = fallback_none_q;
  assign fallback_any  = fallback_any_q;

  logic defer;

  assign defer = !long_q;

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
  logic [Lanes-1:0] late_q;
  logic late_any;
  logic [1:0] chain_lane;
  logic chain_first;
  logic chain_transfer;
  logic [Lanes-1:0][63:0] probe_q;
  logic request_room;
  logic defer_emit;
  walk_result_t result_head;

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
    if (long_q) begin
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
      if (defer && i % LaneItems == 0 && late_q[i/LaneItems]) blocked = 1'b1;
      if (!defer && i % LaneItems == ChainItem && items_q[i]) blocked = 1'b1;
      allowed[i] = items_q[i] && !blocked && !(defer && i % LaneItems == ChainItem);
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
    if (chain_transfer) items_left[chain_lane*LaneItems+ChainItem] = 1'b0;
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

  always_comb begin
    chain_lane = '0;
    for (int l = Lanes - 1; l >= 0; l--) begin
      if (items_q[l*LaneItems+ChainItem]) chain_lane = 2'(l);
    end
    // the first pending item is a chain item
    chain_first = items_q != '0 && allowed == '0;
  end

  link_t [1:0] chain_links;

  always_comb begin
    chain_links[0] = link_q[src_q[2*chain_lane]];
    chain_links[1] = link_q[src_q[2*chain_lane+1]];
    chain_links[0].link = walk_q[chain_lane][0];
    chain_links[1].link = walk_q[chain_lane][1];
  end

  // Deferred walks of short keys
  walk_request_t request_in;
  walk_request_t request_head;
  logic request_valid;
  logic request_ready;
  walk_result_t result_in;
  logic result_push;
  logic result_push_take;
  logic result_valid;
  logic [$clog2(ResultDepth+1)-1:0] result_count;
  logic result_room;
  logic [63:0] walking_probe_q;
  logic walking_any_q;
  logic order_valid;
  logic order_push;
  logic order_pop;
  logic walk_fallback;

  assign request_room   = request_ready;
  assign chain_transfer = defer && items_q[chain_lane*LaneItems+ChainItem] && request_room;
  assign request_in     = '{key: key_q[chain_lane], links: chain_links,
                            probe: probe_q[chain_lane], any: any_q[chain_lane]};
  assign order_push     = chain_transfer && !stop_i;

  opw_fifo #(
      .T    (walk_request_t),
      .Depth(RequestDepth)
  ) u_request (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (start_i || stop_i),
      .in_data_i  (request_in),
      .in_valid_i (order_push),
      .in_ready_o (request_ready),
      .out_data_o (request_head),
      .out_valid_o(request_valid),
      .out_ready_i(walk_start && defer),
      .count_o    ()
  );

  // A walk starts only with a result entry free for its end, and takes a
  // chain line only with one more free, so the end of a walk always finds room
  assign result_room = 32'(result_count) < ResultDepth - 1;

  assign walk_start = defer ?
      request_valid && !walk_active_q && !walk_busy_i && !stop_i &&
      32'(result_count) < ResultDepth :
      chain_first && !walk_active_q && !walk_busy_i && !stop_i;
  // Short keys take every match of a chain line at once, except in a right
  // outer join, whose match bits are set one a cycle
  assign walk_take = long_q ? chain_take_i : right && walk_match_valid_i && (stop_i || result_room);
  assign walk_take_all = !long_q && !right && walk_match_valid_i &&
      (stop_i || !emit_pairs || result_room);
  assign walk_any = long_q ? chain_found_i : walk_found_i;
  assign walk_finish = long_q ? chain_finish_i : walk_done_i;

  always_ff @(posedge clk_i) begin
    if (walk_start) begin
      walking_probe_q <= request_head.probe;
      walking_any_q   <= request_head.any;
    end
  end

  always_comb begin
    result_push_take = defer && !stop_i && emit_pairs && (walk_take || walk_take_all);
    result_push = result_push_take || (defer && !stop_i && walk_finish);
    result_in = '{
        hits: '0,
        rows: walk_rows_i,
        pos: walk_pos_i,
        last: walk_finish,
        fallback: 1'b0,
        probe: walking_probe_q
    };
    if (result_push_take) result_in.hits = right ? ChainSlots'(1) : walk_matches_i;
    if (right) result_in.rows[0] = walk_row_i;
    result_in.fallback = walk_finish &&
        ((fallback_none && !(walking_any_q || walk_found_i)) ||
         (fallback_any && (walking_any_q || walk_found_i)));
  end

  opw_fifo #(
      .T    (walk_result_t),
      .Depth(ResultDepth)
  ) u_result (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (start_i || stop_i),
      .in_data_i  (result_in),
      .in_valid_i (result_push),
      .in_ready_o (),
      .out_data_o (result_head),
      .out_valid_o(result_valid),
      .out_ready_i(defer_emit),
      .count_o    (result_count)
  );

  // The results of the oldest walk leave when every record ahead of its
  // limit has left
  assign defer_emit = defer && !stop_i && result_valid && order_valid &&
      (late_any || probes_done_i) && allowed == '0 && emit_free;
  assign order_pop = defer_emit && result_head.last;
  assign walk_emit_all = defer_emit && !right && emit_pairs && result_head.hits != '0;
  assign walk_emit = long_q ? chain_emit_i : defer_emit && right && result_head.hits != '0;
  assign walk_fallback = defer_emit && result_head.fallback;
  assign walk_emit_pos = long_q ? chain_pos_i : result_head.pos;

  assign walk_links_o = defer ? request_head.links : chain_links;
  assign walk_start_o = walk_start;
  assign walk_key_o = defer ? request_head.key : key_q[chain_lane];
  assign walk_fallback_o = walk_fallback;
  assign walk_probe_o = result_head.probe;
  assign walk_row_o = result_head.rows[0];
  assign walk_matches_o = result_head.hits;
  assign walk_rows_o = result_head.rows;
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
  logic [    $clog2(Lanes+1)-1:0] chain_count;
  logic                       late_items;
  logic                       items_done;

  always_comb begin
    item_count  = '0;
    chain_count = '0;
    late_items  = 1'b0;
    for (int i = 0; i < Items; i++) begin
      if (i % LaneItems == ChainItem) begin
        chain_count = chain_count + ($clog2(Lanes + 1))'(items_q[i]);
      end else begin
        item_count = item_count + ($clog2(Items + 1))'(items_q[i]);
        if (late_q[i/LaneItems] && items_q[i]) late_items = 1'b1;
      end
    end
    if (!defer) begin
      items_done = (items_q == '0) ||
          (emit_free && chain_count == '0 && (item_count <= (right ? 1 : 4)));
    end else begin
      items_done = (item_count == '0 || (emit_free && !late_items && item_count <= (right ? 1 : 4)))
          && (chain_count == '0 || (chain_count == 1 && request_room));
    end
  end

  // A short-key group that reaches past the limit of the oldest walk waits
  // for the results of that walk, which keeps every sequence distance within
  // OrderSeqWidth bits
  assign load = defer ? emit_ready && items_done && !late_any :
      emit_ready && items_done && !walk_active_q && !walk_busy_i;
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
      if (walk_emit || walk_emit_all || walk_fallback) out_valid_q <= 1'b1;

      if (walk_start) begin
        walk_active_q <= 1'b1;
        walk_lane_q   <= chain_lane;
      end
      if (walk_finish) begin
        walk_active_q <= 1'b0;
        if (!defer) begin
          next_items[walk_lane_q*LaneItems+ChainItem] = 1'b0;
          next_items[walk_lane_q*LaneItems+FallbackItem] =
              (fallback_none && !(any_q[walk_lane_q] || walk_any)) ||
              (fallback_any && (any_q[walk_lane_q] || walk_any));
        end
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
      for (int l = 0; l < Lanes; l++) probe_q[l] <= head_i.rec[l].row_id;
      src_q  <= emit_src;
      line_q <= emit_line;
      link_q <= emit_link;
    end
  end

  assign stream_valid_o = out_valid_q;
  assign out_free_o     = out_free;

  // ===========================================================================
  // Walk order and limits
  // ===========================================================================

  // Each deferred walk keeps the sequence number of the first probe that may
  // not pass it. The two oldest limits sit in registers, so the late lanes of
  // the group are known one cycle ahead whichever of them applies.
  order_seq_t load_seq_q;  // lane 0 of the loaded group
  order_seq_t next_seq_q;  // lane 0 of the next group
  logic [Lanes-1:0] valid_q;
  order_seq_t head_limit_q;
  order_seq_t second_limit_q;
  logic head_valid_q;
  logic second_valid_q;
  order_seq_t order_in;
  order_seq_t order_out;
  logic order_out_valid;
  logic order_take;
  logic order_store;
  logic order_ready;

  assign order_in    = load_seq_q + order_seq_t'(chain_lane) + order_seq_t'(DeferProbes);
  assign order_valid = head_valid_q;
  assign late_any    = late_q != '0;

  always_comb begin
    order_take  = order_pop && order_out_valid;
    order_store = order_push && (order_pop ? second_valid_q && order_out_valid :
                                             head_valid_q && second_valid_q);
  end

  opw_fifo #(
      .T    (order_seq_t),
      .Depth(OrderDepth - 2)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (start_i || stop_i),
      .in_data_i  (order_in),
      .in_valid_i (order_store),
      .in_ready_o (order_ready),
      .out_data_o (order_out),
      .out_valid_o(order_out_valid),
      .out_ready_i(order_take),
      .count_o    ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q   <= 1'b0;
      second_valid_q <= 1'b0;
      head_limit_q   <= '0;
      second_limit_q <= '0;
    end else if (start_i || stop_i) begin
      head_valid_q   <= 1'b0;
      second_valid_q <= 1'b0;
    end else begin
      logic h_valid;
      logic s_valid;
      order_seq_t h_limit;
      order_seq_t s_limit;
      h_valid = head_valid_q;
      s_valid = second_valid_q;
      h_limit = head_limit_q;
      s_limit = second_limit_q;
      if (order_pop) begin
        h_valid = s_valid;
        h_limit = s_limit;
        s_valid = order_out_valid;
        s_limit = order_out;
      end
      if (order_push) begin
        if (!h_valid) begin
          h_valid = 1'b1;
          h_limit = order_in;
        end else if (!s_valid) begin
          s_valid = 1'b1;
          s_limit = order_in;
        end
      end
      head_valid_q   <= h_valid;
      second_valid_q <= s_valid;
      head_limit_q   <= h_limit;
      second_limit_q <= s_limit;
    end
  end

  // A limit that appears with a push lies past every lane of the loaded and
  // the next group, so only the two held limits are compared
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_seq_q <= '0;
      next_seq_q <= '0;
      valid_q    <= '0;
      late_q     <= '0;
    end else if (start_i || stop_i) begin
      load_seq_q <= '0;
      next_seq_q <= '0;
      valid_q    <= '0;
      late_q     <= '0;
    end else begin
      order_seq_t base;
      order_seq_t limit;
      logic [Lanes-1:0] lanes;
      logic limit_valid;
      base = load ? next_seq_q : load_seq_q;
      lanes = load ? emit_valid : valid_q;
      limit_valid = order_pop ? second_valid_q : head_valid_q;
      limit = order_pop ? second_limit_q : head_limit_q;
      for (int l = 0; l < Lanes; l++) begin
        order_seq_t distance;
        distance = base + order_seq_t'(l) - limit;
        late_q[l] <= defer && limit_valid && lanes[l] && !distance[OrderSeqWidth-1];
      end
      if (load) begin
        load_seq_q <= next_seq_q;
        next_seq_q <= next_seq_q + order_seq_t'($countones(emit_valid));
        valid_q    <= emit_valid;
      end
    end
  end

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
    mark_push = right && !stop_i && (pick_count != '0 || walk_emit);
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

  assign quiet_o     = items_q == '0 && !walk_busy_i && !walk_active_q && !mark_pos_valid &&
      !request_valid && !result_valid && !order_valid;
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
      long_q && walk_take |-> pick_count == '0);

  command_copies_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      items_q != '0 |-> right_q == (join_type_i == JoinRight) && long_q == long_i);

  deferred_excludes_picks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) defer_emit |-> pick_count == '0);

  request_room_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      items_q[chain_lane*LaneItems+ChainItem] && defer |-> request_room);

  order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_store |-> order_ready);

  result_room_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_push |-> 32'(result_count) < ResultDepth);

  late_needs_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_any |-> order_valid);

  load_keeps_limits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load && order_pop));

  walk_ends_without_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      defer && walk_finish |-> !walk_match_valid_i);

  mark_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mark_push |-> mark_push_ready);

  one_take_per_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_count != '0 |-> $countones(
      take_slot_o[0]
  ) + 32'(take_fallback_o[0]) == 1);
`endif

endmodule
