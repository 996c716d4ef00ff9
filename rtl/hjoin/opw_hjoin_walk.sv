// =============================================================================
// opw_hjoin_walk.sv : Overflow chain walk for one probe
// =============================================================================

module opw_hjoin_walk
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
(
    input logic clk_i,
    input logic rst_sync_ni,
    input job_id_t job_i,
    input pasid_t pasid_i,
    input addr_t chain_base_i,
    input spm_line_t area_base_i,
    input logic [SpmLineWidth:0] area_lines_i,
    input logic kill_i,
    input logic start_i,
    input logic [63:0] key_i,
    input link_t [1:0] links_i,  // first bucket, then second
    output logic busy_o,
    output logic found_o,  // any match, valid with done_o
    output logic done_o,
    output logic ecc_error_o,
    output logic mem_error_o,
    output ptr_t mem_error_line_o,  // valid with mem_error_o
    // matches of the current line
    output logic [63:0] row_o,
    output logic [PosWidth-1:0] pos_o,
    output logic match_valid_o,
    input logic match_take_i,
    // every match of the current line at once
    output logic [ChainSlots-1:0] matches_o,
    output logic [ChainSlots-1:0][63:0] rows_o,
    input logic take_all_i,
    // scratchpad reads, ordered with the shared lane port
    output spm_line_t spm_line_o,
    output logic spm_valid_o,
    input logic spm_ready_i,
    input line_t spm_data_i,
    input logic spm_bad_i,
    input logic spm_rsp_valid_i,
    // chain lines in memory
    output rd_bulk_req_t chain_rd_req_o,
    output logic chain_rd_req_valid_o,
    input logic chain_rd_req_ready_i,
    input line_t chain_rd_data_i,
    input logic chain_rd_error_i,
    input logic chain_rd_rsp_valid_i,
    output logic chain_rd_rsp_ready_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned BurstLines = MaxBurstBeats;
  localparam int unsigned Bursts = RdChainBursts;  // memory bursts in flight or waiting
  localparam int unsigned Depth = Bursts * BurstLines;  // chain lines in flight or waiting
  localparam int unsigned SpmDepth = 8;  // of them scratchpad lines
  localparam int unsigned RingWidth = $clog2(Depth);
  localparam int unsigned RamDepth = 1 << RingWidth;
  localparam int unsigned CountWidth = $clog2(BurstLines);
  localparam int unsigned RowsWidth = ChainSlots * 64;

  typedef struct packed {
    logic memory;
    ptr_t line;
  } where_t;

  // Chain lines are allocated one after another and each new line links to
  // the previous head. Once a chain has stepped to the line below, the lines
  // further below are requested before their links are known. Lines in
  // memory are guessed from the first one on, a burst at a time and up to
  // Bursts bursts ahead, because a memory line costs a full read latency. A
  // line that turns out not to be the next one of the chain is dropped when
  // it is reached, together with its error flag. The ring sits in a RAM, and
  // the line number of each entry follows from its request.
  typedef struct packed {
    logic [ChainSlots-1:0] match;
    logic                  link;
    where_t                next;
    logic                  bad;
    logic [RowsWidth-1:0]  rows;
  } entry_t;

  typedef struct packed {
    where_t                top;
    logic [CountWidth-1:0] last;  // lines of the request minus one
  } request_t;

  logic active_q;
  logic draining_q;
  logic [63:0] key_q;
  logic found_q;
  where_t expect_q;
  logic expect_valid_q;
  where_t spare_q;
  logic spare_valid_q;
  where_t issue_q;
  logic issue_ok_q;
  logic ahead_q;  // the chain has stepped to the line below
  logic ring_memory_q;  // kind of the lines held in the ring

  // Ring positions carry one bit above the RAM address, so that a position
  // behind the arrival point reads as negative
  logic [RingWidth:0] issue_ptr_q;
  logic [RingWidth:0] arrive_ptr_q;
  logic [CountWidth-1:0] arrive_beat_q;
  logic [RingWidth:0] use_ptr_q;
  logic [CountWidth-1:0] use_beat_q;
  logic [RingWidth:0] held_q;  // reserved and not yet used or dropped
  logic [ChainSlots-1:0] taken_q;

  // ===========================================================================
  // Line requests
  // ===========================================================================

  // A request is held in a register until it is taken, so it stays stable
  // while the walk moves on. A memory request reads the lines from the
  // guess down to the start of its aligned 1 KiB block or to line 0, lowest
  // address first, so it never crosses a 4 KiB boundary. It is issued only
  // when the ring has room for all of its lines, so every chain beat is
  // taken when it arrives.
  logic issue_go;
  logic issued;
  logic kill_now;
  logic req_valid_q;
  where_t req_q;
  logic [CountWidth-1:0] req_last_q;  // lines of the request minus one
  addr_t req_addr_q;
  logic [CountWidth:0] issue_lines;
  logic [RingWidth:0] ring_room;
  logic kind_ok;
  logic request_room;
  logic [CountWidth-1:0] block_line;

  assign ring_room = (RingWidth + 1)'(Depth) - held_q;
  assign block_line = chain_base_i[6+:CountWidth] + issue_q.line[CountWidth-1:0];

  always_comb begin
    issue_lines = (CountWidth + 1)'(1);
    if (issue_q.memory) begin
      issue_lines = (CountWidth + 1)'(block_line) + 1'b1;
      if (issue_q.line < ptr_t'(block_line)) issue_lines = (CountWidth + 1)'(issue_q.line + 1'b1);
    end
  end

  // Scratchpad and memory lines are never in flight together, so each kind
  // arrives in request order
  assign kind_ok = held_q == '0 || ring_memory_q == issue_q.memory;

  assign issued = req_valid_q && (req_q.memory ? chain_rd_req_ready_i : spm_ready_i);
  assign issue_go = active_q && !draining_q && !kill_i && issue_ok_q && expect_valid_q && kind_ok &&
      request_room && (!req_valid_q || issued) &&
      (issue_q.memory ? ring_room >= (RingWidth + 1)'(issue_lines) :
                        32'(held_q) < SpmDepth);
  assign spm_valid_o = req_valid_q && !req_q.memory;
  assign spm_line_o = SpmLineWidth'(req_q.line);
  assign chain_rd_req_valid_o = req_valid_q && req_q.memory;

  // The burst address is formed when the request is loaded, because the chain
  // base would otherwise reach the request port through a 64-bit add
  always_ff @(posedge clk_i) begin
    if (issue_go) begin
      req_addr_q <= chain_base_i +
          {26'd0, issue_q.line - ptr_t'(CountWidth'(issue_lines - 1'b1)), 6'd0};
    end
  end

  assign chain_rd_req_o = '{
          addr: req_addr_q,
          beats: 16'(req_last_q) + 16'd1,
          pasid: pasid_i,
          job: job_i
      };
  assign chain_rd_rsp_ready_o = 1'b1;

  // ===========================================================================
  // Arrivals
  // ===========================================================================

  // Each request leaves its first line and line count in two queues, one
  // for the arrivals and one for the use. The lines of a memory burst arrive
  // lowest address first and fill their entries backwards.
  logic [CountWidth-1:0] burst_last;
  logic burst_valid;
  logic burst_pop;
  logic arrived;
  logic arrived_memory;
  line_t data;
  logic [ChainSlots-1:0] match;
  logic [RingWidth-1:0] arrive_slot;
  logic [RowsWidth-1:0] arrive_rows;
  logic ring_reset;
  request_t issue_request;
  request_t use_request;
  logic use_valid;
  logic use_end;

  // Lines of a walk that was cut short are ignored
  assign arrived_memory = chain_rd_rsp_valid_i && active_q;
  assign arrived = spm_rsp_valid_i && active_q || arrived_memory;
  assign data = arrived_memory ? chain_rd_data_i : spm_data_i;
  assign arrive_slot = arrive_ptr_q[RingWidth-1:0] + RingWidth'(burst_last - arrive_beat_q);
  assign burst_pop = arrived && arrive_beat_q == burst_last;

  assign issue_request = '{top: issue_q, last: CountWidth'(issue_lines - 1'b1)};

  // A request is issued only while the use queue has room, and the arrival
  // queue empties first, so neither count is needed
  /* verilator lint_off PINCONNECTEMPTY */
  opw_fifo #(
      .T    (logic [CountWidth-1:0]),
      .Depth(Bursts)
  ) u_bursts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (ring_reset),
      .in_data_i  (issue_request.last),
      .in_valid_i (issue_go),
      .in_ready_o (),
      .out_data_o (burst_last),
      .out_valid_o(burst_valid),
      .out_ready_i(burst_pop),
      .count_o    ()
  );

  opw_fifo #(
      .T    (request_t),
      .Depth(Bursts)
  ) u_use (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (ring_reset),
      .in_data_i  (issue_request),
      .in_valid_i (issue_go),
      .in_ready_o (request_room),
      .out_data_o (use_request),
      .out_valid_o(use_valid),
      .out_ready_i(use_end),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    for (int s = 0; s < ChainSlots; s++) begin
      match[s] = slot_is_data(get_slot(data, s)) && get_slot(data, s) [63:0] == key_q;
      arrive_rows[64*s+:64] = get_slot(data, s) [127:64];
    end
  end

  // ===========================================================================
  // Use in chain order
  // ===========================================================================

  entry_t head;
  where_t head_where;
  logic [RowsWidth-1:0] head_rows;
  logic head_filled;
  logic [RingWidth:0] use_ahead;
  logic head_arrived;
  logic head_used;
  logic head_drop;
  logic [ChainSlots-1:0] left;
  logic [ChainSlots-1:0] first;
  logic [1:0] first_slot;
  logic step_done;
  logic pop;

  // The head has arrived when its request has, or when the beat of its line
  // has come in the request that is arriving now
  assign use_ahead = use_ptr_q - arrive_ptr_q;
  assign head_arrived = use_ahead[RingWidth] ||
      (burst_valid && use_ahead <= (RingWidth + 1)'(burst_last) &&
       (use_ahead + (RingWidth + 1)'(arrive_beat_q)) > (RingWidth + 1)'(burst_last));
  assign head_where = '{
          memory: use_request.top.memory,
          line: use_request.top.line - ptr_t'(use_beat_q)
      };
  assign head_filled = held_q != '0 && head_arrived;
  always_ff @(posedge clk_i) begin
    if (step_done && head.bad) mem_error_line_o <= head_where.line;
  end

  assign head_used = head_filled && expect_valid_q && !draining_q && head_where == expect_q;
  assign head_drop = head_filled && !head_used;
  assign left = head.bad ? '0 : head.match & ~taken_q;
  assign first = left & ~(left - 1'b1);

  always_comb begin
    first_slot = '0;
    for (int s = ChainSlots - 1; s >= 0; s--) begin
      if (left[s]) first_slot = 2'(s);
    end
  end

  assign match_valid_o = head_used && left != '0;
  assign matches_o = head_used ? left : '0;
  assign rows_o = head_rows;
  assign row_o = head_rows[64*first_slot+:64];
  assign pos_o = head_where.memory ?
      PosWidth'((32'(area_lines_i) + head_where.line) << 2) + PosWidth'(first_slot) :
      PosWidth'((head_where.line - 32'(area_base_i)) << 2) + PosWidth'(first_slot);
  assign step_done = head_used && (left == '0 || take_all_i || (match_take_i && left == first));
  assign pop = step_done || head_drop;
  assign use_end = pop && use_beat_q == use_request.last;

  // Ring entries, read one pop ahead. A read of the entry being written this
  // cycle returns the old word, so the new one is passed around the RAM.
  logic [RingWidth-1:0] use_ptr_next;
  entry_t arrive_entry;
  entry_t ram_entry;
  entry_t bypass_entry_q;
  logic bypass_q;

  assign use_ptr_next = use_ptr_q[RingWidth-1:0] + RingWidth'(pop);
  assign head = bypass_q ? bypass_entry_q : ram_entry;
  assign head_rows = head.rows;

  assign arrive_entry = '{
          match: match,
          link: slot_is_link(get_slot(data, 3)),
          next: '{
              memory: slot_link(get_slot(data, 3)).memory,
              line: slot_link(get_slot(data, 3)).line
          },
          bad: arrived_memory ? chain_rd_error_i : spm_bad_i,
          rows: arrive_rows
      };

  opw_ram_1r1w #(
      .Depth(RamDepth),
      .Width($bits(entry_t))
  ) u_ring (
      .clk_i  (clk_i),
      .we_i   (arrived),
      .waddr_i(arrive_slot),
      .wdata_i(arrive_entry),
      .re_i   (1'b1),
      .raddr_i(use_ptr_next),
      .rdata_o(ram_entry)
  );

  always_ff @(posedge clk_i) begin
    bypass_q <= arrived && arrive_slot == use_ptr_next;
    if (arrived) bypass_entry_q <= arrive_entry;
  end

  // ===========================================================================
  // Walk state
  // ===========================================================================

  // A killed walk stops at once. The read DMA drops the memory lines of a
  // killed job until its last burst is off the port, so they never arrive
  // and the ring is emptied here. Scratchpad lines of a killed walk still
  // arrive and are dropped as usual. A line with an error response ends the
  // walk only when it is used, and the walk then drains like any other.
  assign kill_now   = active_q && kill_i && (ring_memory_q || held_q == '0);
  assign ring_reset = kill_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      draining_q     <= 1'b0;
      req_valid_q    <= 1'b0;
      req_q          <= '0;
      req_last_q     <= '0;
      found_q        <= 1'b0;
      expect_q       <= '0;
      expect_valid_q <= 1'b0;
      spare_q        <= '0;
      spare_valid_q  <= 1'b0;
      issue_q        <= '0;
      issue_ok_q     <= 1'b0;
      ahead_q        <= 1'b0;
      ring_memory_q  <= 1'b0;
      issue_ptr_q    <= '0;
      arrive_ptr_q   <= '0;
      arrive_beat_q  <= '0;
      use_ptr_q      <= '0;
      use_beat_q     <= '0;
      held_q         <= '0;
      taken_q        <= '0;
      done_o         <= 1'b0;
      ecc_error_o    <= 1'b0;
      mem_error_o    <= 1'b0;
    end else begin
      done_o      <= 1'b0;
      ecc_error_o <= 1'b0;
      mem_error_o <= 1'b0;

      if (start_i && !active_q) begin
        found_q <= 1'b0;
        expect_q <= links_i[0].link ?
        '{memory: links_i[0].memory, line: links_i[0].line}
        :
        '{memory: links_i[1].memory, line: links_i[1].line};
        issue_q <= links_i[0].link ?
        '{memory: links_i[0].memory, line: links_i[0].line}
        :
        '{memory: links_i[1].memory, line: links_i[1].line};
        issue_ok_q <= 1'b1;
        ahead_q <= 1'b0;
        spare_q <= '{memory: links_i[1].memory, line: links_i[1].line};
        spare_valid_q <= links_i[0].link && links_i[1].link;
        expect_valid_q <= links_i[0].link || links_i[1].link;
        active_q <= links_i[0].link || links_i[1].link;
        draining_q <= 1'b0;
        done_o <= !(links_i[0].link || links_i[1].link);
      end

      // Request, then guess the lines below for the next request
      if (issued) req_valid_q <= 1'b0;
      if (issue_go) begin
        req_valid_q <= 1'b1;
        req_q <= issue_q;
        req_last_q <= CountWidth'(issue_lines - 1'b1);
        ring_memory_q <= issue_q.memory;
        issue_ptr_q <= issue_ptr_q + (RingWidth + 1)'(issue_lines);
        issue_q.line <= issue_q.line - ptr_t'(issue_lines);
        issue_ok_q   <= issue_q.memory ? issue_q.line >= ptr_t'(issue_lines) : ahead_q;
      end

      if (arrived) begin
        arrive_beat_q <= burst_pop ? '0 : arrive_beat_q + 1'b1;
        if (burst_pop) arrive_ptr_q <= arrive_ptr_q + (RingWidth + 1)'(burst_last) + 1'b1;
      end

      if (match_take_i && !step_done) taken_q <= taken_q | first;

      if (pop) begin
        use_ptr_q  <= use_ptr_q + 1'b1;
        use_beat_q <= use_end ? '0 : use_beat_q + 1'b1;
        taken_q    <= '0;
      end
      held_q <= held_q + (issue_go ? (RingWidth + 1)'(issue_lines) : '0) - (RingWidth + 1)'(pop);

      // A used line names the next one. When that is not the guess the
      // requests restart from it, and the lines guessed meanwhile are dropped.
      if (step_done) begin
        if (head.bad) begin
          expect_valid_q <= 1'b0;
          draining_q     <= 1'b1;
          ecc_error_o    <= !head_where.memory;
          mem_error_o    <= head_where.memory;
        end else if (head.link) begin
          expect_q <= head.next;
          if (head.next.memory != head_where.memory ||
              head.next.line != head_where.line - 1'b1) begin
            issue_q    <= head.next;
            issue_ok_q <= 1'b1;
            ahead_q    <= 1'b0;
          end else if (!head_where.memory) begin
            issue_ok_q <= 1'b1;
            ahead_q    <= 1'b1;
          end
        end else if (spare_valid_q) begin
          expect_q      <= spare_q;
          spare_valid_q <= 1'b0;
          issue_q       <= spare_q;
          issue_ok_q    <= 1'b1;
          ahead_q       <= 1'b0;
        end else begin
          expect_valid_q <= 1'b0;
          draining_q     <= 1'b1;
        end
        if (head.match != '0 && !head.bad) found_q <= 1'b1;
      end

      // Lines still in flight are dropped before the walk ends
      if (active_q && draining_q && held_q == (RingWidth + 1)'(pop)) begin
        active_q   <= 1'b0;
        draining_q <= 1'b0;
        done_o     <= 1'b1;
      end

      if (active_q && kill_i) begin
        expect_valid_q <= 1'b0;
        draining_q     <= 1'b1;
        req_valid_q    <= req_valid_q && !req_q.memory && !issued;
      end

      if (ring_reset) begin
        active_q      <= 1'b0;
        draining_q    <= 1'b0;
        done_o        <= 1'b1;
        req_valid_q   <= 1'b0;
        held_q        <= '0;
        use_ptr_q     <= issue_ptr_q;
        arrive_ptr_q  <= issue_ptr_q;
        arrive_beat_q <= '0;
        use_beat_q    <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i && !active_q) key_q <= key_i;
  end

  assign busy_o  = active_q;
  assign found_o = found_q;

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  request_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chain_rd_req_valid_o |->
      req_addr_q == chain_base_i + {26'd0, req_q.line - ptr_t'(req_last_q), 6'd0});

  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !active_q);

  single_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(take_all_i && match_take_i));

  one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(spm_rsp_valid_i && chain_rd_rsp_valid_i));

  arrival_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arrived |-> held_q != '0 && burst_valid && use_valid);

  // Every chain beat is taken, because its ring entry was reserved at issue
  chain_always_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chain_rd_rsp_valid_i |-> chain_rd_rsp_ready_o);

  burst_in_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chain_rd_req_valid_o |->
      (5'(req_addr_q[6+:CountWidth]) + 5'(req_last_q)) < 5'(BurstLines));

  head_has_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q != '0 |-> use_valid);

  arrival_of_ring_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arrived |-> arrived_memory == ring_memory_q);

  ring_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(held_q) <= Depth);

  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chain_rd_req_valid_o && !chain_rd_req_ready_i && !kill_i |=> chain_rd_req_valid_o &&
      $stable(
      chain_rd_req_o
  ));

`endif

endmodule
