// =============================================================================
// opw_hjoin_build.sv : Hash table build by bucket read-modify-write
// =============================================================================

module opw_hjoin_build
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               start_i,
    input  job_id_t            job_i,
    input  pasid_t             pasid_i,
    input  addr_t              chain_base_i,
    input  spm_line_t          area_base_i,
    // The tuple store is written by the top level
    /* verilator lint_off UNUSEDSIGNAL */
    input  hj_layout_t         layout_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               keep_null_i,
    input  logic               no_room_i,             // tuple store beyond the allocation
    input  logic               kill_i,
    input  hj_key_t            in_i,
    input  logic               in_valid_i,
    output logic               in_ready_o,
    input  logic               in_done_i,
    output logic               done_o,
    output status_e            status_o,
    output spm_req_t     [1:0] spm_rd_req_o,
    output logic         [1:0] spm_rd_req_valid_o,
    input  logic         [1:0] spm_rd_req_ready_i,
    input  spm_rsp_t     [1:0] spm_rd_rsp_i,
    input  logic         [1:0] spm_rd_rsp_valid_i,
    output spm_req_t           spm_wr_req_o,
    output logic               spm_wr_req_valid_o,
    input  logic               spm_wr_req_ready_i,
    output wr_ctrl_req_t       chain_wr_req_o,
    output logic               chain_wr_req_valid_o,
    input  logic               chain_wr_req_ready_i,
    // Chain write errors are reported by opw_wr, so only the count is kept
    /* verilator lint_off UNUSEDSIGNAL */
    input  wr_ctrl_rsp_t       chain_wr_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               chain_wr_rsp_valid_i,
    output logic               chain_wr_rsp_ready_o
);

  localparam int unsigned Window = 16;  // inserts between read issue and write
  localparam int unsigned WindowWidth = $clog2(Window);
  localparam int unsigned RspDepth = 8;
  localparam int unsigned CacheLines = 4;
  localparam int unsigned WriteDepth = 3;
  localparam int unsigned OwedWidth = 6;

  /* verilator lint_off PINCONNECTEMPTY */

  typedef struct packed {
    hj_rec_t                rec;
    spm_line_t              line1;
    spm_line_t              line2;
    logic [WindowWidth-1:0] seq;
    logic [WindowWidth-1:0] window;  // inserts still unwritten at read issue
  } pend_t;

  typedef struct packed {
    logic      has_bucket;
    spm_line_t bucket_line;
    line_t     bucket_data;
    logic      has_chain;
    link_t     chain_link;
    line_t     chain_data;
  } write_t;

  typedef enum logic [2:0] {
    PhaseIdle,
    PhaseInit,
    PhaseRun,
    PhaseFlush,
    PhaseMeta
  } phase_e;

  phase_e phase_q;
  logic stop_q;
  status_e status_q;
  seq_t issue_seq_q;
  seq_t done_seq_q;
  logic [SpmLineWidth:0] init_count_q;
  logic [SpmLineWidth:0] bucket_lines;

  assign bucket_lines = (SpmLineWidth + 1)'({layout_i.half_buckets, 1'b0});

  // ===========================================================================
  // Read issue
  // ===========================================================================

  logic [1:0] port_ready;
  logic [1:0] port_idle;
  logic [1:0] rsp_pop;
  spm_rsp_t [1:0] rsp_head;
  logic [1:0] rsp_head_valid;
  logic pend_ready;
  logic issue;
  logic drop;
  spm_line_t [1:0] issue_line;

  assign issue_line[0] = in_i.line1;
  assign issue_line[1] = in_i.line2;

  // Null keys are dropped before they take a sequence number, except for a
  // right outer join, which keeps them so that the unmatched pass emits them.
  assign drop = in_valid_i && (stop_q || (in_i.rec.is_null && !keep_null_i));
  assign issue = in_valid_i && !drop && phase_q == PhaseRun && (&port_ready) && pend_ready &&
      32'(seq_t'(issue_seq_q - done_seq_q)) < Window - 1;
  assign in_ready_o = (phase_q == PhaseRun) && (drop || issue);

  for (genvar p = 0; p < 2; p++) begin : g_port
    opw_hjoin_rdport #(
        .RspDepth(RspDepth)
    ) u_port (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .job_i       (job_i),
        .line_i      (issue_line[p]),
        .push_i      (issue),
        .ready_o     (port_ready[p]),
        .req_o       (spm_rd_req_o[p]),
        .req_valid_o (spm_rd_req_valid_o[p]),
        .req_pop_i   (spm_rd_req_valid_o[p] && spm_rd_req_ready_i[p]),
        .rsp_i       (spm_rd_rsp_i[p]),
        .rsp_push_i  (spm_rd_rsp_valid_i[p]),
        .head_o      (rsp_head[p]),
        .head_valid_o(rsp_head_valid[p]),
        .head_pop_i  (rsp_pop[p]),
        .idle_o      (port_idle[p])
    );
  end

  pend_t pend_head;
  logic  pend_valid;
  logic  pend_pop;

  opw_fifo #(
      .T    (pend_t),
      .Depth(RspDepth)
  ) u_pend (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_data_i(
      '{
          rec: in_i.rec,
          line1: in_i.line1,
          line2: in_i.line2,
          seq: WindowWidth'(issue_seq_q),
          window: WindowWidth'(issue_seq_q - done_seq_q)
      }
      ),
      .in_valid_i(issue),
      .in_ready_o(pend_ready),
      .out_data_o(pend_head),
      .out_valid_o(pend_valid),
      .out_ready_i(pend_pop),
      .count_o()
  );

  // ===========================================================================
  // Lines in flight
  // ===========================================================================

  // Every bucket line written by the last Window inserts is kept here. An
  // insert whose read was issued before such a write was accepted takes the
  // line from this table instead of the scratchpad data, so two inserts never
  // fill the same slot.
  logic [Window-1:0] table_valid_q;
  spm_line_t [Window-1:0] table_line_q;
  line_t [Window-1:0] table_data_q;

  function automatic logic [Window:0] table_find(
      spm_line_t line, logic [WindowWidth-1:0] seq, logic [WindowWidth-1:0] window,
      logic [Window-1:0] valid, spm_line_t [Window-1:0] lines);
    logic [Window:0] hit;
    hit = '0;
    for (int d = Window - 1; d >= 1; d--) begin
      logic [WindowWidth-1:0] e;
      e = seq - WindowWidth'(d);
      if (32'(d) <= 32'(window) && valid[e] && lines[e] == line) begin
        hit = {1'b1, (Window - WindowWidth)'(0), WindowWidth'(e)};
      end
    end
    return hit;
  endfunction

  // ===========================================================================
  // Modify
  // ===========================================================================

  logic [CacheLines-1:0] cache_valid_q;
  logic [CacheLines-1:0] cache_dirty_q;  // memory line newer than its copy in memory
  link_t [CacheLines-1:0] cache_link_q;
  line_t [CacheLines-1:0] cache_data_q;
  logic [$clog2(CacheLines)-1:0] cache_next_q;
  logic [SpmLineWidth:0] overflow_used_q;
  ptr_t memory_used_q;

  logic [1:0] write_count;
  logic modify;
  logic ecc_error;
  logic overflow;
  write_t write_new;
  logic take_overflow;
  logic take_memory;
  logic allocate;
  logic cache_hit;
  logic [$clog2(CacheLines)-1:0] cache_index;
  logic cache_put;
  logic cache_dirty;
  logic evict;
  link_t cache_link_new;
  line_t cache_data_new;

  function automatic logic [2:0] occupancy(line_t line);
    logic [2:0] count;
    count = 3'd0;
    for (int s = 0; s < SlotsPerLine; s++) begin
      if (slot_is_data(get_slot(line, s))) count = count + 3'd1;
    end
    if (slot_is_link(get_slot(line, 3))) count = 3'd4;
    return count;
  endfunction

  function automatic logic chain_full(line_t line);
    logic full;
    full = 1'b1;
    for (int s = 0; s < ChainSlots; s++) begin
      if (!slot_is_data(get_slot(line, s))) full = 1'b0;
    end
    return full;
  endfunction

  function automatic line_t put_slot(line_t line, int unsigned s, slot_t slot);
    line_t result;
    result = line;
    result[s*SlotWidth+:SlotWidth] = slot;
    return result;
  endfunction

  always_comb begin
    logic [Window:0] hit1;
    logic [Window:0] hit2;
    line_t data1;
    line_t data2;
    logic [2:0] occ1;
    logic [2:0] occ2;
    logic second;
    line_t bucket;
    spm_line_t line;
    slot_t tuple;
    link_t head;
    link_t fresh;
    logic placed;
    logic [15:0] new_tag;
    logic chained;
    logic line_open;

    modify = pend_valid && (&rsp_head_valid) && write_count < 2'(WriteDepth);
    hit1 =
        table_find(pend_head.line1, pend_head.seq, pend_head.window, table_valid_q, table_line_q);
    hit2 =
        table_find(pend_head.line2, pend_head.seq, pend_head.window, table_valid_q, table_line_q);
    data1 = hit1[Window] ? table_data_q[hit1[WindowWidth-1:0]] : rsp_head[0].rdata;
    data2 = hit2[Window] ? table_data_q[hit2[WindowWidth-1:0]] : rsp_head[1].rdata;
    ecc_error = (!hit1[Window] && rsp_head[0].uncorrectable) ||
        (!hit2[Window] && rsp_head[1].uncorrectable);

    occ1 = occupancy(data1);
    occ2 = occupancy(data2);
    second = occ2 < occ1;
    bucket = second ? data2 : data1;
    line = second ? pend_head.line2 : pend_head.line1;
    tuple = {pend_head.rec.row_id, pend_head.rec.key};
    new_tag = 16'(1) << key_tag(pend_head.rec.key);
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
        cache_index = c[$clog2(CacheLines)-1:0];
      end
    end

    write_new = '0;
    allocate  = 1'b0;
    overflow  = 1'b0;
    placed    = 1'b0;
    if ((second ? occ2 : occ1) < 3'd4) begin
      for (int s = 0; s < SlotsPerLine; s++) begin
        if (!placed && !slot_is_data(get_slot(bucket, s))) begin
          write_new.bucket_data = put_slot(bucket, s, tuple);
          placed = 1'b1;
        end
      end
      write_new.has_bucket  = 1'b1;
      write_new.bucket_line = line;
    end else if (!slot_is_link(get_slot(bucket, 3))) begin
      overflow = !take_overflow && !take_memory;
      write_new.has_bucket = 1'b1;
      write_new.bucket_line = line;
      allocate = 1'b1;
      fresh.keys = 16'(1) << key_tag(get_slot(bucket, 3) [63:0]) | new_tag;
      write_new.bucket_data = put_slot(bucket, 3, link_slot(fresh));
      write_new.has_chain = 1'b1;
      write_new.chain_link = fresh;
      write_new.chain_data = put_slot(put_slot(EmptyLine, 0, get_slot(bucket, 3)), 1, tuple);
    end else begin
      if (cache_hit) begin
        for (int s = 0; s < ChainSlots; s++) begin
          if (!placed && !slot_is_data(get_slot(cache_data_q[cache_index], s))) begin
            write_new.chain_data = put_slot(cache_data_q[cache_index], s, tuple);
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
          write_new.bucket_line = line;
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
        write_new.bucket_line = line;
        write_new.bucket_data = put_slot(bucket, 3, link_slot(fresh));
        write_new.chain_link = fresh;
        write_new.chain_data = put_slot(put_slot(EmptyLine, 0, tuple), 3, link_slot(head));
      end
    end

    // A memory chain line is written once it is full or leaves the cache,
    // because a write for every tuple costs a burst each. Scratchpad chain
    // lines are written at every change.
    line_open      = !chain_full(write_new.chain_data);
    cache_put      = write_new.has_chain;
    cache_link_new = write_new.chain_link;
    cache_data_new = write_new.chain_data;
    cache_dirty    = 1'b0;
    if (write_new.has_chain && write_new.chain_link.memory && line_open) begin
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

  assign pend_pop   = modify;
  assign rsp_pop[0] = modify;
  assign rsp_pop[1] = modify;

  logic write_push;
  assign write_push = modify && !stop_q && !ecc_error && !overflow;

  logic cache_store;
  logic [$clog2(CacheLines)-1:0] cache_slot;

  assign cache_store = write_push && cache_put;
  assign cache_slot  = cache_hit ? cache_index : cache_next_q;

  // Dirty memory lines still in the cache at the end of the build
  logic [CacheLines-1:0] flush_left;
  logic [$clog2(CacheLines)-1:0] flush_index;
  logic flush_go;

  assign flush_left = cache_valid_q & cache_dirty_q;

  always_comb begin
    flush_index = '0;
    for (int c = CacheLines - 1; c >= 0; c--) begin
      if (flush_left[c]) flush_index = c[$clog2(CacheLines)-1:0];
    end
  end

  assign flush_go = phase_q == PhaseFlush && !stop_q && flush_left != '0 && chain_wr_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_valid_q   <= '0;
      cache_valid_q   <= '0;
      cache_dirty_q   <= '0;
      cache_next_q    <= '0;
      overflow_used_q <= '0;
      memory_used_q   <= '0;
    end else if (start_i) begin
      table_valid_q   <= '0;
      cache_valid_q   <= '0;
      cache_dirty_q   <= '0;
      cache_next_q    <= '0;
      overflow_used_q <= '0;
      memory_used_q   <= '0;
    end else if (phase_q == PhaseFlush) begin
      if (flush_go) cache_dirty_q[flush_index] <= 1'b0;
    end else if (modify) begin
      table_valid_q[pend_head.seq] <= write_push && write_new.has_bucket;
      if (cache_store) begin
        cache_valid_q[cache_slot] <= 1'b1;
        cache_dirty_q[cache_slot] <= cache_dirty;
        if (!cache_hit) cache_next_q <= cache_next_q + 1'b1;
      end
      if (write_push && allocate) begin
        if (take_overflow) overflow_used_q <= overflow_used_q + 1'b1;
        else memory_used_q <= memory_used_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (modify) begin
      table_line_q[pend_head.seq] <= write_new.bucket_line;
      table_data_q[pend_head.seq] <= write_new.bucket_data;
      if (cache_store) begin
        cache_link_q[cache_slot] <= cache_link_new;
        cache_data_q[cache_slot] <= cache_data_new;
      end
    end
  end

  // ===========================================================================
  // Writes
  // ===========================================================================

  write_t write_head;
  logic write_valid;
  logic write_pop;
  logic bucket_sent_q;
  logic [OwedWidth-1:0] owed_q;
  logic bucket_go;
  logic chain_go;

  opw_fifo #(
      .T    (write_t),
      .Depth(WriteDepth)
  ) u_write (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (write_new),
      .in_valid_i (write_push),
      .in_ready_o (),
      .out_data_o (write_head),
      .out_valid_o(write_valid),
      .out_ready_i(write_pop),
      .count_o    (write_count)
  );

  // Bucket line first, then the chain line
  logic init_go;
  logic need_bucket;
  logic need_chain;

  assign need_bucket = write_valid && write_head.has_bucket && !bucket_sent_q;
  assign need_chain  = write_valid && write_head.has_chain;
  assign init_go     = phase_q == PhaseInit;

  always_comb begin
    ptr_t  chain_line;
    line_t chain_data;
    spm_wr_req_valid_o   = 1'b0;
    spm_wr_req_o         = '{write: 1'b1, line: '0, wdata: EmptyLine, job: job_i};
    chain_wr_req_valid_o = 1'b0;
    chain_line           = write_head.chain_link.line;
    chain_data           = write_head.chain_data;
    if (init_go) begin
      spm_wr_req_valid_o = 1'b1;
      spm_wr_req_o.line  = area_base_i + SpmLineWidth'(init_count_q);
      if (init_count_q >= bucket_lines) begin
        spm_wr_req_o.line  = layout_i.bitmap_base + SpmLineWidth'(init_count_q - bucket_lines);
        spm_wr_req_o.wdata = '0;
      end
    end else if (phase_q == PhaseMeta) begin
      spm_wr_req_valid_o = 1'b1;
      spm_wr_req_o.line  = layout_i.meta_line;
      spm_wr_req_o.wdata = LineWidth'({memory_used_q, ptr_t'(overflow_used_q)});
    end else if (phase_q == PhaseFlush) begin
      chain_wr_req_valid_o = !stop_q && flush_left != '0;
      chain_line           = cache_link_q[flush_index].line;
      chain_data           = cache_data_q[flush_index];
    end else if (need_bucket) begin
      spm_wr_req_valid_o = 1'b1;
      spm_wr_req_o.line  = write_head.bucket_line;
      spm_wr_req_o.wdata = write_head.bucket_data;
    end else if (need_chain && !write_head.chain_link.memory) begin
      spm_wr_req_valid_o = 1'b1;
      spm_wr_req_o.line  = SpmLineWidth'(write_head.chain_link.line);
      spm_wr_req_o.wdata = write_head.chain_data;
    end else if (need_chain) begin
      chain_wr_req_valid_o = 1'b1;
    end
    chain_wr_req_o = '{
        addr: chain_base_i + {26'd0, chain_line, 6'd0},
        data: chain_data,
        strb: '1,
        pasid: pasid_i,
        job: job_i,
        job_write: 1'b1,
        tag: '0
    };
  end

  logic write_phase;

  assign write_phase = phase_q == PhaseRun;
  assign bucket_go = write_phase && need_bucket && spm_wr_req_ready_i;
  assign chain_go = write_phase && need_chain && !need_bucket &&
      (write_head.chain_link.memory ? chain_wr_req_ready_i : spm_wr_req_ready_i);
  assign write_pop = write_phase && write_valid && !(need_bucket && !bucket_go) &&
      (!write_head.has_chain || chain_go);
  assign chain_wr_rsp_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bucket_sent_q <= 1'b0;
      owed_q        <= '0;
    end else begin
      if (write_pop) bucket_sent_q <= 1'b0;
      else if (bucket_go) bucket_sent_q <= 1'b1;
      owed_q <= owed_q + OwedWidth'(chain_wr_req_valid_o && chain_wr_req_ready_i) -
          OwedWidth'(chain_wr_rsp_valid_i);
    end
  end

  // ===========================================================================
  // Pass control
  // ===========================================================================

  logic idle_inside;
  assign idle_inside = !pend_valid && !write_valid && owed_q == '0 && (&port_idle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= PhaseIdle;
      stop_q       <= 1'b0;
      status_q     <= StatusOk;
      issue_seq_q  <= '0;
      done_seq_q   <= '0;
      init_count_q <= '0;
      done_o       <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (start_i) begin
        phase_q      <= PhaseInit;
        stop_q       <= no_room_i;
        status_q     <= no_room_i ? StatusScratchOverflow : StatusOk;
        issue_seq_q  <= '0;
        done_seq_q   <= '0;
        init_count_q <= '0;
      end else begin
        if (init_go && spm_wr_req_ready_i) begin
          init_count_q <= init_count_q + 1'b1;
          if (init_count_q + 1'b1 == bucket_lines + layout_i.bitmap_lines || stop_q) begin
            phase_q <= PhaseRun;
          end
        end
        if (issue) issue_seq_q <= issue_seq_q + 1'b1;
        if (write_pop) done_seq_q <= done_seq_q + 1'b1;
        if (modify && !stop_q && ecc_error) begin
          stop_q   <= 1'b1;
          status_q <= StatusEccError;
        end else if (modify && !stop_q && overflow) begin
          stop_q   <= 1'b1;
          status_q <= StatusScratchOverflow;
        end
        if (kill_i && phase_q != PhaseIdle) begin
          stop_q   <= 1'b1;
          status_q <= StatusAborted;
        end
        if (phase_q == PhaseRun && idle_inside &&
            (in_done_i || (stop_q && status_q == StatusAborted))) begin
          if (flush_left != '0 && !stop_q) begin
            phase_q <= PhaseFlush;
          end else if (layout_i.bitmap_lines != '0 && !stop_q) begin
            phase_q <= PhaseMeta;
          end else begin
            phase_q <= PhaseIdle;
            done_o  <= 1'b1;
          end
        end

        // The probe reads chain lines only after their B responses
        if (phase_q == PhaseFlush && (stop_q || flush_left == '0) && owed_q == '0) begin
          if (layout_i.bitmap_lines != '0 && !stop_q) begin
            phase_q <= PhaseMeta;
          end else begin
            phase_q <= PhaseIdle;
            done_o  <= 1'b1;
          end
        end
        if (phase_q == PhaseMeta && spm_wr_req_ready_i) begin
          phase_q <= PhaseIdle;
          done_o  <= 1'b1;
        end
      end
    end
  end

  assign status_o = status_q;

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  write_fifo_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_push |-> write_count < 2'(WriteDepth));

  window_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(seq_t'(issue_seq_q - done_seq_q)) < Window);

  placed_somewhere :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_push |-> write_new.has_bucket || write_new.has_chain || cache_put);

  dirty_only_in_memory :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cache_store && cache_dirty |-> cache_link_new.memory);

  eviction_beside_held_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_push && evict |-> cache_dirty && write_new.chain_link.memory);

  dirty_line_replaced_by_itself :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cache_store && !evict && cache_valid_q[cache_slot] && cache_dirty_q[cache_slot] |->
      cache_link_q[cache_slot].line == cache_link_new.line &&
      cache_link_q[cache_slot].memory == cache_link_new.memory);

  flush_after_input :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase_q == PhaseFlush |-> !pend_valid && !write_valid);

  spm_write_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spm_wr_req_valid_o && !spm_wr_req_ready_i |=> spm_wr_req_valid_o && $stable(
      spm_wr_req_o
  ));

  chain_write_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chain_wr_req_valid_o && !chain_wr_req_ready_i |=> chain_wr_req_valid_o &&
      $stable(
      chain_wr_req_o
  ));

  chain_owed_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(owed_q == '0 && chain_wr_rsp_valid_i));
`endif

endmodule
