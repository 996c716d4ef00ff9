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
    input  logic               clk_i,
    input  logic               rst_sync_ni,
    input  filt_cmd_t          cmd_i,
    input  logic               cmd_valid_i,
    output logic               cmd_ready_o,
    output engine_done_t       done_o,
    output logic               done_valid_o,
    output rd_ctrl_req_t       rd_req_o,
    output logic               rd_req_valid_o,
    input  logic               rd_req_ready_i,
    input  rd_ctrl_rsp_t       rd_rsp_i,
    input  logic               rd_rsp_valid_i,
    output logic               rd_rsp_ready_o,
    input  rec_dest_e          dest_i,
    input  logic               raw_i,
    input  col_beat_t          col_i,
    input  logic               col_valid_i,
    output logic               col_ready_o,
    output col_beat_t          col_o,
    output logic         [1:0] col_valid_o,
    input  logic         [1:0] col_ready_i,
    input  slot_beat_t   [1:0] rec_i,
    input  logic         [1:0] rec_valid_i,
    output logic         [1:0] rec_ready_o,
    output slot_beat_t         rec_o,
    output logic         [2:0] rec_valid_o,
    input  logic         [2:0] rec_ready_i,
    input  job_mask_t          job_kill_next_i
);

  logic                           flush;
  pred_t      [MaxPredicates-1:0] pred;
  logic       [MaxPredicates-1:0] present;
  logic                           load_done;
  status_e                        load_status;
  logic                           load_busy;
  eval_beat_t                     eval_beat;
  logic       [MaxPredicates-1:0] eval_valid;
  logic       [MaxPredicates-1:0] eval_ready;
  tile_mask_t [MaxPredicates-1:0] pred_mask;
  logic       [MaxPredicates-1:0] pred_mask_valid;
  logic       [MaxPredicates-1:0] pred_mask_ready;
  logic       [MaxPredicates-1:0] row_we;
  logic       [      InSlots-1:0] row_slots;
  logic       [MaxPredicates-1:0] word_we;
  logic       [PredWordWidth-1:0] word_waddr;
  word_t                          word_wdata;
  logic       [MaxPredicates-1:0] load_re;
  logic       [PredWordWidth-1:0] load_raddr;
  word_t      [MaxPredicates-1:0] word_rdata;

  // ===========================================================================
  // Commands, program, masks, tree and records
  // ===========================================================================

  opw_filt_front u_front (
      .clk_i            (clk_i),
      .rst_sync_ni      (rst_sync_ni),
      .cmd_i            (cmd_i),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_ready_o      (cmd_ready_o),
      .done_o           (done_o),
      .done_valid_o     (done_valid_o),
      .rd_req_o         (rd_req_o),
      .rd_req_valid_o   (rd_req_valid_o),
      .rd_req_ready_i   (rd_req_ready_i),
      .rd_rsp_i         (rd_rsp_i),
      .rd_rsp_valid_i   (rd_rsp_valid_i),
      .rd_rsp_ready_o   (rd_rsp_ready_o),
      .dest_i           (dest_i),
      .raw_i            (raw_i),
      .rec_i            (rec_i),
      .rec_valid_i      (rec_valid_i),
      .rec_ready_o      (rec_ready_o),
      .rec_o            (rec_o),
      .rec_valid_o      (rec_valid_o),
      .rec_ready_i      (rec_ready_i),
      .job_kill_next_i  (job_kill_next_i),
      .flush_o          (flush),
      .pred_o           (pred),
      .present_o        (present),
      .load_done_o      (load_done),
      .load_status_o    (load_status),
      .load_busy_o      (load_busy),
      .pred_mask_i      (pred_mask),
      .pred_mask_valid_i(pred_mask_valid),
      .pred_mask_ready_o(pred_mask_ready),
      .row_we_o         (row_we),
      .row_slots_o      (row_slots),
      .word_we_o        (word_we),
      .word_waddr_o     (word_waddr),
      .word_wdata_o     (word_wdata),
      .load_re_o        (load_re),
      .load_raddr_o     (load_raddr),
      .word_rdata_i     (word_rdata)
  );

  // ===========================================================================
  // Column intake and evaluator beats
  // ===========================================================================

  opw_filt_route u_route (
      .clk_i          (clk_i),
      .rst_sync_ni    (rst_sync_ni),
      .cmd_i          (cmd_i),
      .cmd_valid_i    (cmd_valid_i),
      .job_kill_next_i(job_kill_next_i),
      .raw_i          (raw_i),
      .pred_i         (pred),
      .present_i      (present),
      .load_done_i    (load_done),
      .load_status_i  (load_status),
      .load_busy_i    (load_busy),
      .rec_eop_i      (rec_o.eop),
      .rec_valid_i    (rec_valid_o),
      .rec_ready_i    (rec_ready_i),
      .col_i          (col_i),
      .col_valid_i    (col_valid_i),
      .col_ready_o    (col_ready_o),
      .col_o          (col_o),
      .col_valid_o    (col_valid_o),
      .col_ready_i    (col_ready_i),
      .eval_beat_o    (eval_beat),
      .eval_valid_o   (eval_valid),
      .eval_ready_i   (eval_ready)
  );

  // ===========================================================================
  // One evaluator a predicate
  // ===========================================================================

  for (genvar p = 0; p < MaxPredicates; p++) begin : g_eval
    opw_filt_eval u_eval (
        .clk_i       (clk_i),
        .rst_sync_ni (rst_sync_ni),
        .flush_i     (flush),
        .pred_i      (pred[p]),
        .beat_i      (eval_beat),
        .beat_valid_i(eval_valid[p]),
        .beat_ready_o(eval_ready[p]),
        .mask_o      (pred_mask[p]),
        .mask_valid_o(pred_mask_valid[p]),
        .mask_ready_i(pred_mask_ready[p]),
        .row_we_i    (row_we[p]),
        .row_slots_i (row_slots),
        .row_wdata_i (word_wdata),
        .word_we_i   (word_we[p]),
        .word_waddr_i(word_waddr),
        .word_wdata_i(word_wdata),
        .load_re_i   (load_re[p]),
        .load_raddr_i(load_raddr),
        .word_rdata_o(word_rdata[p])
    );
  end

endmodule
