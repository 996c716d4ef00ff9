// =============================================================================
// opw_merge_fetch.sv : Merge tree leaf fetch, issue and leaf groups
// =============================================================================

module opw_merge_fetch
  import opw_pkg::*;
  import opw_merge_pkg::*;
#(
    // Every unit module takes the configuration, whether or not it reads a field
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t Cfg = OpwDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                clk_i,
    input  logic                                rst_sync_ni,
    input  logic                                flush_next_i,
    input  logic                                from_memory_i,
    input  logic                                long_keys_i,
    input  slot_lanes_t                         slot_lanes_i,
    input  job_id_t                             job_i,
    // leaf runs, one a leaf and set
    input  leaf_run_t                           run_i,
    input  leaf_t                               run_leaf_i,
    input  logic                                run_valid_i,
    output logic                                run_ready_o,
    output logic        [      Leaves-1:0]      run_done_o,
    output logic        [      Leaves-1:0]      run_done_half_o,
    // staging pool lines
    input  logic        [      Leaves-1:0]      pool_avail_i,
    input  spm_line_t   [      Leaves-1:0]      pool_line_i,
    output logic                                pool_pop_o,
    output leaf_t                               pool_pop_leaf_o,
    // scratchpad read port
    output spm_req_t                            spm_req_o,
    output logic                                spm_req_valid_o,
    input  logic                                spm_req_ready_i,
    input  spm_rsp_t                            spm_rsp_i,
    input  logic                                spm_rsp_valid_i,
    // leaf storage
    output logic                                store_we_o,
    output leaf_t                               store_leaf_o,
    output store_line_t                         store_line_o,
    output beat_t                               store_data_o,
    input  logic        [      Leaves-1:0][1:0] release_i,
    output logic        [LanesPerBeat-1:0]      store_start_mask_o,
    output logic                                store_spill_o,
    output logic                                store_run_first_o,
    input  code_t       [LanesPerBeat-1:0]      line_codes_i,
    // leaf elements into the tree
    output burst_t      [      Leaves-1:0]      elem_o,
    output logic        [      Leaves-1:0]      elem_valid_o,
    input  logic        [      Leaves-1:0]      elem_ready_i,
    output logic                                busy_o
);

  logic                     draining;
  logic                     run_accept;
  logic        [Leaves-1:0] nxt_valid;
  logic        [Leaves-1:0] null_done;
  logic        [Leaves-1:0] run_half;
  logic        [Leaves-1:0] eligible;
  fetch_plan_t [Leaves-1:0] plan;
  logic                     pick_valid;
  leaf_t                    pick_leaf;
  logic                     line_valid;
  leaf_t                    line_leaf;
  code_entry_t              line_entry;
  line_codes_t              line_codes;
  logic        [Leaves-1:0] code_to_ram;
  code_slot_t  [Leaves-1:0] write_slot;
  logic        [Leaves-1:0] fill_want;
  code_slot_t  [Leaves-1:0] fill_slot;
  logic        [Leaves-1:0] fill_back;
  line_codes_t              fill_data;

  // ===========================================================================
  // Read issue and code RAM
  // ===========================================================================

  opw_merge_fetch_issue #(
      .Cfg(Cfg)
  ) u_issue (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_sync_ni),
      .flush_next_i      (flush_next_i),
      .from_memory_i     (from_memory_i),
      .long_keys_i       (long_keys_i),
      .job_i             (job_i),
      .draining_o        (draining),
      .run_leaf_i        (run_leaf_i),
      .run_valid_i       (run_valid_i),
      .run_ready_o       (run_ready_o),
      .run_accept_o      (run_accept),
      .nxt_valid_i       (nxt_valid),
      .null_done_i       (null_done),
      .run_half_i        (run_half),
      .run_done_o        (run_done_o),
      .run_done_half_o   (run_done_half_o),
      .eligible_i        (eligible),
      .plan_i            (plan),
      .pick_valid_o      (pick_valid),
      .pick_leaf_o       (pick_leaf),
      .pool_line_i       (pool_line_i),
      .pool_pop_o        (pool_pop_o),
      .pool_pop_leaf_o   (pool_pop_leaf_o),
      .spm_req_o         (spm_req_o),
      .spm_req_valid_o   (spm_req_valid_o),
      .spm_req_ready_i   (spm_req_ready_i),
      .spm_rsp_i         (spm_rsp_i),
      .spm_rsp_valid_i   (spm_rsp_valid_i),
      .store_we_o        (store_we_o),
      .store_leaf_o      (store_leaf_o),
      .store_line_o      (store_line_o),
      .store_data_o      (store_data_o),
      .store_start_mask_o(store_start_mask_o),
      .store_spill_o     (store_spill_o),
      .store_run_first_o (store_run_first_o),
      .line_codes_i      (line_codes_i),
      .line_valid_o      (line_valid),
      .line_leaf_o       (line_leaf),
      .line_entry_o      (line_entry),
      .line_codes_o      (line_codes),
      .code_to_ram_i     (code_to_ram),
      .write_slot_i      (write_slot),
      .fill_want_i       (fill_want),
      .fill_slot_i       (fill_slot),
      .fill_back_o       (fill_back),
      .fill_data_o       (fill_data),
      .busy_o            (busy_o)
  );

  // ===========================================================================
  // Leaf groups
  // ===========================================================================

  for (genvar g = 0; g < FetchGroups; g++) begin : g_group
    localparam int unsigned First = g * FetchGroupLeaves;

    opw_merge_fetch_group #(
        .Cfg  (Cfg),
        .First(First)
    ) u_group (
        .clk_i        (clk_i),
        .rst_sync_ni  (rst_sync_ni),
        .flush_next_i (flush_next_i),
        .from_memory_i(from_memory_i),
        .long_keys_i  (long_keys_i),
        .slot_lanes_i (slot_lanes_i),
        .draining_i   (draining),
        .run_i        (run_i),
        .run_leaf_i   (run_leaf_i),
        .run_accept_i (run_accept),
        .nxt_valid_o  (nxt_valid[First+:FetchGroupLeaves]),
        .null_done_o  (null_done[First+:FetchGroupLeaves]),
        .run_half_o   (run_half[First+:FetchGroupLeaves]),
        .pool_avail_i (pool_avail_i[First+:FetchGroupLeaves]),
        .eligible_o   (eligible[First+:FetchGroupLeaves]),
        .plan_o       (plan[First+:FetchGroupLeaves]),
        .pick_valid_i (pick_valid),
        .pick_leaf_i  (pick_leaf),
        .release_i    (release_i[First+:FetchGroupLeaves]),
        .line_valid_i (line_valid),
        .line_leaf_i  (line_leaf),
        .line_entry_i (line_entry),
        .line_codes_i (line_codes),
        .code_to_ram_o(code_to_ram[First+:FetchGroupLeaves]),
        .write_slot_o (write_slot[First+:FetchGroupLeaves]),
        .fill_want_o  (fill_want[First+:FetchGroupLeaves]),
        .fill_slot_o  (fill_slot[First+:FetchGroupLeaves]),
        .fill_back_i  (fill_back[First+:FetchGroupLeaves]),
        .fill_data_i  (fill_data),
        .elem_o       (elem_o[First+:FetchGroupLeaves]),
        .elem_valid_o (elem_valid_o[First+:FetchGroupLeaves]),
        .elem_ready_i (elem_ready_i[First+:FetchGroupLeaves])
    );
  end

endmodule
