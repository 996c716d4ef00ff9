// =============================================================================
// opw_hjoin_walk.sv : Overflow chain walk for one probe
// =============================================================================

module opw_hjoin_walk
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input job_id_t job_i,
    input pasid_t pasid_i,
    input addr_t chain_base_i,
    input spm_line_t area_base_i,
    input logic [SpmLineWidth:0] area_lines_i,
    input logic start_i,
    input logic [63:0] key_i,
    input link_t [1:0] links_i,  // first bucket, then second
    output logic busy_o,
    output logic found_o,  // any match, valid with done_o
    output logic done_o,
    output logic ecc_error_o,
    output logic mem_error_o,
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

  localparam int unsigned Depth = 8;  // chain lines in flight or waiting
  localparam int unsigned RingWidth = $clog2(Depth);

  typedef struct packed {
    logic memory;
    ptr_t line;
  } where_t;

  // Chain lines are allocated one after another and each new line links to
  // the previous head. Once a chain has stepped to the line below, the lines
  // further below are requested before their links are known. A line that turns out not to be the next one of
  // the chain is dropped when it arrives, together with its ECC flag.
  typedef struct packed {
    where_t                      where;
    logic [ChainSlots-1:0]       match;
    logic [ChainSlots-1:0][63:0] row;
    logic                        link;
    where_t                      next;
    logic                        bad;
  } entry_t;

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

  entry_t [Depth-1:0] ring_q;
  logic [Depth-1:0] filled_q;
  logic [RingWidth-1:0] issue_ptr_q;
  logic [RingWidth-1:0] arrive_ptr_q;
  logic [RingWidth-1:0] use_ptr_q;
  logic [RingWidth:0] held_q;  // issued and not yet used or dropped
  logic [ChainSlots-1:0] taken_q;

  // ===========================================================================
  // Line requests
  // ===========================================================================

  // A request is held in a register until it is taken, so it stays stable
  // while the walk moves on
  logic issue_go;
  logic issued;
  logic req_valid_q;
  where_t req_q;

  assign issued = req_valid_q && (req_q.memory ? chain_rd_req_ready_i : spm_ready_i);
  assign issue_go = active_q && !draining_q && issue_ok_q && expect_valid_q &&
      (!req_valid_q || issued) && 32'(held_q) < Depth && (!issue_q.memory || held_q == '0);
  assign spm_valid_o = req_valid_q && !req_q.memory;
  assign spm_line_o = SpmLineWidth'(req_q.line);
  assign chain_rd_req_valid_o = req_valid_q && req_q.memory;
  assign chain_rd_req_o = '{
          addr: chain_base_i + {26'd0, req_q.line, 6'd0},
          beats: 16'd1,
          pasid: pasid_i,
          job: job_i
      };
  assign chain_rd_rsp_ready_o = 1'b1;

  // ===========================================================================
  // Arrivals
  // ===========================================================================

  logic arrived;
  logic arrived_memory;
  line_t data;
  logic [ChainSlots-1:0] match;

  assign arrived_memory = chain_rd_rsp_valid_i;
  assign arrived = spm_rsp_valid_i || chain_rd_rsp_valid_i;
  assign data = arrived_memory ? chain_rd_data_i : spm_data_i;

  always_comb begin
    for (int s = 0; s < ChainSlots; s++) begin
      match[s] = slot_is_data(get_slot(data, s)) && get_slot(data, s) [63:0] == key_q;
    end
  end

  // ===========================================================================
  // Use in chain order
  // ===========================================================================

  entry_t head;
  logic head_filled;
  logic head_used;
  logic head_drop;
  logic [ChainSlots-1:0] left;
  logic [ChainSlots-1:0] first;
  logic [1:0] first_slot;
  logic step_done;
  logic pop;

  assign head = ring_q[use_ptr_q];
  assign head_filled = held_q != '0 && filled_q[use_ptr_q];
  assign head_used = head_filled && expect_valid_q && !draining_q && head.where == expect_q;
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
  assign rows_o = head.row;
  assign row_o = head.row[first_slot];
  assign pos_o = head.where.memory ?
      PosWidth'((32'(area_lines_i) + head.where.line) << 2) + PosWidth'(first_slot) :
      PosWidth'((head.where.line - 32'(area_base_i)) << 2) + PosWidth'(first_slot);
  assign step_done = head_used && (left == '0 || take_all_i || (match_take_i && left == first));
  assign pop = step_done || head_drop;

  // ===========================================================================
  // Walk state
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      draining_q     <= 1'b0;
      req_valid_q    <= 1'b0;
      req_q          <= '0;
      found_q        <= 1'b0;
      expect_q       <= '0;
      expect_valid_q <= 1'b0;
      spare_q        <= '0;
      spare_valid_q  <= 1'b0;
      issue_q        <= '0;
      issue_ok_q     <= 1'b0;
      ahead_q        <= 1'b0;
      filled_q       <= '0;
      issue_ptr_q    <= '0;
      arrive_ptr_q   <= '0;
      use_ptr_q      <= '0;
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

      // Request, then guess the line below for the next request
      if (issued) req_valid_q <= 1'b0;
      if (issue_go) begin
        req_valid_q <= 1'b1;
        req_q <= issue_q;
        issue_ptr_q <= issue_ptr_q + 1'b1;
        filled_q[issue_ptr_q] <= 1'b0;
        issue_q.line <= issue_q.line - 1'b1;
        issue_ok_q <= ahead_q && !issue_q.memory;
      end

      if (arrived) begin
        filled_q[arrive_ptr_q] <= 1'b1;
        arrive_ptr_q <= arrive_ptr_q + 1'b1;
      end

      if (match_take_i && !step_done) taken_q <= taken_q | first;

      if (pop) begin
        use_ptr_q <= use_ptr_q + 1'b1;
        taken_q   <= '0;
      end
      held_q <= held_q + (RingWidth + 1)'(issue_go) - (RingWidth + 1)'(pop);

      // A used line names the next one. When that is not the guess the
      // requests restart from it, and the lines guessed meanwhile are dropped.
      if (step_done) begin
        if (head.bad) begin
          expect_valid_q <= 1'b0;
          draining_q     <= 1'b1;
          ecc_error_o    <= !head.where.memory;
          mem_error_o    <= head.where.memory;
        end else if (head.link) begin
          expect_q <= head.next;
          if (head.next.memory || head.where.memory || head.next.line != head.where.line - 1'b1)
          begin
            issue_q    <= head.next;
            issue_ok_q <= 1'b1;
            ahead_q    <= 1'b0;
          end else begin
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
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i && !active_q) key_q <= key_i;
    if (arrived) begin
      ring_q[arrive_ptr_q].match <= match;
      ring_q[arrive_ptr_q].link <= slot_is_link(get_slot(data, 3));
      ring_q[arrive_ptr_q].next <= '{
          memory: slot_link(get_slot(data, 3)).memory,
          line: slot_link(get_slot(data, 3)).line
      };
      ring_q[arrive_ptr_q].bad <= arrived_memory ? chain_rd_error_i : spm_bad_i;
      for (int s = 0; s < ChainSlots; s++) begin
        ring_q[arrive_ptr_q].row[s] <= get_slot(data, s) [127:64];
      end
    end
    if (issue_go) ring_q[issue_ptr_q].where <= issue_q;
  end

  assign busy_o  = active_q;
  assign found_o = found_q;

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !active_q);

  single_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(take_all_i && match_take_i));

  one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(spm_rsp_valid_i && chain_rd_rsp_valid_i));

  arrival_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arrived |-> held_q != '0 && !filled_q[arrive_ptr_q]);

  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chain_rd_req_valid_o && !chain_rd_req_ready_i |=> chain_rd_req_valid_o &&
      $stable(
      chain_rd_req_o
  ));

`endif

endmodule
