// =============================================================================
// opw_part_scatter.sv : Scatter banks, dispatch and shared port
// =============================================================================

module opw_part_scatter
  import opw_pkg::*;
  import opw_part_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_sync_ni,
    input  logic                           flush_i,
    input  logic                           kill_i,
    input  job_id_t                        job_i,
    input  lanes_t                         lanes_i,
    input  logic        [             3:0] bits_i,
    input  logic        [             2:0] stage_shift_i,
    input  logic        [             2:0] ring_shift_i,
    input  spm_line_t                      area_base_i,
    input  logic        [             5:0] page_base_i,
    input  logic                           run_i,
    input  group_part_t                    group_part_i,
    input  logic                           group_valid_i,
    output logic                           part_pop_o,
    output logic                           group_done_o,
    output logic                           lane_read_o,
    input  lane_t       [ WindowLanes-1:0] lane_i,
    output logic                           input_done_o,
    input  logic                           drain_i,
    output logic                           drain_done_o,
    output logic        [            63:0] records_o,
    input  logic                           init_valid_i,
    input  part_t                          init_part_i,
    input  part_state_t                    init_state_i,
    output spm_req_t                       spm_wr_req_o,
    output logic                           spm_wr_req_valid_o,
    input  logic                           spm_wr_req_ready_i,
    output flush_t                         flush_o,
    output logic                           flush_valid_o,
    input  logic                           flush_ready_i,
    output part_t       [ScatterBanks-1:0] query_part_o,
    output ring_t       [ScatterBanks-1:0] query_ring_o,
    output staged_t     [ScatterBanks-1:0] query_slot_o,
    input  logic        [ScatterBanks-1:0] hazard_i,
    output logic                           wr_accept_o,
    output logic                           busy_o
);

  bank_entry_t [ScatterBanks-1:0] entry;
  logic        [ScatterBanks-1:0] entry_valid;
  bank_count_t [ScatterBanks-1:0] bank_count;
  logic        [ScatterBanks-1:0] bank_busy;
  logic        [ScatterBanks-1:0] port_req;
  logic        [ScatterBanks-1:0] port_grant;
  logic        [ScatterBanks-1:0] line_out;
  spm_line_t   [ScatterBanks-1:0] line_addr;
  beat_t       [ScatterBanks-1:0] line_data;
  flush_t      [ScatterBanks-1:0] stage;
  logic        [ScatterBanks-1:0] stage_valid;
  logic                           dispatch_busy;
  logic                           port_busy;

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  opw_part_dispatch u_dispatch (
      .clk_i        (clk_i),
      .rst_sync_ni  (rst_sync_ni),
      .flush_i      (flush_i),
      .kill_i       (kill_i),
      .lanes_i      (lanes_i),
      .bits_i       (bits_i),
      .run_i        (run_i),
      .group_part_i (group_part_i),
      .group_valid_i(group_valid_i),
      .part_pop_o   (part_pop_o),
      .group_done_o (group_done_o),
      .lane_read_o  (lane_read_o),
      .lane_i       (lane_i),
      .input_done_o (input_done_o),
      .drain_i      (drain_i),
      .drain_done_o (drain_done_o),
      .records_o    (records_o),
      .entry_o      (entry),
      .entry_valid_o(entry_valid),
      .bank_count_i (bank_count),
      .bank_busy_i  (bank_busy),
      .busy_o       (dispatch_busy)
  );

  // ===========================================================================
  // Banks
  // ===========================================================================

  for (genvar b = 0; b < ScatterBanks; b++) begin : g_bank
    logic init_here;

    assign init_here = init_valid_i && (init_part_i[BankBits-1:0] == BankBits'(b));

    opw_part_bank u_bank (
        .clk_i        (clk_i),
        .rst_sync_ni  (rst_sync_ni),
        .flush_i      (flush_i),
        .kill_i       (kill_i),
        .lanes_i      (lanes_i),
        .stage_shift_i(stage_shift_i),
        .ring_shift_i (ring_shift_i),
        .area_base_i  (area_base_i),
        .page_base_i  (page_base_i),
        .entry_i      (entry[b]),
        .entry_valid_i(entry_valid[b]),
        .count_o      (bank_count[b]),
        .init_valid_i (init_here),
        .init_addr_i  (init_part_i[MaxPartBits-1:BankBits]),
        .init_state_i (init_state_i),
        .port_req_o   (port_req[b]),
        .port_grant_i (port_grant[b]),
        .query_part_o (query_part_o[b]),
        .query_ring_o (query_ring_o[b]),
        .query_slot_o (query_slot_o[b]),
        .hazard_i     (hazard_i[b]),
        .line_out_o   (line_out[b]),
        .line_addr_o  (line_addr[b]),
        .line_data_o  (line_data[b]),
        .flush_o      (stage[b]),
        .flush_valid_o(stage_valid[b]),
        .busy_o       (bank_busy[b])
    );
  end

  // ===========================================================================
  // Shared port
  // ===========================================================================

  opw_part_port u_port (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_sync_ni),
      .flush_i           (flush_i),
      .job_i             (job_i),
      .req_i             (port_req),
      .grant_o           (port_grant),
      .line_out_i        (line_out),
      .line_addr_i       (line_addr),
      .line_data_i       (line_data),
      .stage_i           (stage),
      .stage_valid_i     (stage_valid),
      .flush_ready_i     (flush_ready_i),
      .spm_wr_req_o      (spm_wr_req_o),
      .spm_wr_req_valid_o(spm_wr_req_valid_o),
      .spm_wr_req_ready_i(spm_wr_req_ready_i),
      .flush_o           (flush_o),
      .flush_valid_o     (flush_valid_o),
      .wr_accept_o       (wr_accept_o),
      .busy_o            (port_busy)
  );

  assign busy_o = dispatch_busy || port_busy;

endmodule
