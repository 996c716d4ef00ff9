// =============================================================================
// opw_hjoin_probe_emit.sv : Probe emission, chain walk and compares
// =============================================================================

module opw_hjoin_probe_emit
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
(
    input  logic                                                    clk_i,
    input  logic                                                    rst_sync_ni,
    input  logic                                                    start_i,
    input  job_id_t                                                 job_i,
    input  pasid_t                                                  pasid_i,
    input  addr_t                                                   chain_base_i,
    input  spm_line_t                                               area_base_i,
    input  logic           [    SpmLineWidth:0]                     area_lines_i,
    input  spm_line_t                                               bitmap_base_i,
    input  join_type_e                                              join_type_i,
    input  logic                                                    long_i,
    input  spm_line_t                                               tuple_base_i,
    input  logic           [               2:0]                     slot_lanes_i,
    input  logic                                                    kill_i,
    input  logic                                                    stop_i,
    input  logic                                                    eop_i,
    input  logic                                                    mark_flush_i,
    input  logic                                                    probes_done_i,
    // window head of short keys
    input  probe_group_t                                            head_i,
    input  spm_rsp_t       [    ProbePorts-1:0]                     rsp_head_i,
    input  logic           [         Lanes-1:0][2*SlotsPerLine-1:0] lane_match_i,
    input  link_t          [    ProbePorts-1:0]                     port_link_i,
    input  logic           [         Lanes-1:0][               1:0] lane_walk_i,
    input  logic                                                    head_ready_i,
    input  logic                                                    head_ecc_i,
    // confirm head of long keys
    input  probe_confirm_t                                          confirm_i,
    input  logic                                                    complete_i,
    input  logic           [2*SlotsPerLine-1:0]                     equal_i,
    input  logic           [2*SlotsPerLine-1:0][              63:0] equal_row_i,
    input  logic           [             511:0]                     walk_key_i,
    output logic                                                    load_o,
    output logic                                                    load_ecc_o,
    output logic                                                    quiet_o,
    output logic                                                    mark_idle_o,
    output logic                                                    ecc_error_o,
    output logic                                                    mem_error_o,
    output ptr_t                                                    mem_error_line_o,
    output logic                                                    bad_o,
    output logic                                                    idle_o,
    output logic                                                    out_free_o,
    output slot_beat_t                                              stream_o,
    output logic                                                    stream_valid_o,
    input  logic                                                    stream_ready_i,
    // chain walk and match-bit reads on the shared last port
    output spm_line_t                                               walk_line_o,
    output logic                                                    walk_valid_o,
    input  logic                                                    walk_ready_i,
    input  logic                                                    walk_rsp_valid_i,
    output spm_line_t                                               mark_line_o,
    output logic                                                    mark_valid_o,
    input  logic                                                    mark_ready_i,
    input  logic                                                    mark_rsp_valid_i,
    input  spm_rsp_t                                                side_rsp_i,
    output spm_req_t                                                spm_wr_req_o,
    output logic                                                    spm_wr_req_valid_o,
    input  logic                                                    spm_wr_req_ready_i,
    // chain compares of long keys on ports 2 and 3
    output spm_req_t       [               1:0]                     spm_rd_req_o,
    output logic           [               1:0]                     spm_rd_req_valid_o,
    input  logic           [               1:0]                     spm_rd_req_ready_i,
    input  spm_rsp_t       [               1:0]                     spm_rd_rsp_i,
    input  logic           [               1:0]                     spm_rd_rsp_valid_i,
    output rd_bulk_req_t                                            chain_rd_req_o,
    output logic                                                    chain_rd_req_valid_o,
    input  logic                                                    chain_rd_req_ready_i,
    input  line_t                                                   chain_rd_data_i,
    input  logic                                                    chain_rd_error_i,
    input  logic                                                    chain_rd_rsp_valid_i,
    output logic                                                    chain_rd_rsp_ready_o
);

  /* verilator lint_off PINCONNECTEMPTY */

  // ===========================================================================
  // Chain walk signals
  // ===========================================================================

  logic walk_start;
  logic [63:0] walk_key;
  link_t [1:0] walk_links;
  logic walk_active;
  logic emit_free;
  logic walk_busy;
  logic walk_found;
  logic walk_done;
  logic walk_ecc;
  logic [63:0] walk_row;
  logic [PosWidth-1:0] walk_pos;
  logic walk_match_valid;
  logic walk_take;
  logic [ChainSlots-1:0] walk_matches;
  logic [ChainSlots-1:0][63:0] walk_rows;
  logic walk_take_all;
  logic chain_take;
  logic chain_emit;
  logic [63:0] chain_row;
  logic [PosWidth-1:0] chain_pos;
  logic chain_found;
  logic chain_finish;

  // ===========================================================================
  // Output beat signals
  // ===========================================================================

  logic [3:0][ProbePorts-1:0][SlotsPerLine-1:0] take_slot;
  logic [3:0][Lanes-1:0] take_lane;
  logic [3:0] take_fallback;
  logic [2:0] pick_count;
  logic walk_emit;
  logic walk_emit_all;
  logic walk_fallback;
  logic [1:0] walk_lane;
  logic [63:0] walk_probe;
  logic [63:0] result_row;
  logic [ChainSlots-1:0] result_matches;
  logic [ChainSlots-1:0][63:0] result_rows;
  logic [1:0][127:0] beat_low;
  logic [1:0][127:0] beat_high;
  logic [2:0] beat_lanes;
  logic beat_eop;

  // ===========================================================================
  // Emit order and match bits
  // ===========================================================================

  opw_hjoin_probe_pick u_pick (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_sync_ni),
      .start_i           (start_i),
      .job_i             (job_i),
      .area_base_i       (area_base_i),
      .bitmap_base_i     (bitmap_base_i),
      .join_type_i       (join_type_i),
      .long_i            (long_i),
      .stop_i            (stop_i),
      .eop_i             (eop_i),
      .mark_flush_i      (mark_flush_i),
      .probes_done_i     (probes_done_i),
      .head_i            (head_i),
      .lane_match_i      (lane_match_i),
      .port_link_i       (port_link_i),
      .lane_walk_i       (lane_walk_i),
      .head_ready_i      (head_ready_i),
      .head_ecc_i        (head_ecc_i),
      .confirm_i         (confirm_i),
      .complete_i        (complete_i),
      .equal_i           (equal_i),
      .load_o            (load_o),
      .load_ecc_o        (load_ecc_o),
      .quiet_o           (quiet_o),
      .mark_idle_o       (mark_idle_o),
      .ecc_error_o       (ecc_error_o),
      .out_free_o        (out_free_o),
      .stream_valid_o    (stream_valid_o),
      .stream_ready_i    (stream_ready_i),
      .take_slot_o       (take_slot),
      .take_lane_o       (take_lane),
      .take_fallback_o   (take_fallback),
      .pick_count_o      (pick_count),
      .walk_emit_o       (walk_emit),
      .walk_emit_all_o   (walk_emit_all),
      .walk_fallback_o   (walk_fallback),
      .walk_lane_o       (walk_lane),
      .walk_probe_o      (walk_probe),
      .walk_row_o        (result_row),
      .walk_matches_o    (result_matches),
      .walk_rows_o       (result_rows),
      .walk_start_o      (walk_start),
      .walk_key_o        (walk_key),
      .walk_links_o      (walk_links),
      .walk_active_o     (walk_active),
      .emit_free_o       (emit_free),
      .walk_busy_i       (walk_busy),
      .walk_found_i      (walk_found),
      .walk_done_i       (walk_done),
      .walk_ecc_i        (walk_ecc),
      .walk_pos_i        (walk_pos),
      .walk_match_valid_i(walk_match_valid),
      .walk_row_i        (walk_row),
      .walk_matches_i    (walk_matches),
      .walk_rows_i       (walk_rows),
      .walk_take_o       (walk_take),
      .walk_take_all_o   (walk_take_all),
      .chain_take_i      (chain_take),
      .chain_emit_i      (chain_emit),
      .chain_pos_i       (chain_pos),
      .chain_found_i     (chain_found),
      .chain_finish_i    (chain_finish),
      .mark_line_o       (mark_line_o),
      .mark_valid_o      (mark_valid_o),
      .mark_ready_i      (mark_ready_i),
      .mark_rsp_valid_i  (mark_rsp_valid_i),
      .side_rsp_i        (side_rsp_i),
      .spm_wr_req_o      (spm_wr_req_o),
      .spm_wr_req_valid_o(spm_wr_req_valid_o),
      .spm_wr_req_ready_i(spm_wr_req_ready_i)
  );

  // ===========================================================================
  // Output beat
  // ===========================================================================

  opw_hjoin_probe_beat #(
      .FirstLane(0)
  ) u_beat_low (
      .clk_i          (clk_i),
      .rst_sync_ni    (rst_sync_ni),
      .join_type_i    (join_type_i),
      .long_i         (long_i),
      .eop_i          (eop_i),
      .head_i         (head_i),
      .rsp_head_i     (rsp_head_i),
      .confirm_i      (confirm_i),
      .equal_row_i    (equal_row_i),
      .load_i         (load_o),
      .take_slot_i    (take_slot),
      .take_lane_i    (take_lane),
      .take_fallback_i(take_fallback),
      .pick_count_i   (pick_count),
      .out_free_i     (out_free_o),
      .walk_emit_i    (walk_emit),
      .walk_emit_all_i(walk_emit_all),
      .walk_fallback_i(walk_fallback),
      .walk_probe_i   (walk_probe),
      .walk_lane_i    (walk_lane),
      .walk_row_i     (result_row),
      .chain_row_i    (chain_row),
      .walk_matches_i (result_matches),
      .walk_rows_i    (result_rows),
      .data_o         (beat_low),
      .lanes_o        (beat_lanes),
      .eop_o          (beat_eop)
  );

  opw_hjoin_probe_beat #(
      .FirstLane(2)
  ) u_beat_high (
      .clk_i          (clk_i),
      .rst_sync_ni    (rst_sync_ni),
      .join_type_i    (join_type_i),
      .long_i         (long_i),
      .eop_i          (eop_i),
      .head_i         (head_i),
      .rsp_head_i     (rsp_head_i),
      .confirm_i      (confirm_i),
      .equal_row_i    (equal_row_i),
      .load_i         (load_o),
      .take_slot_i    (take_slot),
      .take_lane_i    (take_lane),
      .take_fallback_i(take_fallback),
      .pick_count_i   (pick_count),
      .out_free_i     (out_free_o),
      .walk_emit_i    (walk_emit),
      .walk_emit_all_i(walk_emit_all),
      .walk_fallback_i(walk_fallback),
      .walk_probe_i   (walk_probe),
      .walk_lane_i    (walk_lane),
      .walk_row_i     (result_row),
      .chain_row_i    (chain_row),
      .walk_matches_i (result_matches),
      .walk_rows_i    (result_rows),
      .data_o         (beat_high),
      .lanes_o        (),
      .eop_o          ()
  );

  assign stream_o = '{data: {beat_high, beat_low}, lanes: beat_lanes, eos: 1'b0, eop: beat_eop};

  // ===========================================================================
  // Chain walk
  // ===========================================================================

  opw_hjoin_walk u_walk (
      .clk_i               (clk_i),
      .rst_sync_ni         (rst_sync_ni),
      .job_i               (job_i),
      .pasid_i             (pasid_i),
      .chain_base_i        (chain_base_i),
      .area_base_i         (area_base_i),
      .area_lines_i        (area_lines_i),
      .kill_i              (kill_i),
      .start_i             (walk_start),
      .key_i               (walk_key),
      .links_i             (walk_links),
      .busy_o              (walk_busy),
      .found_o             (walk_found),
      .done_o              (walk_done),
      .ecc_error_o         (walk_ecc),
      .mem_error_o         (mem_error_o),
      .mem_error_line_o    (mem_error_line_o),
      .row_o               (walk_row),
      .pos_o               (walk_pos),
      .match_valid_o       (walk_match_valid),
      .match_take_i        (walk_take),
      .matches_o           (walk_matches),
      .rows_o              (walk_rows),
      .take_all_i          (walk_take_all),
      .spm_line_o          (walk_line_o),
      .spm_valid_o         (walk_valid_o),
      .spm_ready_i         (walk_ready_i),
      .spm_data_i          (side_rsp_i.rdata),
      .spm_bad_i           (side_rsp_i.uncorrectable),
      .spm_rsp_valid_i     (walk_rsp_valid_i),
      .chain_rd_req_o      (chain_rd_req_o),
      .chain_rd_req_valid_o(chain_rd_req_valid_o),
      .chain_rd_req_ready_i(chain_rd_req_ready_i),
      .chain_rd_data_i     (chain_rd_data_i),
      .chain_rd_error_i    (chain_rd_error_i),
      .chain_rd_rsp_valid_i(chain_rd_rsp_valid_i),
      .chain_rd_rsp_ready_o(chain_rd_rsp_ready_o)
  );

  // ===========================================================================
  // Chain compares of long keys
  // ===========================================================================

  opw_hjoin_probe_chain u_chain (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_sync_ni),
      .start_i           (start_i),
      .job_i             (job_i),
      .join_type_i       (join_type_i),
      .long_i            (long_i),
      .tuple_base_i      (tuple_base_i),
      .slot_lanes_i      (slot_lanes_i),
      .stop_i            (stop_i),
      .walk_key_i        (walk_key_i),
      .walk_start_i      (walk_start),
      .walk_active_i     (walk_active),
      .emit_free_i       (emit_free),
      .walk_busy_i       (walk_busy),
      .walk_done_i       (walk_done),
      .walk_index_i      (tuple_t'(walk_row)),
      .walk_pos_i        (walk_pos),
      .walk_match_valid_i(walk_match_valid),
      .walk_take_o       (chain_take),
      .emit_o            (chain_emit),
      .row_o             (chain_row),
      .pos_o             (chain_pos),
      .found_o           (chain_found),
      .finish_o          (chain_finish),
      .bad_o             (bad_o),
      .idle_o            (idle_o),
      .spm_rd_req_o      (spm_rd_req_o),
      .spm_rd_req_valid_o(spm_rd_req_valid_o),
      .spm_rd_req_ready_i(spm_rd_req_ready_i),
      .spm_rd_rsp_i      (spm_rd_rsp_i),
      .spm_rd_rsp_valid_i(spm_rd_rsp_valid_i)
  );

  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  stream_stable :
  assert property (@(posedge clk_i) disable iff (!rst_sync_ni)
      stream_valid_o && !stream_ready_i |=> stream_valid_o && $stable(
      stream_o
  ));
`endif

endmodule
