// =============================================================================
// opw_merge_fetch_group.sv : Leaf runs, code rings and emitters of four leaves
// =============================================================================

module opw_merge_fetch_group
  import opw_pkg::*;
  import opw_merge_pkg::*;
#(
    // Every unit module takes the configuration, whether or not it reads a field
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t    Cfg   = OpwDefaultCfg,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned First = 0  // tree leaf of local leaf 0
) (
    input  logic                                    clk_i,
    input  logic                                    rst_sync_ni,
    input  logic                                    flush_next_i,
    input  logic                                    from_memory_i,
    input  logic                                    long_keys_i,
    input  slot_lanes_t                             slot_lanes_i,
    input  logic                                    draining_i,
    // leaf runs
    input  leaf_run_t                               run_i,
    input  leaf_t                                   run_leaf_i,
    input  logic                                    run_accept_i,
    output logic        [FetchGroupLeaves-1:0]      nxt_valid_o,
    output logic        [FetchGroupLeaves-1:0]      null_done_o,
    output logic        [FetchGroupLeaves-1:0]      run_half_o,
    // pick
    input  logic        [FetchGroupLeaves-1:0]      pool_avail_i,
    output logic        [FetchGroupLeaves-1:0]      eligible_o,
    output fetch_plan_t [FetchGroupLeaves-1:0]      plan_o,
    input  logic                                    pick_valid_i,
    input  leaf_t                                   pick_leaf_i,
    input  logic        [FetchGroupLeaves-1:0][1:0] release_i,
    // lines back from the scratchpad
    input  logic                                    line_valid_i,
    input  leaf_t                                   line_leaf_i,
    input  code_entry_t                             line_entry_i,
    input  line_codes_t                             line_codes_i,
    // code RAM
    output logic        [FetchGroupLeaves-1:0]      code_to_ram_o,
    output code_slot_t  [FetchGroupLeaves-1:0]      write_slot_o,
    output logic        [FetchGroupLeaves-1:0]      fill_want_o,
    output code_slot_t  [FetchGroupLeaves-1:0]      fill_slot_o,
    input  logic        [FetchGroupLeaves-1:0]      fill_back_i,
    input  line_codes_t                             fill_data_i,
    // leaf elements into the tree
    output burst_t      [FetchGroupLeaves-1:0]      elem_o,
    output logic        [FetchGroupLeaves-1:0]      elem_valid_o,
    input  logic        [FetchGroupLeaves-1:0]      elem_ready_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  logic flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flush_i <= 1'b0;
    else flush_i <= flush_next_i;
  end

  localparam int unsigned CodeCountWidth = $clog2(CodeDepth + 1);
  localparam int unsigned FrontDepth = 3;  // codes held in flops, from the head on
  localparam int unsigned FrontCountWidth = $clog2(FrontDepth + 1);
  localparam int unsigned UsedWidth = $clog2(StoreLines + 1);

  // Next line of a leaf run, worked out ahead of the pick
  typedef struct packed {
    logic [LanesPerBeat-1:0] start_mask;
    logic [LanesPerBeat-1:0] last_mask;
    logic                    run_end;
    logic                    spill;
    logic [2:0]              count;
    logic [2:0]              phase;
  } line_plan_t;

  // The plans take the slot size from a register, because it would otherwise
  // start a path through the lane masks from port to port. It is fixed for a
  // whole pass.
  slot_lanes_t slot_lanes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) slot_lanes_q <= slot_lanes_t'(1);
    else slot_lanes_q <= slot_lanes_i;
  end

  for (genvar l = 0; l < FetchGroupLeaves; l++) begin : g_leaf
    localparam leaf_t Leaf = leaf_t'(First + l);

    // =========================================================================
    // Run state
    // =========================================================================

    logic                              cur_valid_q;
    leaf_run_t                         cur_run_q;
    logic                              cur_first_q;
    logic        [                2:0] cur_phase_q;
    logic                              cur_half_q;
    logic                              nxt_valid_q;
    leaf_run_t                         nxt_run_q;
    logic                              nxt_half_q;
    logic                              load_half_q;
    logic        [      UsedWidth-1:0] used_lines_q;
    store_line_t                       write_line_q;
    logic        [ CodeCountWidth-1:0] inflight_q;

    line_plan_t                        plan;
    logic                              took;
    logic                              accept;
    logic                              line_push;
    logic                              null_push;
    logic                              cur_done;

    // =========================================================================
    // Code ring and front
    // =========================================================================

    logic        [   LanesPerBeat-1:0] sent_q;
    logic        [   LanesPerBeat-1:0] remaining;
    logic        [                1:0] lane;
    logic                              single;
    logic                              whole;
    code_entry_t                       code_in;
    line_codes_t                       codes_in;
    code_entry_t                       head;
    logic                              head_valid;
    code_entry_t [      CodeDepth-1:0] entry_q;
    code_slot_t                        read_q;
    code_slot_t                        write_q;
    code_slot_t                        next_read;
    logic        [ CodeCountWidth-1:0] count_q;
    logic                              code_push;
    logic                              code_pop;
    line_codes_t [     FrontDepth-1:0] front_q;
    logic        [FrontCountWidth-1:0] front_count_q;
    logic                              fill_back;
    logic        [FrontCountWidth-1:0] front_after_pop;
    logic        [FrontCountWidth-1:0] front_after_fill;
    logic                              push_front;

    // =========================================================================
    // Line plan
    // =========================================================================

    // The lane offsets within a line are at most three and a record takes one
    // to five lanes, so the remainders below are formed for that range alone,
    // which keeps the chained subtractions of small_mod off the plan outputs
    always_comb begin
      logic [2:0] first;
      logic [2:0] room;
      logic [2:0] count;
      logic [3:0] offset;
      logic [3:0] step;
      logic [2:0] ahead;
      logic [2:0] rest;
      rest = '0;
      first = cur_first_q ? {1'b0, cur_run_q.first_lane} : 3'd0;
      room = 3'd4 - first;
      count = (cur_run_q.lanes < RunWidth'(room)) ? cur_run_q.lanes[2:0] : room;
      ahead = count - cur_phase_q;
      plan = '0;
      plan.count = count;
      for (int j = 0; j < LanesPerBeat; j++) begin
        offset = 4'(j) - {1'b0, first};
        step   = offset - {1'b0, cur_phase_q};
        if (4'(j) >= {1'b0, first} && 4'(j) < {1'b0, first} + {1'b0, count} &&
            offset >= {1'b0, cur_phase_q}) begin
          if (step == 4'd0 || slot_lanes_q == slot_lanes_t'(1) || step == {1'b0, slot_lanes_q}) begin
            plan.start_mask[j] = 1'b1;
            plan.last_mask[j]  = cur_run_q.lanes == RunWidth'(offset) + RunWidth'(slot_lanes_q);
          end
        end
      end
      plan.run_end = (cur_run_q.lanes == RunWidth'(count));
      for (int j = 0; j < LanesPerBeat; j++) begin
        if (plan.start_mask[j]) plan.spill = (j + 32'(slot_lanes_q) > LanesPerBeat);
      end
      if (cur_phase_q >= count) begin
        plan.phase = cur_phase_q - count;
      end else begin
        if (slot_lanes_q == slot_lanes_t'(1)) rest = 3'd0;
        else if (slot_lanes_q == slot_lanes_t'(2)) rest = {2'b00, ahead[0]};
        else if (ahead >= slot_lanes_q) rest = ahead - slot_lanes_q;
        else rest = ahead;
        plan.phase = (rest == 3'd0) ? 3'd0 : slot_lanes_q - rest;
      end
    end

    always_comb begin
      plan_o[l]            = '0;
      plan_o[l].line       = cur_run_q.line;
      plan_o[l].store_line = write_line_q;
      plan_o[l].start_mask = plan.start_mask;
      plan_o[l].last_mask  = plan.last_mask;
      plan_o[l].spill      = plan.spill;
      plan_o[l].run_end    = plan.run_end;
      plan_o[l].half       = cur_half_q;
      plan_o[l].run_first  = cur_first_q;
    end

    assign eligible_o[l] = cur_valid_q && (cur_run_q.lanes != '0) &&
        (used_lines_q < UsedWidth'(StoreLines)) &&
        (32'(inflight_q) + 32'(count_q) < CodeDepth) &&
        (!from_memory_i || pool_avail_i[l]) && !draining_i;

    // An empty run only closes its set, without a read
    assign null_push = cur_valid_q && (cur_run_q.lanes == '0) && (inflight_q == '0) &&
        (32'(count_q) < CodeDepth) && !draining_i;

    assign took = pick_valid_i && pick_leaf_i == Leaf;
    assign accept = run_accept_i && run_leaf_i == Leaf;
    assign line_push = line_valid_i && line_leaf_i == Leaf;
    assign cur_done = (took && plan.run_end) || null_push;

    assign nxt_valid_o[l] = nxt_valid_q;
    assign null_done_o[l] = null_push;
    assign run_half_o[l] = cur_half_q;

    // =========================================================================
    // Run registers
    // =========================================================================

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cur_valid_q  <= 1'b0;
        nxt_valid_q  <= 1'b0;
        load_half_q  <= 1'b0;
        used_lines_q <= '0;
        write_line_q <= '0;
        inflight_q   <= '0;
        cur_first_q  <= 1'b0;
        cur_phase_q  <= '0;
        cur_half_q   <= 1'b0;
      end else if (flush_i) begin
        cur_valid_q  <= 1'b0;
        nxt_valid_q  <= 1'b0;
        load_half_q  <= 1'b0;
        used_lines_q <= '0;
        write_line_q <= '0;
        inflight_q   <= '0;
      end else begin
        // Run advance
        if (took) begin
          cur_first_q <= 1'b0;
          cur_phase_q <= plan.phase;
        end
        if (cur_done || !cur_valid_q) begin
          if (nxt_valid_q) begin
            cur_valid_q <= 1'b1;
            cur_first_q <= 1'b1;
            cur_phase_q <= '0;
            cur_half_q  <= nxt_half_q;
            nxt_valid_q <= accept;
          end else begin
            cur_valid_q <= accept;
            cur_first_q <= 1'b1;
            cur_phase_q <= '0;
            cur_half_q  <= load_half_q;
          end
        end else if (accept) begin
          nxt_valid_q <= 1'b1;
        end
        if (accept) load_half_q <= !load_half_q;

        // Storage and read credit
        used_lines_q <= used_lines_q + UsedWidth'(took) - UsedWidth'(release_i[l]);
        if (took) write_line_q <= write_line_q + store_line_t'(1);
        inflight_q <= inflight_q + CodeCountWidth'(took) - CodeCountWidth'(line_push);
      end
    end

    // Run contents: the line pointer and lane count move with each pick
    always_ff @(posedge clk_i) begin
      if (cur_done || !cur_valid_q) begin
        if (nxt_valid_q) begin
          cur_run_q <= nxt_run_q;
          if (accept) begin
            nxt_run_q  <= run_i;
            nxt_half_q <= load_half_q;
          end
        end else if (accept) begin
          cur_run_q <= run_i;
        end
      end else begin
        if (took) begin
          cur_run_q.line  <= cur_run_q.line + spm_line_t'(1);
          cur_run_q.lanes <= cur_run_q.lanes - RunWidth'(plan.count);
        end
        if (accept) begin
          nxt_run_q  <= run_i;
          nxt_half_q <= load_half_q;
        end
      end
    end

    // =========================================================================
    // Code entries
    // =========================================================================

    always_comb begin
      code_in  = line_entry_i;
      codes_in = line_codes_i;
      if (null_push) begin
        code_in         = '0;
        code_in.set_end = 1'b1;
        codes_in        = '0;
      end
    end

    assign code_push = null_push || line_push;

    // Entry ring. The read credit reserves an entry for every line in flight.
    assign next_read = (read_q == code_slot_t'(CodeDepth - 1)) ? '0 : read_q + code_slot_t'(1);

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
        if (code_push) begin
          write_q <= (write_q == code_slot_t'(CodeDepth - 1)) ? '0 : write_q + code_slot_t'(1);
        end
        if (code_pop) read_q <= next_read;
        count_q <= count_q + CodeCountWidth'(code_push) - CodeCountWidth'(code_pop);
      end
    end

    always_ff @(posedge clk_i) begin
      if (code_push) entry_q[write_q] <= code_in;
    end

    // Front of the ring: the codes of the first front_count_q entries. The
    // line read back from the RAM always belongs to the entry right behind
    // them, and a pushed entry joins the front directly when every entry
    // ahead of it is there. An end-only entry never writes the RAM, because
    // its codes are never used.
    assign fill_back = fill_back_i[l];
    assign front_after_pop = front_count_q - FrontCountWidth'(code_pop);
    assign front_after_fill = front_after_pop + FrontCountWidth'(fill_back);
    assign push_front = code_push && (32'(count_q) - 32'(code_pop) == 32'(front_after_fill)) &&
        (32'(front_after_fill) < FrontDepth);
    assign code_to_ram_o[l] = code_push && !push_front && !null_push;
    assign write_slot_o[l] = write_q;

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
        if (code_pop && k + 1 < int'(FrontDepth)) front_q[k] <= front_q[k+1];
        if (fill_back && 32'(front_after_pop) == 32'(k)) front_q[k] <= fill_data_i;
        if (push_front && 32'(front_after_fill) == 32'(k)) front_q[k] <= codes_in;
      end
    end

    // A fill is asked for from registered counts, so it never waits on the
    // tree. It names the entry behind the front and the line coming back.
    assign fill_want_o[l] = (32'(front_count_q) + 32'(fill_back) < FrontDepth) &&
        (32'(count_q) > 32'(front_count_q) + 32'(fill_back));
    assign fill_slot_o[l] = read_q + code_slot_t'(front_count_q) + code_slot_t'(fill_back);

    // =========================================================================
    // Emitter
    // =========================================================================

    assign head = entry_q[read_q];
    assign head_valid = (count_q != '0) && (front_count_q != '0);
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
      elem_o[l].leaf     = Leaf;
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
      elem_valid_o[l] = head_valid && ((remaining != '0) || head.set_end) &&
          !(single && remaining != '0 && head.spill &&
            (count_q < CodeCountWidth'(2) || front_count_q < FrontCountWidth'(2)));
    end

    // Pop after the last record, or after the end marker of the set
    always_comb begin
      code_pop = 1'b0;
      if (head_valid) begin
        if (remaining == '0) begin
          code_pop = !head.set_end || (elem_valid_o[l] && elem_ready_i[l]);
        end else begin
          code_pop = elem_valid_o[l] && elem_ready_i[l] && whole && !head.set_end;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sent_q <= '0;
      end else if (flush_i || code_pop) begin
        sent_q <= '0;
      end else if (elem_valid_o[l] && elem_ready_i[l] && remaining != '0) begin
        if (long_keys_i) begin
          sent_q[lane] <= 1'b1;
        end else begin
          sent_q <= sent_q | remaining;
        end
      end
    end

    // =========================================================================
    // Assertions
    // =========================================================================

`ifndef SYNTHESIS
    front_in_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(front_count_q) <= 32'(count_q));

    code_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        code_push |-> 32'(count_q) < CodeDepth || code_pop);

    line_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni) line_push |-> inflight_q != '0);

    null_without_line :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(null_push && line_push));

    release_in_use :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        UsedWidth'(release_i[l]) <= used_lines_q);

    slot_fixed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cur_valid_q && !flush_i |-> slot_lanes_i == slot_lanes_q);

    storage_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) used_lines_q <= UsedWidth'(StoreLines));

    // Line plan against the general remainder
    logic [LanesPerBeat-1:0] check_start;
    logic [LanesPerBeat-1:0] check_last;
    logic [             2:0] check_phase;

    always_comb begin
      logic [2:0] first;
      logic [3:0] offset;
      first       = cur_first_q ? {1'b0, cur_run_q.first_lane} : 3'd0;
      check_start = '0;
      check_last  = '0;
      for (int j = 0; j < LanesPerBeat; j++) begin
        offset = 4'(j) - {1'b0, first};
        if (4'(j) >= {1'b0, first} && 4'(j) < {1'b0, first} + {1'b0, plan.count} &&
            offset >= {1'b0, cur_phase_q} &&
            small_mod(offset - {1'b0, cur_phase_q}, slot_lanes_q) == 3'd0) begin
          check_start[j] = 1'b1;
          check_last[j]  = (cur_run_q.lanes - RunWidth'(offset)) == RunWidth'(slot_lanes_q);
        end
      end
      check_phase = cur_phase_q - plan.count;
      if (cur_phase_q < plan.count) begin
        check_phase = small_mod({1'b0, plan.count - cur_phase_q}, slot_lanes_q);
        check_phase = (check_phase == 3'd0) ? 3'd0 : slot_lanes_q - check_phase;
      end
    end

    phase_below_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cur_valid_q |-> cur_phase_q < 3'(slot_lanes_q));

    plan_remainders :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cur_valid_q |-> plan.start_mask == check_start && plan.last_mask == check_last &&
        plan.phase == check_phase);
`endif
  end

endmodule
