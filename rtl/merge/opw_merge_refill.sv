// =============================================================================
// opw_merge_refill.sv : Staging pool refill from memory for merge passes
// =============================================================================

module opw_merge_refill
  import opw_pkg::*;
  import opw_merge_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    input  job_id_t                   job_i,
    input  pasid_t                    pasid_i,
    input  spm_line_t                 pool_base_i,
    input  slot_lanes_t               slot_lanes_i,
    // leaf runs in memory
    input  mem_run_t                  run_i,
    input  leaf_t                     run_leaf_i,
    input  logic                      run_valid_i,
    output logic                      run_ready_o,
    // opw_rd bulk client
    output rd_bulk_req_t              refill_req_o,
    output logic                      refill_req_valid_o,
    input  logic                      refill_req_ready_i,
    input  rd_bulk_rsp_t              refill_rsp_i,
    input  logic                      refill_rsp_valid_i,
    output logic                      refill_rsp_ready_o,
    // pool writes
    output spm_req_t                  spm_req_o,
    output logic                      spm_req_valid_o,
    input  logic                      spm_req_ready_i,
    // pool lines to the fetch
    output logic         [Leaves-1:0] pool_avail_o,
    output spm_line_t    [Leaves-1:0] pool_line_o,
    input  logic                      pool_pop_i,
    input  leaf_t                     pool_pop_leaf_i,
    output logic                      busy_o
);

  localparam int unsigned ChunkLines = 16;  // one 1 KiB burst
  localparam int unsigned Chunks = 128;  // 128 KiB pool
  localparam int unsigned ChunkWidth = $clog2(Chunks);
  localparam int unsigned OwnChunks = 2;  // guaranteed to every leaf
  localparam int unsigned InflightDepth = 64;
  localparam int unsigned BeatDepth = 4;

  logic                  issue;
  leaf_t                 issue_leaf;
  logic [           4:0] issue_beats;
  logic                  issue_first;
  logic [           1:0] issue_first_lane;
  logic [    Leaves-1:0] wants;
  logic [    Leaves-1:0] key_clear;
  logic                  pop_frees;
  logic [ChunkWidth-1:0] free_head;
  logic                  free_valid;
  logic                  lists_ready;
  logic                  inflight_room;
  logic                  inflight_valid;
  logic                  favored_load;
  leaf_t                 favored_next;
  logic                  land;
  logic [ChunkWidth-1:0] land_chunk;
  logic                  run_accept;
  mem_run_t              next_run;

  // ===========================================================================
  // Leaf runs and burst choice
  // ===========================================================================

  opw_merge_refill_issue #(
      .Cfg       (Cfg),
      .ChunkLines(ChunkLines),
      .Chunks    (Chunks),
      .OwnChunks (OwnChunks)
  ) u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush_i),
      .job_i             (job_i),
      .pasid_i           (pasid_i),
      .run_i             (run_i),
      .run_leaf_i        (run_leaf_i),
      .run_valid_i       (run_valid_i),
      .run_ready_o       (run_ready_o),
      .run_accept_o      (run_accept),
      .next_run_i        (next_run),
      .refill_req_o      (refill_req_o),
      .refill_req_valid_o(refill_req_valid_o),
      .refill_req_ready_i(refill_req_ready_i),
      .free_valid_i      (free_valid),
      .lists_ready_i     (lists_ready),
      .inflight_room_i   (inflight_room),
      .pop_frees_i       (pop_frees),
      .pool_pop_leaf_i   (pool_pop_leaf_i),
      .favored_load_i    (favored_load),
      .favored_next_i    (favored_next),
      .issue_o           (issue),
      .issue_leaf_o      (issue_leaf),
      .issue_beats_o     (issue_beats),
      .issue_first_o     (issue_first),
      .issue_first_lane_o(issue_first_lane),
      .wants_o           (wants),
      .key_clear_o       (key_clear)
  );

  opw_merge_refill_next #(
      .Cfg(Cfg)
  ) u_next (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .run_i       (run_i),
      .run_leaf_i  (run_leaf_i),
      .run_accept_i(run_accept),
      .issue_leaf_i(issue_leaf),
      .next_run_o  (next_run)
  );

  // ===========================================================================
  // Chunk lists
  // ===========================================================================

  opw_merge_refill_lists #(
      .Cfg   (Cfg),
      .Chunks(Chunks)
  ) u_lists (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .pool_base_i    (pool_base_i),
      .issue_i        (issue),
      .issue_leaf_i   (issue_leaf),
      .issue_beats_i  (issue_beats),
      .free_head_o    (free_head),
      .free_valid_o   (free_valid),
      .ready_o        (lists_ready),
      .pop_frees_o    (pop_frees),
      .land_i         (land),
      .land_chunk_i   (land_chunk),
      .pool_avail_o   (pool_avail_o),
      .pool_line_o    (pool_line_o),
      .pool_pop_i     (pool_pop_i),
      .pool_pop_leaf_i(pool_pop_leaf_i)
  );

  // ===========================================================================
  // Landing and staged keys
  // ===========================================================================

  opw_merge_refill_land #(
      .Cfg          (Cfg),
      .Chunks       (Chunks),
      .InflightDepth(InflightDepth),
      .BeatDepth    (BeatDepth)
  ) u_land (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush_i),
      .job_i             (job_i),
      .pool_base_i       (pool_base_i),
      .slot_lanes_i      (slot_lanes_i),
      .issue_i           (issue),
      .issue_leaf_i      (issue_leaf),
      .issue_chunk_i     (free_head),
      .issue_beats_i     (issue_beats),
      .issue_first_i     (issue_first),
      .issue_first_lane_i(issue_first_lane),
      .inflight_room_o   (inflight_room),
      .inflight_valid_o  (inflight_valid),
      .refill_rsp_i      (refill_rsp_i),
      .refill_rsp_valid_i(refill_rsp_valid_i),
      .refill_rsp_ready_o(refill_rsp_ready_o),
      .spm_req_o         (spm_req_o),
      .spm_req_valid_o   (spm_req_valid_o),
      .spm_req_ready_i   (spm_req_ready_i),
      .land_o            (land),
      .land_chunk_o      (land_chunk),
      .wants_i           (wants),
      .key_clear_i       (key_clear),
      .favored_load_o    (favored_load),
      .favored_next_o    (favored_next)
  );

  assign busy_o = refill_req_valid_o || inflight_valid || !lists_ready;

endmodule
