// =============================================================================
// opw_hjoin_build_slot.sv : Build slot choice and chain placement
// =============================================================================

module opw_hjoin_build_slot
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_sync_ni,
    input  logic                                 start_i,
    // Only the overflow area and the memory chain limit are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hj_layout_t                           layout_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 stop_i,
    input  hj_build_pend_t                       pend_i,
    input  spm_rsp_t       [                1:0] rsp_i,
    input  logic                                 head_valid_i,
    output logic                                 head_pop_o,
    input  logic           [$clog2(BuildWriteDepth+1)-1:0] write_count_i,
    output hj_build_write_t                      write_o,
    output logic                                 write_push_o,
    output logic                                 ecc_error_o,
    output logic                                 overflow_o,
    output logic                                 busy_o,
    output logic                                 flush_left_o,
    output ptr_t                                 flush_line_o,
    output line_t                                flush_data_o,
    input  logic                                 flush_go_i,
    output ptr_t                                 memory_used_o,
    output logic           [       SpmLineWidth:0] overflow_used_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned Window = BuildWindow;
  localparam int unsigned WindowWidth = BuildWindowWidth;
  localparam int unsigned CacheLines = 4;
  localparam int unsigned CacheWidth = $clog2(CacheLines);

  // Slot use of a bucket line: data slots, and a link in slot 3
  typedef struct packed {
    logic                    link;
    logic [SlotsPerLine-1:0] data;
  } usage_t;

  localparam int unsigned TableWidth = $bits(usage_t) + LineWidth;

  function automatic line_t put_slot(line_t line, int unsigned s, slot_t slot);
    line_t result;
    result = line;
    result[s*SlotWidth+:SlotWidth] = slot;
    return result;
  endfunction

  function automatic usage_t line_usage(line_t line);
    usage_t usage;
    for (int s = 0; s < SlotsPerLine; s++) usage.data[s] = slot_is_data(get_slot(line, s));
    usage.link = slot_is_link(get_slot(line, 3));
    return usage;
  endfunction

  function automatic logic [2:0] occupancy(usage_t usage);
    logic [2:0] count;
    count = 3'd0;
    for (int s = 0; s < SlotsPerLine; s++) begin
      if (usage.data[s]) count = count + 3'd1;
    end
    if (usage.link) count = 3'd4;
    return count;
  endfunction

  // ===========================================================================
  // Stage registers
  // ===========================================================================

  // Lookup: the insert and its two responses, with the table entry found
  logic b_valid_q;
  slot_t b_tuple_q;
  spm_line_t [1:0] b_line_q;
  logic [WindowWidth-1:0] b_seq_q;
  spm_rsp_t [1:0] b_rsp_q;
  logic [1:0] b_table_hit_q;

  // Placement: the chosen bucket with a data slot already filled
  logic c_valid_q;
  slot_t c_tuple_q;
  logic [WindowWidth-1:0] c_seq_q;
  spm_line_t c_line_q;
  line_t c_bucket_q;
  usage_t c_usage_q;  // after this insert
  logic c_placed_q;
  logic c_from_place_q;  // bucket taken from the insert ahead in placement
  logic c_ecc_q;

  // Bucket line of the last insert that left placement
  logic last_valid_q;
  spm_line_t last_line_q;
  line_t last_data_q;
  usage_t last_usage_q;

  logic a_move;
  logic b_move;
  logic c_fire;

  assign c_fire = c_valid_q && 32'(write_count_i) < BuildWriteDepth;
  assign b_move = b_valid_q && (!c_valid_q || c_fire);
  assign a_move = head_valid_i && (!b_valid_q || b_move);
  assign head_pop_o = a_move;
  assign busy_o = b_valid_q || c_valid_q;

  // ===========================================================================
  // Lines in flight
  // ===========================================================================

  // The table keeps the bucket line of each of the last Window inserts in two
  // RAM copies, one a candidate. An insert whose read was issued before such a
  // write was accepted takes the line from the table instead of the scratchpad
  // data, so two inserts never fill the same slot. A new entry clears every
  // older entry of its line, so at most one entry matches and no priority pick
  // is needed. The inserts still in lookup and placement are not yet in the
  // table and are forwarded from their stage registers.
  logic [Window-1:0] table_valid_q;
  spm_line_t [Window-1:0] table_line_q;
  logic [1:0][Window-1:0] table_match;
  logic [1:0][WindowWidth-1:0] table_index;
  logic [1:0][TableWidth-1:0] table_rdata;
  logic table_write;
  line_t table_wdata;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      spm_line_t line;
      line = k == 0 ? pend_i.line1 : pend_i.line2;
      table_index[k] = '0;
      for (int e = 0; e < Window; e++) begin
        logic [WindowWidth-1:0] age;
        age = pend_i.seq - WindowWidth'(e);
        table_match[k][e] = table_valid_q[e] && table_line_q[e] == line && age != '0 &&
            age <= pend_i.window && !(b_valid_q && b_seq_q == WindowWidth'(e)) &&
            !(c_valid_q && c_seq_q == WindowWidth'(e));
        if (table_match[k][e]) table_index[k] = table_index[k] | WindowWidth'(e);
      end
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_table
    opw_ram_1r1w #(
        .Depth(Window),
        .Width(TableWidth)
    ) u_table (
        .clk_i  (clk_i),
        .we_i   (table_write),
        .waddr_i(c_seq_q),
        .wdata_i({c_usage_q, table_wdata}),
        .re_i   (a_move),
        .raddr_i(table_index[k]),
        .rdata_o(table_rdata[k])
    );
  end

  // ===========================================================================
  // Slot choice
  // ===========================================================================

  logic b_ecc;
  logic b_second;
  logic b_placed;
  logic b_from_place;
  line_t b_bucket;
  usage_t b_usage;
  spm_line_t b_line;

  always_comb begin
    line_t [1:0] data;
    usage_t [1:0] usage;
    logic [1:0] from_place;
    logic [1:0][2:0] occ;
    line_t bucket;
    usage_t chosen;
    logic placed;

    b_ecc = 1'b0;
    for (int k = 0; k < 2; k++) begin
      from_place[k] = c_valid_q && c_line_q == b_line_q[k];
      if (from_place[k]) begin
        data[k]  = c_bucket_q;
        usage[k] = c_usage_q;
      end else if (last_valid_q && last_line_q == b_line_q[k]) begin
        data[k]  = last_data_q;
        usage[k] = last_usage_q;
      end else if (b_table_hit_q[k]) begin
        data[k]  = table_rdata[k][LineWidth-1:0];
        usage[k] = usage_t'(table_rdata[k][TableWidth-1:LineWidth]);
      end else begin
        data[k]  = b_rsp_q[k].rdata;
        usage[k] = line_usage(b_rsp_q[k].rdata);
        b_ecc    = b_ecc || b_rsp_q[k].uncorrectable;
      end
      occ[k] = occupancy(usage[k]);
    end

    b_second = occ[1] < occ[0];
    bucket = b_second ? data[1] : data[0];
    chosen = b_second ? usage[1] : usage[0];
    b_line = b_second ? b_line_q[1] : b_line_q[0];
    b_from_place = b_second ? from_place[1] : from_place[0];

    // A full bucket goes to placement unchanged, which puts its link in slot 3
    b_bucket = bucket;
    b_usage = '{link: 1'b1, data: chosen.data & 4'b0111};
    b_placed = (b_second ? occ[1] : occ[0]) < 3'd4;
    placed = 1'b0;
    if (b_placed) begin
      b_usage = chosen;
      for (int s = 0; s < SlotsPerLine; s++) begin
        if (!placed && !chosen.data[s]) begin
          b_bucket = put_slot(bucket, s, b_tuple_q);
          b_usage.data[s] = 1'b1;
          placed = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Chain placement
  // ===========================================================================

  logic [CacheLines-1:0] cache_valid_q;
  logic [CacheLines-1:0] cache_dirty_q;  // memory line newer than its copy in memory
  logic [CacheLines-1:0][ChainSlots-1:0] cache_used_q;
  link_t [CacheLines-1:0] cache_link_q;
  line_t [CacheLines-1:0] cache_data_q;
  logic [CacheWidth-1:0] cache_next_q;
  logic [SpmLineWidth:0] overflow_used_q;
  ptr_t memory_used_q;

  logic overflow;
  hj_build_write_t write_new;
  logic take_overflow;
  logic take_memory;
  logic allocate;
  logic cache_hit;
  logic [CacheWidth-1:0] cache_index;
  logic cache_put;
  logic cache_dirty;
  logic evict;
  link_t cache_link_new;
  line_t cache_data_new;
  logic [ChainSlots-1:0] cache_used_new;

  always_comb begin
    line_t bucket;
    link_t head;
    link_t fresh;
    logic placed;
    logic [15:0] new_tag;
    logic chained;
    logic [ChainSlots-1:0] used;

    // A full bucket from the insert ahead gets its link from that insert
    bucket = c_from_place_q && !c_placed_q ? last_data_q : c_bucket_q;
    new_tag = 16'(1) << key_tag(c_tuple_q[63:0]);
    head = slot_link(get_slot(bucket, 3));

    // Chain line for a full bucket
    take_overflow = overflow_used_q < layout_i.overflow_lines;
    take_memory = !take_overflow && memory_used_q < layout_i.memory_lines;
    fresh = '{
        link: 1'b1,
        memory: !take_overflow,
        reserved: '0,
        keys: '0,
        line:
        take_overflow
        ?
        ptr_t'(layout_i.overflow_base) + ptr_t'(overflow_used_q)
        :
        memory_used_q
    };

    // A bucket without a link has no chain line to look up
    chained = slot_is_link(get_slot(bucket, 3));
    cache_hit = 1'b0;
    cache_index = cache_next_q;
    for (int c = 0; c < CacheLines; c++) begin
      if (chained && cache_valid_q[c] && cache_link_q[c].memory == head.memory &&
          cache_link_q[c].line == head.line) begin
        cache_hit   = 1'b1;
        cache_index = c[CacheWidth-1:0];
      end
    end

    write_new = '0;
    allocate  = 1'b0;
    overflow  = 1'b0;
    placed    = 1'b0;
    used      = 3'b001;
    if (c_placed_q) begin
      write_new.has_bucket  = 1'b1;
      write_new.bucket_line = c_line_q;
      write_new.bucket_data = c_bucket_q;
    end else if (!chained) begin
      overflow = !take_overflow && !take_memory;
      write_new.has_bucket = 1'b1;
      write_new.bucket_line = c_line_q;
      allocate = 1'b1;
      fresh.keys = 16'(1) << key_tag(get_slot(bucket, 3) [63:0]) | new_tag;
      write_new.bucket_data = put_slot(bucket, 3, link_slot(fresh));
      write_new.has_chain = 1'b1;
      write_new.chain_link = fresh;
      write_new.chain_data = put_slot(put_slot(EmptyLine, 0, get_slot(bucket, 3)), 1, c_tuple_q);
      used = 3'b011;
    end else begin
      if (cache_hit) begin
        used = cache_used_q[cache_index];
        for (int s = 0; s < ChainSlots; s++) begin
          if (!placed && !cache_used_q[cache_index][s]) begin
            write_new.chain_data = put_slot(cache_data_q[cache_index], s, c_tuple_q);
            used[s] = 1'b1;
            placed = 1'b1;
          end
        end
      end
      write_new.has_chain = 1'b1;
      if (placed) begin
        write_new.chain_link = head;
        // A new tag in the chain is recorded in the bucket link too
        if ((head.keys & new_tag) == '0) begin
          write_new.has_bucket = 1'b1;
          write_new.bucket_line = c_line_q;
          write_new.bucket_data = put_slot(
            bucket,
            3,
            link_slot(
              '{
                  link: 1'b1,
                  memory: head.memory,
                  reserved: '0,
                  keys: head.keys | new_tag,
                  line: head.line
              })
          );
        end
      end else begin
        allocate = 1'b1;
        fresh.keys = head.keys | new_tag;
        overflow = !take_overflow && !take_memory;
        write_new.has_bucket = 1'b1;
        write_new.bucket_line = c_line_q;
        write_new.bucket_data = put_slot(bucket, 3, link_slot(fresh));
        write_new.chain_link = fresh;
        write_new.chain_data = put_slot(put_slot(EmptyLine, 0, c_tuple_q), 3, link_slot(head));
        used = 3'b001;
      end
    end

    // The table takes the bucket line whether or not it is written again
    table_wdata = write_new.has_bucket ? write_new.bucket_data : bucket;

    // A memory chain line is written once it is full or leaves the cache,
    // because a write for every tuple costs a burst each. Scratchpad chain
    // lines are written at every change.
    cache_put      = write_new.has_chain;
    cache_link_new = write_new.chain_link;
    cache_data_new = write_new.chain_data;
    cache_used_new = used;
    cache_dirty    = 1'b0;
    if (write_new.has_chain && write_new.chain_link.memory && !(&used)) begin
      write_new.has_chain = 1'b0;
      cache_dirty = 1'b1;
    end

    // An evicted line takes the chain write of the entry. A dirty line exists
    // only once the overflow area is used up, so the new line is in memory
    // too and has just been held back.
    evict = cache_put && !cache_hit && cache_valid_q[cache_next_q] && cache_dirty_q[cache_next_q];
    if (evict) begin
      write_new.has_chain  = 1'b1;
      write_new.chain_link = cache_link_q[cache_next_q];
      write_new.chain_data = cache_data_q[cache_next_q];
    end
  end

  assign write_push_o = c_fire && !stop_i && !c_ecc_q && !overflow;
  assign write_o      = write_new;
  assign ecc_error_o  = c_fire && c_ecc_q;
  assign overflow_o   = c_fire && overflow;
  assign table_write  = write_push_o;

  logic cache_store;
  logic [CacheWidth-1:0] cache_slot;

  assign cache_store = write_push_o && cache_put;
  assign cache_slot  = cache_hit ? cache_index : cache_next_q;

  // Dirty memory lines still in the cache at the end of the build
  logic [CacheLines-1:0] flush_left;
  logic [CacheWidth-1:0] flush_index;

  assign flush_left = cache_valid_q & cache_dirty_q;

  always_comb begin
    flush_index = '0;
    for (int c = CacheLines - 1; c >= 0; c--) begin
      if (flush_left[c]) flush_index = c[CacheWidth-1:0];
    end
  end

  assign flush_left_o    = flush_left != '0;
  assign flush_line_o    = cache_link_q[flush_index].line;
  assign flush_data_o    = cache_data_q[flush_index];
  assign memory_used_o   = memory_used_q;
  assign overflow_used_o = overflow_used_q;

  // ===========================================================================
  // State
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q     <= 1'b0;
      c_valid_q     <= 1'b0;
      last_valid_q  <= 1'b0;
      table_valid_q <= '0;
    end else if (start_i) begin
      b_valid_q     <= 1'b0;
      c_valid_q     <= 1'b0;
      last_valid_q  <= 1'b0;
      table_valid_q <= '0;
    end else begin
      if (a_move) b_valid_q <= 1'b1;
      else if (b_move) b_valid_q <= 1'b0;
      if (b_move) c_valid_q <= 1'b1;
      else if (c_fire) c_valid_q <= 1'b0;
      if (c_fire) begin
        last_valid_q <= write_push_o;
        for (int e = 0; e < Window; e++) begin
          if (write_push_o && table_line_q[e] == c_line_q) table_valid_q[e] <= 1'b0;
        end
        table_valid_q[c_seq_q] <= write_push_o;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_move) begin
      b_tuple_q     <= {pend_i.rec.row_id, pend_i.rec.key};
      b_line_q      <= {pend_i.line2, pend_i.line1};
      b_seq_q       <= pend_i.seq;
      b_rsp_q       <= rsp_i;
      b_table_hit_q <= {|table_match[1], |table_match[0]};
    end
    if (b_move) begin
      c_tuple_q      <= b_tuple_q;
      c_seq_q        <= b_seq_q;
      c_line_q       <= b_line;
      c_bucket_q     <= b_bucket;
      c_usage_q      <= b_usage;
      c_placed_q     <= b_placed;
      c_from_place_q <= b_from_place;
      c_ecc_q        <= b_ecc;
    end
    if (c_fire) begin
      last_line_q          <= c_line_q;
      last_data_q          <= table_wdata;
      last_usage_q         <= c_usage_q;
      table_line_q[c_seq_q] <= c_line_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_valid_q   <= '0;
      cache_dirty_q   <= '0;
      cache_next_q    <= '0;
      overflow_used_q <= '0;
      memory_used_q   <= '0;
    end else if (start_i) begin
      cache_valid_q   <= '0;
      cache_dirty_q   <= '0;
      cache_next_q    <= '0;
      overflow_used_q <= '0;
      memory_used_q   <= '0;
    end else if (flush_go_i) begin
      cache_dirty_q[flush_index] <= 1'b0;
    end else begin
      if (cache_store) begin
        cache_valid_q[cache_slot] <= 1'b1;
        cache_dirty_q[cache_slot] <= cache_dirty;
        if (!cache_hit) cache_next_q <= cache_next_q + 1'b1;
      end
      if (write_push_o && allocate) begin
        if (take_overflow) overflow_used_q <= overflow_used_q + 1'b1;
        else memory_used_q <= memory_used_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cache_store) begin
      cache_link_q[cache_slot] <= cache_link_new;
      cache_data_q[cache_slot] <= cache_data_new;
      cache_used_q[cache_slot] <= cache_used_new;
    end
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  one_table_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_i |-> $onehot0(table_match[0]) && $onehot0(table_match[1]));

  placed_somewhere :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_push_o |-> write_new.has_bucket || write_new.has_chain || cache_put);

  linked_line_from_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c_valid_q && c_from_place_q && !c_placed_q |->
      last_data_q[ChainSlots*SlotWidth-1:0] == c_bucket_q[ChainSlots*SlotWidth-1:0]);

  usage_matches_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c_valid_q && c_placed_q |-> line_usage(c_bucket_q) == c_usage_q);

  cache_usage_matches_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cache_hit && c_valid_q |-> cache_used_q[cache_index] ==
      line_usage(cache_data_q[cache_index]).data[ChainSlots-1:0]);

  dirty_only_in_memory :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cache_store && cache_dirty |-> cache_link_new.memory);

  eviction_beside_held_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_push_o && evict |-> cache_dirty && write_new.chain_link.memory);

  dirty_line_replaced_by_itself :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cache_store && !evict && cache_valid_q[cache_slot] && cache_dirty_q[cache_slot] |->
      cache_link_q[cache_slot].line == cache_link_new.line &&
      cache_link_q[cache_slot].memory == cache_link_new.memory);

  flush_when_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_go_i |-> !c_valid_q && !b_valid_q);
`endif

endmodule
