// =============================================================================
// opw_filt_load.sv : Filter program load and checks
// =============================================================================

module opw_filt_load
  import opw_pkg::*;
  import opw_filt_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             start_i,
    // The pass fields of the command and the response tag are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  filt_cmd_t                        cmd_i,
    input  logic                             abort_i,
    output logic                             busy_o,
    output logic                             done_o,
    output status_e                          status_o,
    output pred_t        [MaxPredicates-1:0] pred_o,
    output rd_ctrl_req_t                     rd_req_o,
    output logic                             rd_req_valid_o,
    input  logic                             rd_req_ready_i,
    input  rd_ctrl_rsp_t                     rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             rd_rsp_valid_i,
    output logic                             rd_rsp_ready_o,
    output logic                             word_we_o,
    output logic         [WordAddrWidth-1:0] word_waddr_o,
    output word_t                            word_wdata_o,
    output logic                             word_re_o,
    output logic         [WordAddrWidth-1:0] word_raddr_o,
    input  word_t                            word_rdata_i,
    output logic                             row_we_o,
    output logic         [  PredIdWidth-1:0] row_waddr_o,
    output logic         [MaxPredicates-1:0] pred_sel_o,
    output logic         [      InSlots-1:0] row_slots_o
);

  typedef enum logic [3:0] {
    SIdle,
    SEntryReq,
    SEntryWait,
    SCheck,
    SAddr,
    SConst,
    SSortTail,
    SNext,
    SDrain,
    SDone
  } state_e;

  // Entry fields kept until each predicate is checked
  typedef struct packed {
    logic [7:0]  column;
    logic [7:0]  kind;
    logic [7:0]  op;
    logic        negate;
    logic        table_sel;
    logic [7:0]  count;
    logic [15:0] offset;
  } entry_t;

  state_e                           state_q;
  entry_t       [MaxPredicates-1:0] entry_q;
  logic         [  PredIdWidth-1:0] pred_q;
  logic         [MaxPredicates-1:0] pred_sel_q;
  status_e                          status_q;
  logic                             mem_err_q;
  logic                             sort_err_q;

  // Request side
  rd_ctrl_req_t                     req_q;
  logic                             req_valid_q;
  addr_t                            req_addr_q;
  logic         [              4:0] req_left_q;
  logic         [              5:0] pending_q;

  // Word walk
  logic         [              2:0] slot_q;
  logic         [              7:0] words_left_q;
  logic         [              3:0] const_q;
  logic         [              2:0] chunk_q;
  logic         [              6:0] word_q;
  logic         [              6:0] rem_q;

  // Sort check, one cycle behind the walk
  logic                             check_q;
  logic                             check_first_q;
  word_t                            check_word_q;
  logic                             decided_q;

  entry_t                           entry;
  filt_col_t                        column;
  logic         [              3:0] table_columns;
  logic         [              4:0] constants;
  logic         [              3:0] chunks;
  logic         [              3:0] chunks_q;
  pred_op_e                         op_q;
  logic         [              7:0] words;
  logic                             entry_ok;
  logic                             req_take;
  logic                             rsp_take;
  logic                             walking;
  logic                             word_valid;
  word_t                            word;
  logic         [              3:0] word_bytes;
  logic         [      InSlots-1:0] row_slots;
  pred_op_e                         op;

  assign busy_o = (state_q != SIdle);

  // ===========================================================================
  // Entry check
  // ===========================================================================

  always_comb begin
    entry         = entry_q[pred_q];
    table_columns = cmd_i.num_columns[entry.table_sel];
    column        = cmd_i.col[entry.table_sel][entry.column[2:0]];
    op            = pred_op_e'(entry.op[2:0]);
    chunks        = 4'((column.width + 8'd7) >> 3);
    if (op == OpIn) constants = entry.count[4:0];
    else if (op == OpRange) constants = 5'd2;
    else constants = 5'd1;
    words    = 8'(constants) * 8'(chunks);

    entry_ok = 1'b1;
    if (entry.op > 8'd6) entry_ok = 1'b0;
    if (op == OpIn && (entry.count == 8'd0 || entry.count > 8'd16)) entry_ok = 1'b0;
    if (entry.table_sel && !cmd_i.is_join) entry_ok = 1'b0;
    if (entry.column >= 8'(table_columns)) entry_ok = 1'b0;
    if (entry.kind > 8'd4 || !width_valid(entry.kind[2:0], column.width)) entry_ok = 1'b0;
    if (!column.basic_ok) entry_ok = 1'b0;
    if (entry.kind != 8'd4 && !column.aligned) entry_ok = 1'b0;
    if (entry.offset[2:0] != '0 || entry.offset < 16'd64) entry_ok = 1'b0;
  end

  // ===========================================================================
  // Program reads
  // ===========================================================================

  logic [6:0] to_page;
  logic [4:0] req_beats;
  logic [6:0] beat_sum;

  assign to_page        = 7'd64 - 7'(req_addr_q[11:6]);
  assign rd_req_o       = req_q;
  assign rd_req_valid_o = req_valid_q;
  assign req_take       = req_valid_q && rd_req_ready_i;

  always_comb begin
    req_beats = req_left_q;
    if (req_beats > 5'd16) req_beats = 5'd16;
    if (7'(req_beats) > to_page) req_beats = to_page[4:0];
    beat_sum = 7'(req_addr_q[11:6]) + 7'(req_beats);
  end

  // ===========================================================================
  // Response walk
  // ===========================================================================

  assign walking    = (state_q == SConst) && rd_rsp_valid_i && (words_left_q != '0);
  assign word       = rd_rsp_i.data[64*slot_q+:64];
  assign word_valid = walking && !rd_rsp_i.error;
  assign word_bytes = (rem_q >= 7'd8) ? 4'd8 : rem_q[3:0];

  always_comb begin
    rsp_take = 1'b0;
    if (state_q == SEntryWait || state_q == SDrain) rsp_take = rd_rsp_valid_i;
    else if (walking) rsp_take = (slot_q == 3'd7) || (words_left_q == 8'd1);
  end

  assign rd_rsp_ready_o = rsp_take;

  // Short constants and the chunks of a long compare also go to the row. The
  // operator and chunk count are held for the predicate, so the entry lookup
  // stays off the ports to the evaluators.
  always_comb begin
    row_slots = '0;
    if (chunks_q == 4'd1) begin
      if (op_q == OpIn) row_slots = InSlots'(1) << const_q;
      else row_slots = (const_q == 4'd0) ? EvenSlots : OddSlots;
    end else if (op_q != OpIn && op_q != OpRange) begin
      row_slots = InSlots'(1) << chunk_q;
    end
  end

  assign word_we_o    = word_valid;
  assign word_waddr_o = {pred_q, word_q};
  assign word_wdata_o = word & low_bytes(word_bytes);
  assign word_re_o    = word_valid && (op_q == OpIn) && (const_q != '0);
  assign word_raddr_o = {pred_q, word_q - 7'(chunks_q)};

  assign row_we_o     = word_valid && (row_slots != '0);
  assign row_waddr_o  = pred_q;
  assign row_slots_o  = row_slots;

  // ===========================================================================
  // Sequence
  // ===========================================================================

  // A one-hot copy of the predicate index selects the evaluator RAMs, so that
  // the index flops, which also address the entry and constant lookups, stay
  // off the write and read enables
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pred_sel_q <= MaxPredicates'(1);
    end else if (state_q == SIdle && start_i) begin
      pred_sel_q <= MaxPredicates'(1);
    end else if (state_q == SNext && !mem_err_q && !sort_err_q &&
                 4'(pred_q) + 4'd1 != cmd_i.num_predicates) begin
      pred_sel_q <= {pred_sel_q[MaxPredicates-2:0], 1'b0};
    end
  end

  assign pred_sel_o = pred_sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SIdle;
      entry_q      <= '0;
      pred_q       <= '0;
      status_q     <= StatusOk;
      mem_err_q    <= 1'b0;
      sort_err_q   <= 1'b0;
      req_q        <= '0;
      req_valid_q  <= 1'b0;
      req_addr_q   <= '0;
      req_left_q   <= '0;
      pending_q    <= '0;
      slot_q       <= '0;
      words_left_q <= '0;
      const_q      <= '0;
      chunk_q      <= '0;
      chunks_q     <= '0;
      op_q         <= OpEq;
      word_q       <= '0;
      rem_q        <= '0;
      check_q      <= 1'b0;
      decided_q    <= 1'b0;
      pred_o       <= '0;
      done_o       <= 1'b0;
      status_o     <= StatusOk;
    end else begin
      done_o <= 1'b0;

      // Outstanding beats, so that an abort drains its responses
      pending_q <= pending_q + (req_take ? 6'(req_q.beats) : 6'd0) - (rsp_take ? 6'd1 : 6'd0);
      if (req_take) req_valid_q <= 1'b0;

      check_q <= word_re_o;

      unique case (state_q)
        SIdle: begin
          if (start_i) begin
            status_q <= StatusOk;
            pred_q   <= '0;
            pred_o   <= '0;
            if (cmd_i.num_predicates > 4'd8 || cmd_i.program_addr == '0 ||
                cmd_i.program_addr[5:0] != '0) begin
              status_q <= StatusInvalidDescriptor;
              state_q  <= SDone;
            end else begin
              state_q <= SEntryReq;
            end
          end
        end

        SEntryReq: begin
          req_q.addr  <= cmd_i.program_addr;
          req_q.beats <= 5'd1;
          req_q.pasid <= cmd_i.pasid;
          req_q.job   <= cmd_i.job;
          req_q.tag   <= '0;
          req_valid_q <= 1'b1;
          state_q     <= SEntryWait;
        end

        SEntryWait: begin
          if (rd_rsp_valid_i) begin
            for (int i = 0; i < MaxPredicates; i++) begin
              entry_q[i].column    <= rd_rsp_i.data[64*i+:8];
              entry_q[i].kind      <= rd_rsp_i.data[64*i+8+:8];
              entry_q[i].op        <= rd_rsp_i.data[64*i+16+:8];
              entry_q[i].negate    <= rd_rsp_i.data[64*i+24];
              entry_q[i].table_sel <= rd_rsp_i.data[64*i+25];
              entry_q[i].count     <= rd_rsp_i.data[64*i+32+:8];
              entry_q[i].offset    <= rd_rsp_i.data[64*i+48+:16];
            end
            if (rd_rsp_i.error) begin
              status_q <= StatusMemoryError;
              state_q  <= SDone;
            end else begin
              state_q <= SCheck;
            end
          end
        end

        SCheck: begin
          if (!entry_ok) begin
            status_q <= StatusInvalidDescriptor;
            state_q  <= SDone;
          end else begin
            pred_o[pred_q] <= '{
                column: entry.column[2:0],
                kind: entry.kind[2:0],
                op: op,
                negate: entry.negate,
                table_sel: entry.table_sel,
                count: constants,
                width: column.width[6:0],
                chunks: chunks
            };
            mem_err_q <= 1'b0;
            sort_err_q <= 1'b0;
            slot_q <= entry.offset[5:3];
            words_left_q <= words;
            req_left_q <= 5'((9'(entry.offset[5:3]) + 9'(words) + 9'd7) >> 3);
            const_q <= '0;
            chunk_q <= '0;
            chunks_q <= chunks;
            op_q <= op;
            word_q <= '0;
            rem_q <= column.width[6:0];
            state_q <= SAddr;
          end
        end

        // The offset is below 64 KiB, so the carry only increments the top
        SAddr: begin
          logic [10:0] low;
          low = 11'(cmd_i.program_addr[15:6]) + 11'(entry.offset[15:6]);
          req_addr_q <= {cmd_i.program_addr[63:16] + 48'(low[10]), low[9:0], 6'd0};
          state_q    <= SConst;
        end

        SConst: begin
          if (!req_valid_q && req_left_q != '0) begin
            req_q.addr  <= req_addr_q;
            req_q.beats <= req_beats;
            req_valid_q <= 1'b1;
            req_left_q  <= req_left_q - req_beats;
            req_addr_q  <= {req_addr_q[63:12] + 52'(beat_sum[6]), beat_sum[5:0], 6'd0};
          end
          if (walking) begin
            if (rd_rsp_i.error) mem_err_q <= 1'b1;
            words_left_q <= words_left_q - 8'd1;
            slot_q       <= rsp_take ? 3'd0 : slot_q + 3'd1;
            word_q       <= word_q + 7'd1;
            if (chunk_q == 3'(chunks - 4'd1)) begin
              chunk_q <= '0;
              const_q <= const_q + 4'd1;
              rem_q   <= column.width[6:0];
            end else begin
              chunk_q <= chunk_q + 3'd1;
              rem_q   <= rem_q - 7'd8;
            end
            if (words_left_q == 8'd1) state_q <= SSortTail;
          end
        end

        SSortTail: state_q <= SNext;

        SNext: begin
          if (mem_err_q) begin
            status_q <= StatusMemoryError;
            state_q  <= SDone;
          end else if (sort_err_q) begin
            status_q <= StatusInvalidDescriptor;
            state_q  <= SDone;
          end else if (4'(pred_q) + 4'd1 == cmd_i.num_predicates) begin
            state_q <= SDone;
          end else begin
            pred_q  <= pred_q + 3'd1;
            state_q <= SCheck;
          end
        end

        SDrain: ;

        SDone: begin
          done_o   <= 1'b1;
          status_o <= status_q;
          state_q  <= SIdle;
        end

        default: state_q <= SIdle;
      endcase

      // Lexicographic order of this constant against the one before it
      if (check_q) begin
        logic undecided;
        logic [63:0] prev_value;
        logic [63:0] this_value;
        undecided  = check_first_q || !decided_q;
        prev_value = byte_swap(word_rdata_i);
        this_value = byte_swap(check_word_q);
        if (undecided && prev_value > this_value) sort_err_q <= 1'b1;
        decided_q <= !undecided || (prev_value != this_value);
      end

      // An abort waits for every requested beat before the next command
      if (abort_i && state_q != SIdle && state_q != SDrain) state_q <= SDrain;
      if (state_q == SDrain && !req_valid_q && pending_q == '0) state_q <= SIdle;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_re_o) begin
      check_word_q  <= word_wdata_o;
      check_first_q <= (chunk_q == '0);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  held_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid |-> chunks_q == chunks && op_q == op);

  request_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));

  request_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_o |-> rd_req_o.beats != '0 && rd_req_o.beats <= 5'd16 &&
      32'(rd_req_o.addr[11:6]) + 32'(rd_req_o.beats) <= 64);

  no_unrequested_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_rsp_valid_i && rd_rsp_ready_o |-> pending_q != '0 || req_take);

  select_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pred_sel_q == MaxPredicates'(1) << pred_q);
`endif

endmodule
