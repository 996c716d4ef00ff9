// =============================================================================
// opw_merge_fetch.sv : Leaf line fetch, storage fill and code emission
// =============================================================================

module opw_merge_fetch
  import opw_pkg::*;
  import opw_merge_pkg::*;
#(
    // Every unit module takes the configuration, whether or not it reads a field
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t Cfg = OpwDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                flush_i,
    input  logic                                from_memory_i,
    input  logic                                long_keys_i,
    input  slot_lanes_t                         slot_lanes_i,
    input  job_id_t                             job_i,
    // leaf runs, one a leaf and set
    input  leaf_run_t                           run_i,
    input  leaf_t                               run_leaf_i,
    input  logic                                run_valid_i,
    output logic                                run_ready_o,
    output logic        [      Leaves-1:0]      run_done_o,
    output logic        [      Leaves-1:0]      run_done_half_o,
    // staging pool lines
    input  logic        [      Leaves-1:0]      pool_avail_i,
    input  spm_line_t   [      Leaves-1:0]      pool_line_i,
    output logic                                pool_pop_o,
    output leaf_t                               pool_pop_leaf_o,
    // scratchpad read port
    output spm_req_t                            spm_req_o,
    output logic                                spm_req_valid_o,
    input  logic                                spm_req_ready_i,
    input  spm_rsp_t                            spm_rsp_i,
    input  logic                                spm_rsp_valid_i,
    // leaf storage
    output logic                                store_we_o,
    output leaf_t                               store_leaf_o,
    output store_line_t                         store_line_o,
    output beat_t                               store_data_o,
    input  logic        [      Leaves-1:0][1:0] release_i,
    output logic        [LanesPerBeat-1:0]      store_start_mask_o,
    output logic                                store_spill_o,
    output logic                                store_run_first_o,
    input  code_t       [LanesPerBeat-1:0]      line_codes_i,
    // leaf elements into the tree
    output burst_t      [      Leaves-1:0]      elem_o,
    output logic        [      Leaves-1:0]      elem_valid_o,
    input  logic        [      Leaves-1:0]      elem_ready_i,
    output logic                                busy_o
);

  // Covers the scratchpad read for one leaf at a line a cycle. A power of two,
  // because code RAM slots wrap with the ring pointers.
  localparam int unsigned CodeDepth = 8;
  localparam int unsigned CodeCountWidth = $clog2(CodeDepth + 1);
  localparam int unsigned CodePtrWidth = $clog2(CodeDepth);
  localparam int unsigned FrontDepth = 3;  // codes held in flops, from the head on
  localparam int unsigned FrontCountWidth = $clog2(FrontDepth + 1);
  localparam int unsigned UsedWidth = $clog2(StoreLines + 1);
  localparam int unsigned TagDepth = 16;

  typedef code_t [LanesPerBeat-1:0] line_codes_t;

  typedef struct packed {
    logic [LanesPerBeat-1:0] start_mask;
    logic [LanesPerBeat-1:0] last_mask;
    store_line_t             line;
    logic                    spill;
    logic                    set_end;
  } code_entry_t;

  typedef struct packed {
    leaf_t                   leaf;
    store_line_t             line;
    logic [LanesPerBeat-1:0] start_mask;
    logic [LanesPerBeat-1:0] last_mask;
    logic                    spill;
    logic                    set_end;
    logic                    half;
    logic                    run_first;
  } tag_t;

  // Next line of a leaf run, worked out ahead of the pick
  typedef struct packed {
    logic [LanesPerBeat-1:0] start_mask;
    logic [LanesPerBeat-1:0] last_mask;
    logic                    run_end;
    logic                    spill;
    logic [2:0]              count;
    logic [2:0]              phase;
  } line_plan_t;

  // ===========================================================================
  // Per-leaf run state
  // ===========================================================================

  logic        [            Leaves-1:0]                     cur_valid_q;
  leaf_run_t   [            Leaves-1:0]                     cur_run_q;
  logic        [            Leaves-1:0]                     cur_first_q;
  logic        [            Leaves-1:0][               2:0] cur_phase_q;
  logic        [            Leaves-1:0]                     cur_half_q;
  logic        [            Leaves-1:0]                     nxt_valid_q;
  leaf_run_t   [            Leaves-1:0]                     nxt_run_q;
  logic        [            Leaves-1:0]                     nxt_half_q;
  logic        [            Leaves-1:0]                     load_half_q;
  logic        [            Leaves-1:0][     UsedWidth-1:0] used_lines_q;
  store_line_t [            Leaves-1:0]                     write_line_q;
  logic        [            Leaves-1:0][CodeCountWidth-1:0] inflight_q;

  logic        [            Leaves-1:0][CodeCountWidth-1:0] code_count;
  logic        [            Leaves-1:0]                     code_push;
  code_entry_t [            Leaves-1:0]                     code_in;
  code_entry_t [            Leaves-1:0]                     code_head;
  logic        [            Leaves-1:0]                     code_head_valid;
  line_codes_t [            Leaves-1:0]                     codes_in;
  logic        [            Leaves-1:0]                     code_pop;

  line_plan_t  [            Leaves-1:0]                     plan;
  logic        [            Leaves-1:0]                     eligible;
  logic        [            Leaves-1:0]                     null_push;
  logic        [            Leaves-1:0]                     cur_done;

  logic                                                     draining_q;
  logic                                                     load_req;
  logic                                                     pick_valid;
  leaf_t                                                    pick_leaf;
  leaf_t                                                    last_pick_q;

  logic                                                     tag_push;
  logic                                                     tag_ready;
  tag_t                                                     tag_in;
  tag_t                                                     tag_head;
  logic                                                     tag_head_valid;
  logic                                                     rsp_take;
  logic        [$clog2(TagDepth+1)-1:0]                     tag_count;

  spm_req_t                                                 req_q;
  logic                                                     req_valid_q;
  logic                                                     s1_valid_q;
  tag_t                                                     s1_tag_q;
  logic                                                     s2_valid_q;
  tag_t                                                     s2_tag_q;
  logic                                                     direct_push;

  // ===========================================================================
  // Line plans
  // ===========================================================================

  for (genvar l = 0; l < Leaves; l++) begin : g_plan
    always_comb begin
      logic [2:0] first;
      logic [2:0] room;
      logic [2:0] count;
      logic [3:0] offset;
      logic [2:0] rest;
      rest = '0;
      first = cur_first_q[l] ? {1'b0, cur_run_q[l].first_lane} : 3'd0;
      room = 3'd4 - first;
      count = (cur_run_q[l].lanes < RunWidth'(room)) ? cur_run_q[l].lanes[2:0] : room;
      plan[l] = '0;
      plan[l].count = count;
      for (int j = 0; j < LanesPerBeat; j++) begin
        offset = 4'(j) - {1'b0, first};
        if (4'(j) >= {1'b0, first} && 4'(j) < {1'b0, first} + {1'b0, count} &&
            offset >= {1'b0, cur_phase_q[l]}) begin
          if (small_mod(offset - {1'b0, cur_phase_q[l]}, slot_lanes_i) == 3'd0) begin
            plan[l].start_mask[j] = 1'b1;
            plan[l].last_mask[j]  = (cur_run_q[l].lanes - RunWidth'(offset)) ==
                RunWidth'(slot_lanes_i);
          end
        end
      end
      plan[l].run_end = (cur_run_q[l].lanes == RunWidth'(count));
      for (int j = 0; j < LanesPerBeat; j++) begin
        if (plan[l].start_mask[j]) plan[l].spill = (j + 32'(slot_lanes_i) > LanesPerBeat);
      end
      if (cur_phase_q[l] >= count) begin
        plan[l].phase = cur_phase_q[l] - count;
      end else begin
        rest = small_mod({1'b0, count - cur_phase_q[l]}, slot_lanes_i);
        plan[l].phase = (rest == 3'd0) ? 3'd0 : slot_lanes_i - rest;
      end
    end

    assign eligible[l] = cur_valid_q[l] && (cur_run_q[l].lanes != '0) &&
        (used_lines_q[l] < UsedWidth'(StoreLines)) &&
        (32'(inflight_q[l]) + 32'(code_count[l]) < CodeDepth) &&
        (!from_memory_i || pool_avail_i[l]) && !draining_q;

    // An empty run only closes its set, without a read
    assign null_push[l] = cur_valid_q[l] && (cur_run_q[l].lanes == '0) &&
        (inflight_q[l] == '0) && (32'(code_count[l]) < CodeDepth) && !draining_q;
  end

  // ===========================================================================
  // Pick and request register
  // ===========================================================================

  assign load_req = !req_valid_q || spm_req_ready_i;

  always_comb begin
    pick_valid = 1'b0;
    pick_leaf  = '0;
    for (int k = Leaves; k >= 1; k--) begin
      leaf_t candidate;
      candidate = last_pick_q + leaf_t'(k);
      if (eligible[candidate]) begin
        pick_valid = 1'b1;
        pick_leaf  = candidate;
      end
    end
    pick_valid = pick_valid && load_req && tag_ready && (32'(tag_count) < TagDepth - 1);
  end

  assign pool_pop_o      = pick_valid && from_memory_i;
  assign pool_pop_leaf_o = pick_leaf;

  always_comb begin
    tag_in            = '0;
    tag_in.leaf       = pick_leaf;
    tag_in.line       = write_line_q[pick_leaf];
    tag_in.start_mask = plan[pick_leaf].start_mask;
    tag_in.last_mask  = plan[pick_leaf].last_mask;
    tag_in.spill      = plan[pick_leaf].spill;
    tag_in.set_end    = plan[pick_leaf].run_end;
    tag_in.half       = cur_half_q[pick_leaf];
    tag_in.run_first  = cur_first_q[pick_leaf];
  end

  assign tag_push = pick_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      last_pick_q <= leaf_t'(Leaves - 1);
    end else if (load_req) begin
      req_valid_q <= pick_valid;
      if (pick_valid) last_pick_q <= pick_leaf;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_req && pick_valid) begin
      req_q.write <= 1'b0;
      req_q.line  <= from_memory_i ? pool_line_i[pick_leaf] : cur_run_q[pick_leaf].line;
      req_q.wdata <= '0;
      req_q.job   <= job_i;
    end
  end

  assign spm_req_o       = req_q;
  assign spm_req_valid_o = req_valid_q;

  // ===========================================================================
  // Leaf run registers
  // ===========================================================================

  assign run_ready_o     = !nxt_valid_q[run_leaf_i] && !draining_q;

  always_comb begin
    for (int l = 0; l < Leaves; l++) begin
      cur_done[l] = (pick_valid && pick_leaf == leaf_t'(l) && plan[l].run_end) || null_push[l];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q  <= '0;
      nxt_valid_q  <= '0;
      load_half_q  <= '0;
      used_lines_q <= '0;
      write_line_q <= '0;
      inflight_q   <= '0;
      cur_first_q  <= '0;
      cur_phase_q  <= '0;
      cur_half_q   <= '0;
    end else if (flush_i) begin
      cur_valid_q  <= '0;
      nxt_valid_q  <= '0;
      load_half_q  <= '0;
      used_lines_q <= '0;
      write_line_q <= '0;
      inflight_q   <= '0;
    end else begin
      for (int l = 0; l < Leaves; l++) begin
        logic accept;
        logic took;
        logic [CodeCountWidth-1:0] inflight;
        accept = run_valid_i && run_ready_o && run_leaf_i == leaf_t'(l);
        took   = pick_valid && pick_leaf == leaf_t'(l);

        // Run advance
        if (took) begin
          cur_first_q[l] <= 1'b0;
          cur_phase_q[l] <= plan[l].phase;
        end
        if (cur_done[l] || !cur_valid_q[l]) begin
          if (nxt_valid_q[l]) begin
            cur_valid_q[l] <= 1'b1;
            cur_first_q[l] <= 1'b1;
            cur_phase_q[l] <= '0;
            cur_half_q[l]  <= nxt_half_q[l];
            nxt_valid_q[l] <= accept;
          end else begin
            cur_valid_q[l] <= accept;
            cur_first_q[l] <= 1'b1;
            cur_phase_q[l] <= '0;
            cur_half_q[l]  <= load_half_q[l];
          end
        end else if (accept) begin
          nxt_valid_q[l] <= 1'b1;
        end
        if (accept) load_half_q[l] <= !load_half_q[l];

        // Storage and read credit
        used_lines_q[l] <= used_lines_q[l] + UsedWidth'(took) - UsedWidth'(release_i[l]);
        if (took) write_line_q[l] <= write_line_q[l] + store_line_t'(1);
        inflight = inflight_q[l];
        if (took) inflight = inflight + CodeCountWidth'(1);
        if (direct_push && tag_head.leaf == leaf_t'(l)) inflight = inflight - CodeCountWidth'(1);
        if (s2_valid_q && s2_tag_q.leaf == leaf_t'(l)) inflight = inflight - CodeCountWidth'(1);
        inflight_q[l] <= inflight;
      end
    end
  end

  // Run contents: the line pointer and lane count move with each pick
  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Leaves; l++) begin
      logic accept;
      accept = run_valid_i && run_ready_o && run_leaf_i == leaf_t'(l);
      if (cur_done[l] || !cur_valid_q[l]) begin
        if (nxt_valid_q[l]) begin
          cur_run_q[l] <= nxt_run_q[l];
          if (accept) begin
            nxt_run_q[l]  <= run_i;
            nxt_half_q[l] <= load_half_q[l];
          end
        end else if (accept) begin
          cur_run_q[l] <= run_i;
        end
      end else begin
        if (pick_valid && pick_leaf == leaf_t'(l)) begin
          cur_run_q[l].line  <= cur_run_q[l].line + spm_line_t'(1);
          cur_run_q[l].lanes <= cur_run_q[l].lanes - RunWidth'(plan[l].count);
        end
        if (accept) begin
          nxt_run_q[l]  <= run_i;
          nxt_half_q[l] <= load_half_q[l];
        end
      end
    end
  end

  // ===========================================================================
  // Read tags and responses
  // ===========================================================================

  // Reads are picked only with room in the tag FIFO, so its ready is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  opw_fifo #(
      .T    (tag_t),
      .Depth(TagDepth)
  ) u_tags (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (tag_in),
      .in_valid_i (tag_push),
      .in_ready_o (tag_ready),
      .out_data_o (tag_head),
      .out_valid_o(tag_head_valid),
      .out_ready_i(spm_rsp_valid_i),
      .count_o    (tag_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign rsp_take = spm_rsp_valid_i;

  // A flush waits for the reads in flight, whose data is then dropped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      draining_q <= 1'b0;
    end else if (flush_i) begin
      draining_q <= 1'b1;
    end else if (draining_q && !req_valid_q && tag_count == '0) begin
      draining_q <= 1'b0;
    end
  end

  assign busy_o = draining_q || req_valid_q || (tag_count != '0) || s1_valid_q || s2_valid_q;

  assign store_we_o = rsp_take && !draining_q;
  assign store_leaf_o = tag_head.leaf;
  assign store_line_o = tag_head.line;
  assign store_data_o = spm_rsp_i.rdata;

  // ===========================================================================
  // Key codes
  // ===========================================================================

  // Short-key codes are the first key bytes and go in with the line. Long-key
  // codes come from the leaf storage two cycles later, and the entry waits.
  assign direct_push = store_we_o && !long_keys_i;
  assign store_start_mask_o = tag_head.start_mask;
  assign store_spill_o = tag_head.spill;
  assign store_run_first_o = tag_head.run_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else if (flush_i) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= store_we_o && long_keys_i;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_we_o && long_keys_i) s1_tag_q <= tag_head;
    if (s1_valid_q) s2_tag_q <= s1_tag_q;
  end

  // Halves and run starts are used when the line arrives
  logic unused_tag;
  assign unused_tag = s2_tag_q.half ^ s2_tag_q.run_first;

  // Scratchpad ECC errors reach the scheduler from opw_spm itself
  logic unused_ecc;
  assign unused_ecc = spm_rsp_i.corrected ^ spm_rsp_i.uncorrectable;

  always_comb begin
    run_done_o      = '0;
    run_done_half_o = '0;
    for (int l = 0; l < Leaves; l++) begin
      run_done_half_o[l] = cur_half_q[l];
      if (null_push[l]) run_done_o[l] = 1'b1;
    end
    if (rsp_take && !draining_q && tag_head.set_end) begin
      run_done_o[tag_head.leaf]      = 1'b1;
      run_done_half_o[tag_head.leaf] = tag_head.half;
    end
  end

  // ===========================================================================
  // Code entries and emitters
  // ===========================================================================

  // Entries past the first few keep their codes in one RAM, read back one
  // line a cycle into the front of the leaf that needs it most

  logic                                                       code_write;
  logic        [LeafWidth+CodePtrWidth-1:0]                   code_waddr;
  line_codes_t                                                code_wdata;
  logic        [                Leaves-1:0]                   code_to_ram;
  logic        [                Leaves-1:0]                   fill_want;
  logic                                                       fill_valid;
  leaf_t                                                      fill_leaf;
  logic        [LeafWidth+CodePtrWidth-1:0]                   fill_addr;
  logic        [                Leaves-1:0]                   fill_back_q;
  leaf_t                                                      last_fill_q;
  line_codes_t                                                fill_data;
  logic        [                Leaves-1:0][CodePtrWidth-1:0] fill_slot;
  logic        [                Leaves-1:0][CodePtrWidth-1:0] write_slot;

  for (genvar l = 0; l < Leaves; l++) begin : g_leaf
    logic        [   LanesPerBeat-1:0] sent_q;
    logic        [   LanesPerBeat-1:0] remaining;
    logic        [                1:0] lane;
    logic                              single;
    logic                              whole;
    code_entry_t                       head;
    code_entry_t [      CodeDepth-1:0] entry_q;
    logic        [   CodePtrWidth-1:0] read_q;
    logic        [   CodePtrWidth-1:0] write_q;
    logic        [   CodePtrWidth-1:0] next_read;
    logic        [ CodeCountWidth-1:0] count_q;
    line_codes_t [     FrontDepth-1:0] front_q;
    logic        [FrontCountWidth-1:0] front_count_q;
    logic                              fill_back;
    logic        [FrontCountWidth-1:0] front_after_pop;
    logic        [FrontCountWidth-1:0] front_after_fill;
    logic                              push_front;

    always_comb begin
      code_in[l]  = '0;
      codes_in[l] = '0;
      if (null_push[l]) begin
        code_in[l].set_end = 1'b1;
      end else if (!long_keys_i) begin
        for (int j = 0; j < LanesPerBeat; j++) begin
          codes_in[l][j] = lane_code(spm_rsp_i.rdata[j*LaneWidth+:LaneWidth]);
        end
        code_in[l].start_mask = tag_head.start_mask;
        code_in[l].last_mask  = tag_head.last_mask;
        code_in[l].line       = tag_head.line;
        code_in[l].spill      = tag_head.spill;
        code_in[l].set_end    = tag_head.set_end;
      end else begin
        codes_in[l]           = line_codes_i;
        code_in[l].start_mask = s2_tag_q.start_mask;
        code_in[l].last_mask  = s2_tag_q.last_mask;
        code_in[l].line       = s2_tag_q.line;
        code_in[l].spill      = s2_tag_q.spill;
        code_in[l].set_end    = s2_tag_q.set_end;
      end
    end

    assign code_push[l] = null_push[l] || (direct_push && tag_head.leaf == leaf_t'(l)) ||
        (s2_valid_q && s2_tag_q.leaf == leaf_t'(l));

    // Entry ring. The read credit reserves an entry for every line in flight.
    assign next_read = (read_q == CodePtrWidth'(CodeDepth - 1)) ? '0 : read_q + CodePtrWidth'(1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q  <= '0;
        write_q <= '0;
        count_q <= '0;
      end else if (flush_i) begin
        read_q  <= '0;
        write_q <= '0;
        count_q <= '0;
      end else begin
        if (code_push[l]) begin
          write_q <= (write_q == CodePtrWidth'(CodeDepth - 1)) ? '0 : write_q + CodePtrWidth'(1);
        end
        if (code_pop[l]) read_q <= next_read;
        count_q <= count_q + CodeCountWidth'(code_push[l]) - CodeCountWidth'(code_pop[l]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (code_push[l]) entry_q[write_q] <= code_in[l];
    end

    // Front of the ring: the codes of the first front_count_q entries. The
    // line read back from the RAM always belongs to the entry right behind
    // them, and a pushed entry joins the front directly when every entry
    // ahead of it is there. An end-only entry never writes the RAM, because
    // its codes are never used.
    assign fill_back = fill_back_q[l];
    assign front_after_pop = front_count_q - FrontCountWidth'(code_pop[l]);
    assign front_after_fill = front_after_pop + FrontCountWidth'(fill_back);
    assign push_front       = code_push[l] &&
        (32'(count_q) - 32'(code_pop[l]) == 32'(front_after_fill)) &&
        (32'(front_after_fill) < FrontDepth);
    assign code_to_ram[l] = code_push[l] && !push_front && !null_push[l];
    assign write_slot[l] = write_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        front_count_q <= '0;
      end else if (flush_i) begin
        front_count_q <= '0;
      end else begin
        front_count_q <= front_after_fill + FrontCountWidth'(push_front);
      end
    end

    always_ff @(posedge clk_i) begin
      for (int k = 0; k < int'(FrontDepth); k++) begin
        if (code_pop[l] && k + 1 < int'(FrontDepth)) front_q[k] <= front_q[k+1];
        if (fill_back && 32'(front_after_pop) == 32'(k)) front_q[k] <= fill_data;
        if (push_front && 32'(front_after_fill) == 32'(k)) front_q[k] <= codes_in[l];
      end
    end

    // A fill is asked for from registered counts, so it never waits on the
    // tree. It names the entry behind the front and the line coming back.
    assign fill_want[l] = (32'(front_count_q) + 32'(fill_back) < FrontDepth) &&
        (32'(count_q) > 32'(front_count_q) + 32'(fill_back));
    assign fill_slot[l] = read_q + CodePtrWidth'(front_count_q) + CodePtrWidth'(fill_back);

    assign code_count[l] = count_q;
    assign code_head[l] = entry_q[read_q];
    assign code_head_valid[l] = (count_q != '0) && (front_count_q != '0);
    assign head = code_head[l];
    assign remaining = head.start_mask & ~sent_q;

    always_comb begin
      lane = 2'd0;
      for (int j = LanesPerBeat - 1; j >= 0; j--) begin
        if (remaining[j]) lane = 2'(j);
      end
      single = (remaining & (remaining - 1'b1)) == '0;
    end

    // Short keys leave a line at a time as one burst, long keys a record at a time
    assign whole = !long_keys_i || single;

    // A record that runs into the next line takes its code from the second
    // entry, and waits until that line is stored and its codes are in front
    always_comb begin
      elem_o[l]          = '0;
      elem_o[l].leaf     = leaf_t'(l);
      elem_o[l].lane     = {head.line, lane};
      elem_o[l].end_mark = (remaining == '0);
      if (long_keys_i) begin
        elem_o[l].code[0] = single && head.spill ? front_q[1][0] : front_q[0][lane];
        elem_o[l].mask[0] = (remaining != '0);
        elem_o[l].last[0] = head.last_mask[lane];
      end else begin
        elem_o[l].code = front_q[0] >> (CodeWidth * 32'(lane));
        elem_o[l].mask = remaining >> lane;
        elem_o[l].last = head.last_mask >> lane;
      end
      elem_valid_o[l]    = code_head_valid[l] && ((remaining != '0) || head.set_end) &&
          !(single && remaining != '0 && head.spill &&
            (code_count[l] < CodeCountWidth'(2) || front_count_q < FrontCountWidth'(2)));
    end

    // Pop after the last record, or after the end marker of the set
    always_comb begin
      code_pop[l] = 1'b0;
      if (code_head_valid[l]) begin
        if (remaining == '0) begin
          code_pop[l] = !head.set_end || (elem_valid_o[l] && elem_ready_i[l]);
        end else begin
          code_pop[l] = elem_valid_o[l] && elem_ready_i[l] && whole && !head.set_end;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sent_q <= '0;
      end else if (flush_i || code_pop[l]) begin
        sent_q <= '0;
      end else if (elem_valid_o[l] && elem_ready_i[l] && remaining != '0) begin
        if (long_keys_i) begin
          sent_q[lane] <= 1'b1;
        end else begin
          sent_q <= sent_q | remaining;
        end
      end
    end
  end


  // ===========================================================================
  // Code RAM
  // ===========================================================================

  // One line of codes arrives a cycle, so at most one leaf writes the RAM
  always_comb begin
    code_write = 1'b0;
    code_waddr = '0;
    code_wdata = '0;
    for (int l = 0; l < Leaves; l++) begin
      if (code_to_ram[l]) begin
        code_write = 1'b1;
        code_waddr = {leaf_t'(l), write_slot[l]};
        code_wdata = codes_in[l];
      end
    end
  end

  // Fills go round the leaves from the one after the last fill
  always_comb begin
    fill_valid = 1'b0;
    fill_leaf  = '0;
    for (int k = Leaves; k >= 1; k--) begin
      leaf_t candidate;
      candidate = last_fill_q + leaf_t'(k);
      if (fill_want[candidate]) begin
        fill_valid = 1'b1;
        fill_leaf  = candidate;
      end
    end
    fill_addr = {fill_leaf, fill_slot[fill_leaf]};
  end

  // The returning fill is kept one-hot, because its decode was on the path
  // from the fill pick back to the RAM read address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_back_q <= '0;
      last_fill_q <= leaf_t'(Leaves - 1);
    end else if (flush_i) begin
      fill_back_q <= '0;
    end else begin
      for (int l = 0; l < Leaves; l++) fill_back_q[l] <= fill_valid && (fill_leaf == leaf_t'(l));
      if (fill_valid) last_fill_q <= fill_leaf;
    end
  end

  opw_ram_1r1w #(
      .Depth(Leaves * CodeDepth),
      .Width(LanesPerBeat * CodeWidth)
  ) u_codes (
      .clk_i  (clk_i),
      .we_i   (code_write),
      .waddr_i(code_waddr),
      .wdata_i(code_wdata),
      .re_i   (fill_valid),
      .raddr_i(fill_addr),
      .rdata_o(fill_data)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  rsp_has_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spm_rsp_valid_i |-> tag_head_valid);

  req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spm_req_valid_o && !spm_req_ready_i |=> spm_req_valid_o && $stable(
      spm_req_o
  ));

  for (genvar l = 0; l < Leaves; l++) begin : g_check
    front_in_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(g_leaf[l].front_count_q) <= 32'(code_count[l]));

    code_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        code_push[l] |-> 32'(code_count[l]) < CodeDepth || code_pop[l]);

    release_in_use :
    assert property (@(posedge clk_i) disable iff (!rst_ni) UsedWidth'(release_i[l]) <= used_lines_q[l]);

    storage_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) used_lines_q[l] <= UsedWidth'(StoreLines));
  end
`endif

endmodule
