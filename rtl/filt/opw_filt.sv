// =============================================================================
// opw_filt.sv : Row filter between the scan and the engines
// =============================================================================

module opw_filt
  import opw_pkg::*;
  import opw_filt_pkg::*;
#(
    // The filter has no configurable size
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t Cfg = OpwDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  filt_cmd_t    cmd_i,
    input  logic         cmd_valid_i,
    output logic         cmd_ready_o,
    output engine_done_t done_o,
    output logic         done_valid_o,
    output rd_ctrl_req_t rd_req_o,
    output logic         rd_req_valid_o,
    input  logic         rd_req_ready_i,
    input  rd_ctrl_rsp_t rd_rsp_i,
    input  logic         rd_rsp_valid_i,
    output logic         rd_rsp_ready_o,
    input  col_beat_t    col_i,
    input  logic         col_valid_i,
    output logic         col_ready_o,
    output col_beat_t    col_o,
    output logic         col_valid_o,
    input  logic         col_ready_i,
    input  slot_beat_t   rec_i,
    input  logic         rec_valid_i,
    output logic         rec_ready_o,
    output slot_beat_t   rec_o,
    output logic         rec_valid_o,
    input  logic         rec_ready_i,
    input  job_mask_t    job_kill_i
);

  typedef enum logic [1:0] {
    SIdle,
    SLoad,
    SPass,
    SDrain
  } state_e;

  // ===========================================================================
  // Command
  // ===========================================================================

  state_e                        state_q;
  filt_cmd_t                     cmd_q;
  logic                          ready_q;
  logic                          column_open_q;
  logic                          pass_all_q;
  logic                          reject_all_q;
  status_e                       pass_status_q;
  logic                          cmd_take;
  logic                          kill;
  logic                          flush;
  logic                          pass_end;
  logic                          load_start;
  logic                          load_pending_q;
  logic                          load_busy;
  logic                          load_done;
  status_e                       load_status;
  pred_t     [MaxPredicates-1:0] pred;
  logic      [MaxPredicates-1:0] present;
  logic      [   MaxColumns-1:0] pred_columns;

  assign cmd_ready_o = ready_q && (state_q == SIdle);
  assign cmd_take    = cmd_valid_i && cmd_ready_o;
  assign kill        = (state_q != SIdle) && job_kill_i[cmd_q.job];
  assign flush       = kill || cmd_take;
  // The load starts a cycle after the command, from the held copy, which
  // keeps the command port off the paths into the constant RAMs
  assign load_start  = load_pending_q && (state_q == SLoad) && !kill;

  // Presence only changes between passes, so it is held in flops to keep
  // the command copy off the column paths
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present      <= '0;
      pred_columns <= '0;
    end else begin
      present      <= '0;
      pred_columns <= '0;
      for (int p = 0; p < MaxPredicates; p++) begin
        if ((4'(p) < cmd_q.num_predicates) && (pred[p].table_sel == cmd_q.table_sel)) begin
          present[p]                   <= 1'b1;
          pred_columns[pred[p].column] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q        <= 1'b0;
      load_pending_q <= 1'b0;
      state_q        <= SIdle;
      cmd_q          <= '0;
      column_open_q  <= 1'b0;
      pass_all_q     <= 1'b0;
      reject_all_q   <= 1'b0;
      pass_status_q  <= StatusOk;
      done_valid_o   <= 1'b0;
      done_o         <= '0;
    end else begin
      ready_q        <= 1'b1;
      load_pending_q <= cmd_take && (cmd_i.num_predicates != '0);
      done_valid_o   <= 1'b0;

      unique case (state_q)
        SIdle: begin
          if (cmd_take) begin
            cmd_q         <= cmd_i;
            pass_status_q <= StatusOk;
            pass_all_q    <= 1'b1;
            reject_all_q  <= 1'b0;
            if (cmd_i.num_predicates != '0) begin
              state_q <= SLoad;
            end else if (cmd_i.check_only) begin
              done_valid_o <= 1'b1;
              done_o       <= '{job: cmd_i.job, status: StatusOk};
            end else begin
              state_q       <= SPass;
              column_open_q <= 1'b1;
            end
          end
        end

        // A pass whose program fails its checks drops every row
        SLoad: begin
          if (load_done) begin
            if (cmd_q.check_only) begin
              done_valid_o <= 1'b1;
              done_o       <= '{job: cmd_q.job, status: load_status};
              state_q      <= SIdle;
            end else begin
              state_q       <= SPass;
              column_open_q <= 1'b1;
              pass_status_q <= load_status;
              pass_all_q    <= (load_status == StatusOk) && (present == '0);
              reject_all_q  <= (load_status != StatusOk);
            end
          end
        end

        SPass: begin
          if (col_valid_i && col_ready_o && col_i.scan_last && col_i.job == cmd_q.job) begin
            column_open_q <= 1'b0;
          end
          if (pass_end) begin
            done_valid_o <= 1'b1;
            done_o       <= '{job: cmd_q.job, status: pass_status_q};
            state_q      <= SIdle;
          end
        end

        SDrain: if (!load_busy) state_q <= SIdle;

        default: state_q <= SIdle;
      endcase

      // Reported once, while the load may still wait for its responses
      if (kill && state_q != SDrain) begin
        column_open_q <= 1'b0;
        done_valid_o  <= 1'b1;
        done_o        <= '{job: cmd_q.job, status: StatusAborted};
        state_q       <= SDrain;
      end
    end
  end

  // ===========================================================================
  // Program load
  // ===========================================================================

  logic                           load_word_we;
  logic       [WordAddrWidth-1:0] load_word_waddr;
  word_t                          load_word_wdata;
  logic                           load_word_re;
  logic       [WordAddrWidth-1:0] load_word_raddr;
  logic                           eval_word_re;
  logic       [WordAddrWidth-1:0] eval_word_raddr;
  word_t                          word_rdata;
  logic                           row_we;
  logic       [  PredIdWidth-1:0] row_waddr;
  const_row_t                     row_wdata;
  logic                           row_re;
  logic       [  PredIdWidth-1:0] row_raddr;
  const_row_t                     row_rdata;

  opw_filt_load u_load (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (load_start),
      .cmd_i         (cmd_q),
      .abort_i       (kill),
      .busy_o        (load_busy),
      .done_o        (load_done),
      .status_o      (load_status),
      .pred_o        (pred),
      .rd_req_o      (rd_req_o),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_rsp_i      (rd_rsp_i),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_ready_o(rd_rsp_ready_o),
      .word_we_o     (load_word_we),
      .word_waddr_o  (load_word_waddr),
      .word_wdata_o  (load_word_wdata),
      .word_re_o     (load_word_re),
      .word_raddr_o  (load_word_raddr),
      .word_rdata_i  (word_rdata),
      .row_we_o      (row_we),
      .row_waddr_o   (row_waddr),
      .row_wdata_o   (row_wdata)
  );

  opw_ram_1r1w #(
      .Depth(MaxPredicates * PredWords),
      .Width(64)
  ) u_word_ram (
      .clk_i  (clk_i),
      .we_i   (load_word_we),
      .waddr_i(load_word_waddr),
      .wdata_i(load_word_wdata),
      .re_i   (load_word_re || eval_word_re),
      .raddr_i(load_busy ? load_word_raddr : eval_word_raddr),
      .rdata_o(word_rdata)
  );

  opw_ram_1r1w #(
      .Depth(MaxPredicates),
      .Width($bits(const_row_t))
  ) u_row_ram (
      .clk_i  (clk_i),
      .we_i   (row_we),
      .waddr_i(row_waddr),
      .wdata_i(row_wdata),
      .re_i   (row_re),
      .raddr_i(row_raddr),
      .rdata_o(row_rdata)
  );

  // ===========================================================================
  // Column stream
  // ===========================================================================

  eval_beat_t eval_beat;
  logic       eval_ready;
  logic       col_drop;
  logic       col_ours;
  logic       col_eval;
  logic       col_pass;

  assign col_drop = job_kill_i[col_i.job];
  assign col_ours = (state_q == SPass) && column_open_q && (col_i.job == cmd_q.job) && !col_drop;
  assign col_eval = !pass_all_q && !reject_all_q && !col_i.column[3] &&
      pred_columns[col_i.column[2:0]];
  assign col_pass = col_ours && (!col_eval || eval_ready);

  assign col_o = col_i;
  assign col_valid_o = col_valid_i && col_pass;
  assign col_ready_o = ready_q && (col_drop || (col_pass && col_ready_i));

  assign eval_beat = '{
          data: col_i.data,
          nulls: col_i.nulls,
          count: col_i.count,
          column: col_i.column[2:0],
          tile_last: col_i.tile_last,
          scan_last: col_i.scan_last
      };

  // ===========================================================================
  // Evaluation and records
  // ===========================================================================

  tile_mask_t mask;
  logic       mask_valid;
  logic       mask_ready;
  logic       pack_ready;

  opw_filt_eval u_eval (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .pred_i      (pred),
      .present_i   (present),
      .tree_i      (cmd_q.tree),
      .beat_i      (eval_beat),
      .beat_valid_i(col_valid_i && col_ours && col_eval && col_ready_i),
      .beat_ready_o(eval_ready),
      .mask_o      (mask),
      .mask_valid_o(mask_valid),
      .mask_ready_i(mask_ready),
      .row_re_o    (row_re),
      .row_raddr_o (row_raddr),
      .row_rdata_i (row_rdata),
      .word_re_o   (eval_word_re),
      .word_raddr_o(eval_word_raddr),
      .word_rdata_i(word_rdata)
  );

  opw_filt_pack u_pack (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .active_i      (state_q == SPass),
      .pass_all_i    (pass_all_q),
      .reject_all_i  (reject_all_q),
      .record_lanes_i(cmd_q.slot_bytes[6:4]),
      .mask_i        (mask),
      .mask_valid_i  (mask_valid),
      .mask_ready_o  (mask_ready),
      .rec_i         (rec_i),
      .rec_valid_i   (rec_valid_i),
      .rec_ready_o   (pack_ready),
      .rec_o         (rec_o),
      .rec_valid_o   (rec_valid_o),
      .rec_ready_i   (rec_ready_i),
      .pass_end_o    (pass_end)
  );

  // Records of a killed pass are taken and dropped until the pass closes
  assign rec_ready_o = ready_q && (kill || pack_ready);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  cmd_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && !cmd_ready_o |=> cmd_valid_i);

  column_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      col_valid_o && !col_ready_i |=> col_valid_o || job_kill_i[col_i.job] || kill);

  no_column_while_loading :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == SLoad |-> !col_valid_o);

  records_in_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid_o |-> state_q == SPass);

  slot_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_take && !cmd_i.check_only |-> cmd_i.slot_bytes >= 8'd16 && cmd_i.slot_bytes <= 8'd80 &&
      cmd_i.slot_bytes[3:0] == '0);
`endif

endmodule
