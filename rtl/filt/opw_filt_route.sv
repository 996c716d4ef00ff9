// =============================================================================
// opw_filt_route.sv : Column intake and beat offer to the evaluators
// =============================================================================

module opw_filt_route
  import opw_pkg::*;
  import opw_filt_pkg::*;
#(
    // The filter has no configurable size
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t Cfg = OpwDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                           clk_i,
    input  logic                           rst_sync_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input  filt_cmd_t                      cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           cmd_valid_i,
    input  job_mask_t                      job_kill_next_i,
    input  logic                           raw_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  pred_t      [MaxPredicates-1:0] pred_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [MaxPredicates-1:0] present_i,
    input  logic                           load_done_i,
    input  status_e                        load_status_i,
    input  logic                           load_busy_i,
    input  logic                           rec_eop_i,
    input  logic       [              2:0] rec_valid_i,
    input  logic       [              2:0] rec_ready_i,
    input  col_beat_t                      col_i,
    input  logic                           col_valid_i,
    output logic                           col_ready_o,
    output col_beat_t                      col_o,
    output logic       [              1:0] col_valid_o,
    input  logic       [              1:0] col_ready_i,
    output eval_beat_t                     eval_beat_o,
    output logic       [MaxPredicates-1:0] eval_valid_o,
    input  logic       [MaxPredicates-1:0] eval_ready_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  job_mask_t job_kill_i;
  logic      raw_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_kill_i <= '0;
      raw_q      <= 1'b0;
    end else begin
      job_kill_i <= job_kill_next_i;
      raw_q      <= raw_i;
    end
  end

  // ===========================================================================
  // Pass state
  // ===========================================================================

  // The front keeps the same state. This copy follows the command, load and
  // record ports on its own, so that the column ports leave from flops here
  // and no path crosses the unit from port to port.
  filt_state_e                                     state_q;
  /* verilator lint_off UNUSEDSIGNAL */
  filt_cmd_t                                       cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                            ready_q;
  logic                                            column_open_q;
  logic                                            pass_all_q;
  logic                                            reject_all_q;
  logic                                            cmd_take;
  logic                                            kill;
  logic                                            flush;
  logic                                            pass_end;
  logic        [MaxColumns-1:0][MaxPredicates-1:0] column_preds;
  logic        [MaxColumns-1:0][              3:0] column_layout;
  logic        [MaxColumns-1:0][              6:0] column_width;
  col_beat_t                                       col;
  logic                                            col_valid;
  logic                                            col_pop;
  logic                                            col_drop;

  assign cmd_take = cmd_valid_i && ready_q && (state_q == FiltIdle);
  assign kill     = (state_q != FiltIdle) && job_kill_i[cmd_q.job];
  assign flush    = kill || cmd_take;
  assign pass_end = ((rec_valid_i & rec_ready_i) != '0) && rec_eop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_preds  <= '0;
      column_layout <= '0;
      column_width  <= '0;
    end else begin
      column_preds <= '0;
      for (int c = 0; c < MaxColumns; c++) begin
        logic [7:0] width;
        width = cmd_q.col[cmd_q.table_sel][c].width;
        column_layout[c] <= (width <= 8'd8) ? width[3:0] : 4'd0;
        column_width[c]  <= width[6:0];
      end
      for (int p = 0; p < MaxPredicates; p++) begin
        if ((4'(p) < cmd_q.num_predicates) && (pred_i[p].table_sel == cmd_q.table_sel)) begin
          column_preds[pred_i[p].column][p] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q       <= 1'b0;
      state_q       <= FiltIdle;
      cmd_q         <= '0;
      column_open_q <= 1'b0;
      pass_all_q    <= 1'b0;
      reject_all_q  <= 1'b0;
    end else begin
      ready_q <= 1'b1;

      unique case (state_q)
        FiltIdle: begin
          if (cmd_take) begin
            cmd_q        <= cmd_i;
            pass_all_q   <= 1'b1;
            reject_all_q <= 1'b0;
            if (cmd_i.num_predicates != '0) begin
              state_q <= FiltLoad;
            end else if (!cmd_i.check_only) begin
              state_q       <= FiltPass;
              column_open_q <= 1'b1;
            end
          end
        end

        FiltLoad: begin
          if (load_done_i) begin
            if (cmd_q.check_only) begin
              state_q <= FiltIdle;
            end else begin
              state_q       <= FiltPass;
              column_open_q <= 1'b1;
              pass_all_q    <= (load_status_i == StatusOk) && (present_i == '0);
              reject_all_q  <= (load_status_i != StatusOk);
            end
          end
        end

        FiltPass: begin
          if (col_pop && !col_drop && col.scan_last && col.job == cmd_q.job) begin
            column_open_q <= 1'b0;
          end
          if (pass_end) state_q <= FiltIdle;
        end

        FiltDrain: if (!load_busy_i) state_q <= FiltIdle;

        default: state_q <= FiltIdle;
      endcase

      if (kill && state_q != FiltDrain) begin
        column_open_q <= 1'b0;
        state_q       <= FiltDrain;
      end
    end
  end

  // ===========================================================================
  // Column stream
  // ===========================================================================

  // Every column beat is registered on entry and then goes to the normalizer
  // or the record packer and, placed in lanes, to a stage register of its
  // evaluators, each of which takes it from there in its own cycle. The beat
  // leaves once both sides have it, so no ready reaches another target's
  // valid or the scan. No beat enters while the program loads, as none could
  // leave before the pass opens.
  logic       [MaxPredicates-1:0] targets;
  logic       [MaxPredicates-1:0] eval_need;
  logic       [MaxPredicates-1:0] stage_valid_q;
  eval_beat_t                     stage_beat_q;
  logic                           stage_free;
  logic                           stage_sent_q;
  logic                           stage_load;
  logic                           down_sent_q;
  logic                           down_ready;
  logic                           down_take;
  logic                           col_ours;
  logic                           col_eval;
  logic                           col_in_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  opw_fifo #(
      .T    (col_beat_t),
      .Depth(2)
  ) u_col_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (col_i),
      .in_valid_i (col_valid_i && state_q != FiltLoad),
      .in_ready_o (col_in_ready),
      .out_data_o (col),
      .out_valid_o(col_valid),
      .out_ready_i(col_pop),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign col_ready_o = col_in_ready && (state_q != FiltLoad);
  assign targets = col.column[3] ? '0 : column_preds[col.column[2:0]];
  assign col_drop = job_kill_i[col.job];
  assign col_ours = (state_q == FiltPass) && column_open_q && (col.job == cmd_q.job) && !col_drop;
  assign col_eval = !pass_all_q && !reject_all_q && (targets != '0);
  assign eval_need = col_eval ? targets : '0;

  assign col_o = col;
  assign col_valid_o[0] = col_valid && col_ours && !down_sent_q && !raw_q;
  assign col_valid_o[1] = col_valid && col_ours && !down_sent_q && raw_q;
  assign down_ready = raw_q ? col_ready_i[1] : col_ready_i[0];
  assign down_take = (col_valid_o != '0) && down_ready;

  // The stage takes the next beat in the cycle in which its last evaluator
  // takes the current one
  assign stage_free = ((stage_valid_q & ~eval_ready_i) == '0);
  assign stage_load = col_valid && col_ours && col_eval && !stage_sent_q && stage_free;

  assign col_pop = col_valid && (col_drop || (col_ours && (down_sent_q || down_take) &&
      (!col_eval || stage_sent_q || stage_load)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_sent_q  <= 1'b0;
      stage_sent_q <= 1'b0;
    end else if (col_pop || flush) begin
      down_sent_q  <= 1'b0;
      stage_sent_q <= 1'b0;
    end else begin
      down_sent_q  <= down_sent_q || down_take;
      stage_sent_q <= stage_sent_q || stage_load;
    end
  end

  // ===========================================================================
  // Evaluator stage
  // ===========================================================================

  eval_beat_t       eval_beat;
  beat_t            eval_data;
  logic       [6:0] value_width;

  // A long value alone in its beat is compared whole, so the bytes after it
  // are cleared here once rather than in every evaluator
  assign value_width = column_width[col.column[2:0]];

  always_comb begin
    eval_data = col.data;
    if (value_width > 7'd8 && col.count == 7'd1) begin
      for (int b = 0; b < 64; b++) if (7'(b) >= value_width) eval_data[8*b+:8] = '0;
    end
  end

  // Values are placed lane by lane once here rather than in every evaluator
  assign eval_beat = '{
          lanes: lane_major(eval_data, column_layout[col.column[2:0]]),
          nulls: col.nulls,
          count: col.count,
          tile_last: col.tile_last,
          scan_last: col.scan_last
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else if (flush) begin
      stage_valid_q <= '0;
    end else if (stage_load) begin
      stage_valid_q <= eval_need;
    end else begin
      stage_valid_q <= stage_valid_q & ~eval_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_load) stage_beat_q <= eval_beat;
  end

  assign eval_beat_o  = stage_beat_q;
  assign eval_valid_o = stage_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  column_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      col_valid_o != '0 && !down_ready |=> col_valid_o != '0 || job_kill_i[col.job] || kill);

  evaluator_beat_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (eval_valid_o & ~eval_ready_i) != '0 && !flush |=>
      (eval_valid_o & $past(
      eval_valid_o & ~eval_ready_i
  )) == $past(
      eval_valid_o & ~eval_ready_i
  ) && $stable(
      eval_beat_o
  ));

  no_column_while_loading :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == FiltLoad |-> col_valid_o == '0 && eval_valid_o == '0);

  // The copy of the pass routing is a cycle late, which is safe only while
  // no beat is offered across a change
  column_route_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) col_valid_o != '0 |-> raw_i == raw_q);

  // Records are only sent in a pass, so the copy of the pass state must
  // agree with the front's
  records_in_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid_i != '0 |-> state_q == FiltPass);
`endif

endmodule
