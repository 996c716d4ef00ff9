// =============================================================================
// opw_norm.sv : Row assembly and byte-comparable key records
// =============================================================================

module opw_norm
  import opw_pkg::*;
  import opw_norm_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg
) (
    input  logic         clk_i,
    input  logic         rst_sync_ni,
    input  norm_cmd_t    cmd_i,
    input  logic         cmd_valid_i,
    output logic         cmd_ready_o,
    output engine_done_t done_o,
    output logic         done_valid_o,
    input  col_beat_t    col_i,
    input  logic         col_valid_i,
    output logic         col_ready_o,
    output slot_beat_t   rec_o,
    output logic         rec_valid_o,
    input  logic         rec_ready_i,
    input  job_mask_t    job_kill_next_i
);

  // ===========================================================================
  // Connections
  // ===========================================================================

  logic                                                         flush;
  key_cfg_t   [     MaxKeyCols-1:0]                             key;
  logic       [     MaxKeyCols-1:0]                             key_used;
  logic       [                7:0]                             slot_bytes;
  logic       [                2:0]                             group_rows;
  logic                                                         stage_valid;
  beat_t      [     MaxKeyCols-1:0]                             key_data;
  logic       [     MaxKeyCols-1:0][                 6:0]       offset;
  logic       [     MaxKeyCols-1:0][    RowsPerCycle-1:0]       nulls;
  logic       [   RowsPerCycle-1:0][                63:0]       row_id;
  logic       [                2:0]                             rows;
  logic                                                         last;
  logic       [GroupCountWidth-1:0]                             groups_held;
  key_bytes_t [     MaxKeyCols-1:0]                             placed0;
  logic       [     MaxKeyCols-1:0][RowKeyBytes[1]*8-1:0]       placed1;
  logic       [     MaxKeyCols-1:0][                 1:0][63:0] placed23;
  group_t                                                       group;
  logic                                                         group_valid;
  logic                                                         group_ready;

  // ===========================================================================
  // Tiles and row walk
  // ===========================================================================

  opw_norm_tile #(
      .Cfg(Cfg)
  ) u_tile (
      .clk_i          (clk_i),
      .rst_sync_ni    (rst_sync_ni),
      .cmd_i          (cmd_i),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_ready_o    (cmd_ready_o),
      .done_o         (done_o),
      .done_valid_o   (done_valid_o),
      .col_i          (col_i),
      .col_valid_i    (col_valid_i),
      .col_ready_o    (col_ready_o),
      .job_kill_next_i(job_kill_next_i),
      .flush_o        (flush),
      .key_o          (key),
      .key_used_o     (key_used),
      .slot_bytes_o   (slot_bytes),
      .group_rows_o   (group_rows),
      .stage_valid_o  (stage_valid),
      .key_data_o     (key_data),
      .offset_o       (offset),
      .nulls_o        (nulls),
      .row_id_o       (row_id),
      .rows_o         (rows),
      .last_o         (last),
      .groups_held_i  (groups_held),
      .rec_valid_i    (rec_valid_o),
      .rec_ready_i    (rec_ready_i),
      .rec_eop_i      (rec_o.eop)
  );

  // ===========================================================================
  // Key columns
  // ===========================================================================

  for (genvar k = 0; k < MaxKeyCols; k++) begin : g_col
    opw_norm_col u_col (
        .clk_i     (clk_i),
        .key_i     (key[k]),
        .used_i    (key_used[k]),
        .valid_i   (stage_valid),
        .beat_i    (key_data[k]),
        .offset_i  (offset[k]),
        .nulls_i   (nulls[k]),
        .placed0_o (placed0[k]),
        .placed1_o (placed1[k]),
        .placed23_o(placed23[k])
    );
  end

  // ===========================================================================
  // Records and lanes
  // ===========================================================================

  opw_norm_key u_key (
      .clk_i        (clk_i),
      .rst_sync_ni  (rst_sync_ni),
      .flush_i      (flush),
      .slot_bytes_i (slot_bytes),
      .group_rows_i (group_rows),
      .valid_i      (stage_valid),
      .placed0_i    (placed0),
      .placed1_i    (placed1),
      .placed23_i   (placed23),
      .row_id_i     (row_id),
      .rows_i       (rows),
      .last_i       (last),
      .group_o      (group),
      .group_valid_o(group_valid),
      .group_ready_i(group_ready),
      .groups_held_o(groups_held)
  );

  opw_norm_pack u_pack (
      .clk_i        (clk_i),
      .rst_sync_ni  (rst_sync_ni),
      .flush_i      (flush),
      .group_i      (group),
      .group_valid_i(group_valid),
      .group_ready_o(group_ready),
      .rec_o        (rec_o),
      .rec_valid_o  (rec_valid_o),
      .rec_ready_i  (rec_ready_i)
  );

endmodule
