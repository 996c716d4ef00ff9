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

  typedef enum logic [1:0] {
    WalkIdle,
    WalkIssue,
    WalkWait,
    WalkEmit
  } walk_e;

  typedef struct packed {
    logic memory;
    ptr_t line;
  } where_t;

  walk_e state_q;
  where_t current_q;
  where_t spare_q;
  logic spare_valid_q;
  logic [63:0] key_q;
  logic found_q;
  logic [ChainSlots-1:0] match_q;
  logic [ChainSlots-1:0][63:0] row_q;
  where_t next_q;
  logic next_valid_q;

  assign busy_o  = state_q != WalkIdle;
  assign found_o = found_q;
  // One match a cycle, lowest slot first
  logic [ChainSlots-1:0] first;
  logic [1:0] first_slot;

  always_comb begin
    first_slot = '0;
    for (int s = ChainSlots - 1; s >= 0; s--) begin
      if (match_q[s]) first_slot = 2'(s);
    end
    first = match_q & ~(match_q - 1'b1);
  end

  assign row_o = row_q[first_slot];
  assign pos_o = current_q.memory ?
      PosWidth'((32'(area_lines_i) + current_q.line) << 2) + PosWidth'(first_slot) :
      PosWidth'((current_q.line - 32'(area_base_i)) << 2) + PosWidth'(first_slot);
  assign match_valid_o = state_q == WalkEmit && match_q != '0;

  // ===========================================================================
  // Line requests
  // ===========================================================================

  assign spm_valid_o = state_q == WalkIssue && !current_q.memory;
  assign spm_line_o = SpmLineWidth'(current_q.line);
  assign chain_rd_req_valid_o = state_q == WalkIssue && current_q.memory;
  assign chain_rd_req_o = '{
          addr: chain_base_i + {26'd0, current_q.line, 6'd0},
          beats: 16'd1,
          pasid: pasid_i,
          job: job_i
      };
  assign chain_rd_rsp_ready_o = state_q == WalkWait && current_q.memory;

  logic  issued;
  logic  arrived;
  line_t data;
  logic  ecc_error;
  logic  mem_error;

  assign issued = current_q.memory ? chain_rd_req_ready_i : spm_ready_i;
  assign arrived = state_q == WalkWait &&
      (current_q.memory ? chain_rd_rsp_valid_i : spm_rsp_valid_i);
  assign data = current_q.memory ? chain_rd_data_i : spm_data_i;
  assign ecc_error = arrived && !current_q.memory && spm_bad_i;
  assign mem_error = arrived && current_q.memory && chain_rd_error_i;

  // ===========================================================================
  // Line compare and next link
  // ===========================================================================

  logic [ChainSlots-1:0] match;
  always_comb begin
    for (int s = 0; s < ChainSlots; s++) begin
      match[s] = slot_is_data(get_slot(data, s)) && get_slot(data, s) [63:0] == key_q;
    end
  end

  logic step_done;
  assign step_done = state_q == WalkEmit && (match_q == '0 || (match_take_i && match_q == first));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= WalkIdle;
      current_q     <= '0;
      spare_q       <= '0;
      spare_valid_q <= 1'b0;
      next_q        <= '0;
      next_valid_q  <= 1'b0;
      found_q       <= 1'b0;
      match_q       <= '0;
      done_o        <= 1'b0;
      ecc_error_o   <= 1'b0;
      mem_error_o   <= 1'b0;
    end else begin
      done_o      <= 1'b0;
      ecc_error_o <= 1'b0;
      mem_error_o <= 1'b0;
      case (state_q)
        WalkIdle: begin
          if (start_i) begin
            found_q <= 1'b0;
            current_q <= links_i[0].link ?
            '{memory: links_i[0].memory, line: links_i[0].line}
            :
            '{memory: links_i[1].memory, line: links_i[1].line};
            spare_q <= '{memory: links_i[1].memory, line: links_i[1].line};
            spare_valid_q <= links_i[0].link && links_i[1].link;
            state_q <= (links_i[0].link || links_i[1].link) ? WalkIssue : WalkIdle;
            done_o <= !(links_i[0].link || links_i[1].link);
          end
        end
        WalkIssue: begin
          if (issued) state_q <= WalkWait;
        end
        WalkWait: begin
          if (arrived) begin
            match_q <= (ecc_error || mem_error) ? '0 : match;
            next_q <= '{
                memory: slot_link(get_slot(data, 3)).memory,
                line: slot_link(get_slot(data, 3)).line
            };
            next_valid_q <= slot_is_link(get_slot(data, 3)) && !ecc_error && !mem_error;
            state_q <= WalkEmit;
            ecc_error_o <= ecc_error;
            mem_error_o <= mem_error;
            if (match != '0 && !ecc_error && !mem_error) found_q <= 1'b1;
          end
        end
        default: begin
          if (match_take_i) match_q <= match_q & ~first;
          if (step_done) begin
            match_q <= '0;
            if (next_valid_q) begin
              current_q <= next_q;
              state_q   <= WalkIssue;
            end else if (spare_valid_q) begin
              current_q     <= spare_q;
              spare_valid_q <= 1'b0;
              state_q       <= WalkIssue;
            end else begin
              state_q <= WalkIdle;
              done_o  <= 1'b1;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i && state_q == WalkIdle) key_q <= key_i;
    if (arrived) begin
      for (int s = 0; s < ChainSlots; s++) row_q[s] <= get_slot(data, s) [127:64];
    end
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == WalkIdle);

  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chain_rd_req_valid_o && !chain_rd_req_ready_i |=> chain_rd_req_valid_o &&
      $stable(
      chain_rd_req_o
  ));

`endif

endmodule
