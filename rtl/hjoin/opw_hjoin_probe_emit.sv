// =============================================================================
// opw_hjoin_probe_emit.sv : In-order probe emission with chain walk
// =============================================================================

module opw_hjoin_probe_emit
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
(
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic                                                    start_i,
    input  job_id_t                                                 job_i,
    input  pasid_t                                                  pasid_i,
    input  addr_t                                                   chain_base_i,
    input  spm_line_t                                               area_base_i,
    input  logic           [    SpmLineWidth:0]                     area_lines_i,
    input  spm_line_t                                               bitmap_base_i,
    input  join_type_e                                              join_type_i,
    input  logic                                                    long_i,
    input  spm_line_t                                               tuple_base_i,
    input  logic           [               2:0]                     slot_lanes_i,
    input  logic                                                    kill_i,
    input  logic                                                    stop_i,
    input  logic                                                    eop_i,
    input  logic                                                    mark_flush_i,
    // window head of short keys
    input  probe_group_t                                            head_i,
    input  spm_rsp_t       [    ProbePorts-1:0]                     rsp_head_i,
    input  logic           [         Lanes-1:0][2*SlotsPerLine-1:0] lane_match_i,
    input  link_t          [    ProbePorts-1:0]                     port_link_i,
    input  logic           [         Lanes-1:0][               1:0] lane_walk_i,
    input  logic                                                    head_ready_i,
    input  logic                                                    head_ecc_i,
    // confirm head of long keys
    // The compare flags of the confirm head stay behind in the compare stage
    /* verilator lint_off UNUSEDSIGNAL */
    input  probe_confirm_t                                          confirm_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                    complete_i,
    input  logic           [2*SlotsPerLine-1:0]                     equal_i,
    input  logic           [2*SlotsPerLine-1:0][              63:0] equal_row_i,
    input  logic           [             511:0]                     walk_key_i,
    output logic                                                    load_o,
    output logic                                                    load_ecc_o,
    output logic                                                    quiet_o,
    output logic                                                    mark_idle_o,
    output logic                                                    ecc_error_o,
    output logic                                                    mem_error_o,
    output logic                                                    bad_o,
    output logic                                                    idle_o,
    output logic                                                    out_free_o,
    output slot_beat_t                                              stream_o,
    output logic                                                    stream_valid_o,
    input  logic                                                    stream_ready_i,
    // chain walk and match-bit reads on the shared last port
    output spm_line_t                                               walk_line_o,
    output logic                                                    walk_valid_o,
    input  logic                                                    walk_ready_i,
    input  logic                                                    walk_rsp_valid_i,
    output spm_line_t                                               mark_line_o,
    output logic                                                    mark_valid_o,
    input  logic                                                    mark_ready_i,
    input  logic                                                    mark_rsp_valid_i,
    // The corrected-error flag of the shared port is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  spm_rsp_t                                                side_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output spm_req_t                                                spm_wr_req_o,
    output logic                                                    spm_wr_req_valid_o,
    input  logic                                                    spm_wr_req_ready_i,
    // chain compares of long keys on ports 2 and 3
    output spm_req_t       [               1:0]                     spm_rd_req_o,
    output logic           [               1:0]                     spm_rd_req_valid_o,
    input  logic           [               1:0]                     spm_rd_req_ready_i,
    input  spm_rsp_t       [               1:0]                     spm_rd_rsp_i,
    input  logic           [               1:0]                     spm_rd_rsp_valid_i,
    output rd_bulk_req_t                                            chain_rd_req_o,
    output logic                                                    chain_rd_req_valid_o,
    input  logic                                                    chain_rd_req_ready_i,
    input  line_t                                                   chain_rd_data_i,
    input  logic                                                    chain_rd_error_i,
    input  logic                                                    chain_rd_rsp_valid_i,
    output logic                                                    chain_rd_rsp_ready_o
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

  // ===========================================================================
  // Chain compares of long keys
  // ===========================================================================

  // Chain walk compares run on a second compare unit of their own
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

  assign wverify_valid = long_i && walk_active_q && walk_match_valid && !stop_i;

  opw_hjoin_verify u_walk_verify (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_i             (job_i),
      .base_i            (tuple_base_i),
      .slot_lanes_i      (slot_lanes_i),
      .key_i             (walk_key_i),
      .index_i           (tuple_t'(walk_row)),
      .valid_i           (wverify_valid),
      .ready_o           (wverify_ready),
      .equal_o           (wverify_equal),
      .row_o             (wverify_row),
      .bad_o             (wverify_bad),
      .out_valid_o       (wverify_out_valid),
      .out_ready_i       (wverify_take),
      .idle_o            (wverify_idle),
      .spm_rd_req_o      (spm_rd_req_o),
      .spm_rd_req_valid_o(spm_rd_req_valid_o),
      .spm_rd_req_ready_i(spm_rd_req_ready_i),
      .spm_rd_rsp_i      (spm_rd_rsp_i),
      .spm_rd_rsp_valid_i(spm_rd_rsp_valid_i & {2{long_i}})
  );

  // Chain matches: the position of each one waits for its compare
  assign walk_take_long  = walk_match_valid && (stop_i || wverify_ready);
  assign walk_equal_take = walk_active_q && wverify_out_valid && wverify_equal && !stop_i;

  opw_fifo #(
      .T    (logic [PosWidth-1:0]),
      .Depth(8)
  ) u_walk_pos (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (start_i),
      .in_data_i  (walk_pos),
      .in_valid_i (long_i && walk_match_valid && walk_take_long && !stop_i),
      .in_ready_o (),
      .out_data_o (walk_check_pos),
      .out_valid_o(walk_check_valid),
      .out_ready_i(wverify_take),
      .count_o    ()
  );

  always_comb begin
    wverify_take = wverify_out_valid;
    if (wverify_equal && !stop_i && emit_pairs && !emit_free) wverify_take = 1'b0;
  end

  assign walk_finish = long_i ? walk_active_q && (walk_done || walk_end_q) && !walk_busy &&
      wverify_idle && !wverify_out_valid : walk_done;
  assign bad_o = long_i && wverify_take && wverify_bad;
  assign idle_o = wverify_idle;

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
  probe_group_t emit_group;
  /* verilator lint_on UNUSEDSIGNAL */
  link_t [Ports-1:0] emit_link;
  logic [Lanes-1:0][1:0] emit_walk;
  logic [Ports-1:0][SlotsPerLine-1:0][63:0] emit_row;
  logic emit_ready;
  logic emit_ecc;
  logic [Lanes-1:0][2*SlotsPerLine-1:0] load_match;

  always_comb begin
    emit_group = head_i;
    emit_link  = port_link_i;
    emit_walk  = lane_walk_i;
    emit_ready = head_ready_i;
    emit_ecc   = head_ecc_i;
    load_match = lane_match_i;
    for (int p = 0; p < Ports; p++) begin
      for (int s = 0; s < SlotsPerLine; s++)
      emit_row[p][s] = get_slot(rsp_head_i[p].rdata, s) [127:64];
    end
    if (long_i) begin
      emit_group        = '0;
      emit_group.valid  = Lanes'(confirm_i.valid);
      emit_group.need   = Lanes'(confirm_i.need);
      emit_group.rec[0] = confirm_i.rec;
      for (int p = 0; p < Ports; p++) emit_group.src[p] = PortWidth'(p);
      emit_group.line[0] = confirm_i.line[0];
      emit_group.line[1] = confirm_i.line[1];
      emit_link          = '0;
      emit_link[0]       = confirm_i.link[0];
      emit_link[1]       = confirm_i.link[1];
      emit_walk          = '0;
      emit_walk[0]       = confirm_i.walk;
      emit_ready         = complete_i;
      emit_ecc           = confirm_i.ecc;
      load_match         = '0;
      load_match[0]      = equal_i;
      emit_row           = '0;
      for (int s = 0; s < 2 * SlotsPerLine; s++) begin
        emit_row[s/SlotsPerLine][s%SlotsPerLine] = equal_row_i[s];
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

  // ===========================================================================
  // Chain walk
  // ===========================================================================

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

  assign walk_start = chain_first && !walk_active_q && !walk_busy && !stop_i;
  // Short keys take every match of a chain line at once, except in a right
  // outer join, whose match bits are set one a cycle
  assign walk_take = long_i ? walk_take_long :
      right && walk_match_valid && (stop_i || !emit_pairs || emit_free);
  assign walk_take_all = !long_i && !right && walk_match_valid &&
      (stop_i || !emit_pairs || emit_free);
  assign walk_emit_all = walk_take_all && emit_pairs && !stop_i;
  assign walk_emit = long_i ? walk_equal_take && wverify_take && emit_pairs :
      walk_take && emit_pairs && !stop_i;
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
      .mem_error_o         (mem_error_o),
      .row_o               (walk_row),
      .pos_o               (walk_pos),
      .match_valid_o       (walk_match_valid),
      .match_take_i        (walk_take),
      .matches_o           (walk_matches),
      .rows_o              (walk_rows),
      .take_all_i          (walk_take_all),
      .spm_line_o          (walk_line_o),
      .spm_valid_o         (walk_valid_o),
      .spm_ready_i         (walk_ready_i),
      .spm_data_i          (side_rsp_i.rdata),
      .spm_bad_i           (side_rsp_i.uncorrectable),
      .spm_rsp_valid_i     (walk_rsp_valid_i),
      .chain_rd_req_o      (chain_rd_req_o),
      .chain_rd_req_valid_o(chain_rd_req_valid_o),
      .chain_rd_req_ready_i(chain_rd_req_ready_i),
      .chain_rd_data_i     (chain_rd_data_i),
      .chain_rd_error_i    (chain_rd_error_i),
      .chain_rd_rsp_valid_i(chain_rd_rsp_valid_i),
      .chain_rd_rsp_ready_o(chain_rd_rsp_ready_o)
  );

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

  assign load       = emit_ready && items_done && !walk_active_q && !walk_busy;
  assign load_o     = load;
  assign load_ecc_o = load && emit_ecc;

  // ===========================================================================
  // Items and output beat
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
      if (stop_i) next_items = '0;
      items_q <= next_items;

      if (eop_i && out_free) out_valid_q <= 1'b1;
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
      end else if (eop_i) begin
        out_q.eop <= 1'b1;
      end
    end
  end

  assign stream_o       = out_q;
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

  assign quiet_o     = items_q == '0 && !walk_busy && !walk_active_q && !mark_pos_valid;
  assign ecc_error_o = walk_ecc || mark_ecc;

  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  items_done_matches_picks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) items_done == (items_left == '0));

  stream_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stream_valid_o && !stream_ready_i |=> stream_valid_o && $stable(
      stream_o
  ));

  walk_position_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      long_i && walk_active_q && wverify_take |-> walk_check_valid);

  walker_excludes_picks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_take || walk_take_all |-> pick_count == '0);

  mark_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mark_push |-> mark_push_ready);
`endif

endmodule
