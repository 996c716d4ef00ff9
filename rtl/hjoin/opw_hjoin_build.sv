// =============================================================================
// opw_hjoin_build.sv : Hash table build by bucket read-modify-write
// =============================================================================

module opw_hjoin_build
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_sync_ni,
    input  logic               start_i,
    input  job_id_t            job_i,
    input  pasid_t             pasid_i,
    input  addr_t              chain_base_i,
    input  spm_line_t          area_base_i,
    input  hj_layout_t         layout_i,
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

  // ===========================================================================
  // Insert queue and line reads
  // ===========================================================================

  logic            run;
  logic            stop;
  seq_t            done_seq;
  hj_build_pend_t  pend;
  spm_rsp_t  [1:0] rsp;
  logic            head_valid;
  logic            head_pop;
  logic            read_idle;

  opw_hjoin_build_read u_read (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_sync_ni),
      .start_i           (start_i),
      .job_i             (job_i),
      .keep_null_i       (keep_null_i),
      .run_i             (run),
      .stop_i            (stop),
      .done_seq_i        (done_seq),
      .in_i              (in_i),
      .in_valid_i        (in_valid_i),
      .in_ready_o        (in_ready_o),
      .spm_rd_req_o      (spm_rd_req_o),
      .spm_rd_req_valid_o(spm_rd_req_valid_o),
      .spm_rd_req_ready_i(spm_rd_req_ready_i),
      .spm_rd_rsp_i      (spm_rd_rsp_i),
      .spm_rd_rsp_valid_i(spm_rd_rsp_valid_i),
      .pend_o            (pend),
      .rsp_o             (rsp),
      .head_valid_o      (head_valid),
      .head_pop_i        (head_pop),
      .idle_o            (read_idle)
  );

  // ===========================================================================
  // Slot choice and chain placement
  // ===========================================================================

  logic [$clog2(BuildWriteDepth+1)-1:0] write_count;
  hj_build_write_t                      write;
  logic                                 write_push;
  logic                                 ecc_error;
  logic                                 overflow;
  logic                                 slot_busy;
  logic                                 flush_left;
  ptr_t                                 flush_line;
  line_t                                flush_data;
  logic                                 flush_go;
  ptr_t                                 memory_used;
  logic [SpmLineWidth:0]                overflow_used;

  opw_hjoin_build_slot u_slot (
      .clk_i          (clk_i),
      .rst_sync_ni    (rst_sync_ni),
      .start_i        (start_i),
      .layout_i       (layout_i),
      .stop_i         (stop),
      .pend_i         (pend),
      .rsp_i          (rsp),
      .head_valid_i   (head_valid),
      .head_pop_o     (head_pop),
      .write_count_i  (write_count),
      .write_o        (write),
      .write_push_o   (write_push),
      .ecc_error_o    (ecc_error),
      .overflow_o     (overflow),
      .busy_o         (slot_busy),
      .flush_left_o   (flush_left),
      .flush_line_o   (flush_line),
      .flush_data_o   (flush_data),
      .flush_go_i     (flush_go),
      .memory_used_o  (memory_used),
      .overflow_used_o(overflow_used)
  );

  // ===========================================================================
  // Line writes and pass control
  // ===========================================================================

  opw_hjoin_build_write u_write (
      .clk_i               (clk_i),
      .rst_sync_ni         (rst_sync_ni),
      .start_i             (start_i),
      .job_i               (job_i),
      .pasid_i             (pasid_i),
      .chain_base_i        (chain_base_i),
      .area_base_i         (area_base_i),
      .layout_i            (layout_i),
      .no_room_i           (no_room_i),
      .kill_i              (kill_i),
      .in_done_i           (in_done_i),
      .done_o              (done_o),
      .status_o            (status_o),
      .run_o               (run),
      .stop_o              (stop),
      .done_seq_o          (done_seq),
      .read_idle_i         (read_idle),
      .slot_busy_i         (slot_busy),
      .ecc_error_i         (ecc_error),
      .overflow_i          (overflow),
      .write_i             (write),
      .write_push_i        (write_push),
      .write_count_o       (write_count),
      .flush_left_i        (flush_left),
      .flush_line_i        (flush_line),
      .flush_data_i        (flush_data),
      .flush_go_o          (flush_go),
      .memory_used_i       (memory_used),
      .overflow_used_i     (overflow_used),
      .spm_wr_req_o        (spm_wr_req_o),
      .spm_wr_req_valid_o  (spm_wr_req_valid_o),
      .spm_wr_req_ready_i  (spm_wr_req_ready_i),
      .chain_wr_req_o      (chain_wr_req_o),
      .chain_wr_req_valid_o(chain_wr_req_valid_o),
      .chain_wr_req_ready_i(chain_wr_req_ready_i),
      .chain_wr_rsp_valid_i(chain_wr_rsp_valid_i),
      .chain_wr_rsp_ready_o(chain_wr_rsp_ready_o)
  );

endmodule
