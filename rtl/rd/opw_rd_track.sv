// =============================================================================
// opw_rd_track.sv : Read DMA ID pool, burst counts and caps
// =============================================================================

module opw_rd_track
  import opw_pkg::*;
#(
    parameter  opw_cfg_t    Cfg         = OpwDefaultCfg,
    parameter  int unsigned NumCtrl     = opw_rd_pkg::RdNumCtrl,
    parameter  int unsigned NumBulk     = opw_rd_pkg::RdNumBulk,
    parameter  int unsigned NumSlots    = opw_rd_pkg::RdNumSlots,
    parameter  int unsigned CtrlBursts  = opw_rd_pkg::RdCtrlBursts,
    parameter  int unsigned ChainBursts = RdChainBursts,
    parameter  type         ctrl_meta_t = opw_rd_pkg::rd_ctrl_meta_t,
    parameter  type         issue_t     = opw_rd_pkg::rd_issue_t,
    localparam int unsigned CountWidth  = $clog2(NumSlots + 1)
) (
    input  logic                             clk_i,
    input  logic                             rst_sync_ni,
    // AR grants
    input  logic                             grant_ctrl_i,
    input  logic                             grant_bulk_i,
    input  logic       [           2:0]      ctrl_pick_i,
    input  logic       [           2:0]      bulk_pick_i,
    // The PASID of a grant is used on AR only
    /* verilator lint_off UNUSEDSIGNAL */
    input  issue_t                           grant_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  axi_id_t                          free_id_i,
    // last R beat of a burst
    input  logic                             r_last_i,
    input  axi_id_t                          r_id_i,
    // reorder buffer read-out
    input  logic                             rob_re_i,
    input  logic       [           2:0]      rc_pick_i,
    input  logic                             rd_burst_end_i,
    input  axi_id_t                          rd_slot_i,
    input  logic       [   NumBulk-1:0]      order_pop_i,
    input  logic       [   NumBulk-1:0]      order_ready_i,
    // control slot metadata
    output ctrl_meta_t [   NumCtrl-1:0]      ctrl_meta_o,
    output logic       [   NumCtrl-1:0]      ctrl_meta_valid_o,
    output logic       [   NumCtrl-1:0]      ctrl_meta_ready_o,
    input  logic       [   NumCtrl-1:0]      ctrl_meta_pop_i,
    // issue state
    output logic       [   NumCtrl-1:0][4:0] ctrl_free_o,
    output logic       [   NumCtrl-1:0][4:0] ctrl_out_o,
    output logic       [CountWidth-1:0]      bulk_out_o,
    output logic       [CountWidth-1:0]      lent_o,
    output logic                             scan_lend_o,
    output logic       [  NumSlots-1:0]      id_free_o,
    output logic       [   NumBulk-1:0]      bulk_ready_o,
    output logic                             scan_grant_o,
    input  logic                             gather_i,
    input  logic       [           1:0]      refill_wait_i,
    // job bursts on the port or in the reorder buffer
    input  logic                             chain_end_i,
    input  job_id_t                          chain_end_job_i,
    input  logic                             rd_end_i,
    input  job_id_t                          rd_end_job_i,
    output job_mask_t                        job_busy_o,
    // scan delivery plan
    input  logic                             striped_i,
    input  logic                             flush_i,
    input  logic       [          16:0]      plan_beats_i,
    input  logic                             plan_keep_i,
    input  logic       [           3:0]      scan_stream_i,
    output logic       [           3:0]      grant_stream_o,
    output logic                             keep_beat_o,
    output logic                             plan_take_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned IdFetch = 0;
  localparam int unsigned IdSched = 2;
  localparam int unsigned IdChain = 3;
  localparam int unsigned BulkScan = 0;
  localparam int unsigned BulkList = 3;
  localparam int unsigned RcScan = 6;
  localparam int unsigned SlotBeats = MaxBurstBeats;
  localparam int unsigned BeatAddrWidth = AxiAddrWidth - 6;

  // Open FIFO counts are not needed here
  /* verilator lint_off PINCONNECTEMPTY */

  // ===========================================================================
  // Control slot metadata
  // ===========================================================================

  // Only the chain reader reports an address, and only packet fetches keep
  // more than CtrlBursts bursts in their slot
  typedef struct packed {
    logic [4:0]              beats;
    logic [QueueIdWidth-1:0] tag;
    job_id_t                 job;
    logic                    last;
  } ctrl_short_t;

  ctrl_short_t               ctrl_short;
  logic        [NumCtrl-1:0] ctrl_push;

  assign ctrl_short = '{
          beats: grant_req_i.beats,
          tag: grant_req_i.tag,
          job: grant_req_i.job,
          last: grant_req_i.last
      };

  for (genvar c = 0; c < NumCtrl; c++) begin : g_ctrl_meta
    assign ctrl_push[c] = grant_ctrl_i && (ctrl_pick_i == 3'(c));

    if (c == IdChain) begin : g_chain
      opw_fifo #(
          .T    (ctrl_meta_t),
          .Depth(ChainBursts)
      ) u_meta (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .flush_i    (1'b0),
          .in_data_i  ({grant_req_i.addr[AxiAddrWidth-1:6], ctrl_short}),
          .in_valid_i (ctrl_push[c]),
          .in_ready_o (ctrl_meta_ready_o[c]),
          .out_data_o (ctrl_meta_o[c]),
          .out_valid_o(ctrl_meta_valid_o[c]),
          .out_ready_i(ctrl_meta_pop_i[c]),
          .count_o    ()
      );
    end else begin : g_short
      ctrl_short_t head;

      opw_fifo #(
          .T    (ctrl_short_t),
          .Depth((c == IdFetch) ? Cfg.RdFetchPool : CtrlBursts)
      ) u_meta (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .flush_i    (1'b0),
          .in_data_i  (ctrl_short),
          .in_valid_i (ctrl_push[c]),
          .in_ready_o (ctrl_meta_ready_o[c]),
          .out_data_o (head),
          .out_valid_o(ctrl_meta_valid_o[c]),
          .out_ready_i(ctrl_meta_pop_i[c]),
          .count_o    ()
      );

      assign ctrl_meta_o[c] = {BeatAddrWidth'(0), head};
    end
  end

  // ===========================================================================
  // Control rings and bursts on the port
  // ===========================================================================

  logic    [   NumCtrl-1:0][4:0] ctrl_free_q;
  logic    [   NumCtrl-1:0][4:0] ctrl_out_q;
  logic    [CountWidth-1:0]      bulk_out_q;
  logic    [  NumSlots-1:0]      id_free_q;
  logic    [   NumCtrl-1:0]      ctrl_read_now;
  logic    [   NumCtrl-1:0]      ctrl_done_now;
  logic                          bulk_free_now;
  logic                          bulk_free_q;
  axi_id_t                       bulk_free_id_q;

  always_comb begin
    for (int c = 0; c < NumCtrl; c++) begin
      ctrl_read_now[c] = rob_re_i && (rc_pick_i == 3'(c));
      ctrl_done_now[c] = r_last_i && (r_id_i == axi_id_t'(c));
    end
  end

  // Chain data bypasses the reorder buffer, so its ring count stays full
  for (genvar c = 0; c < NumCtrl; c++) begin : g_ctrl_count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctrl_free_q[c] <= 5'(SlotBeats);
        ctrl_out_q[c]  <= '0;
      end else begin
        if (c != IdChain) begin
          ctrl_free_q[c] <= ctrl_free_q[c] - (ctrl_push[c] ? grant_req_i.beats : 5'd0) +
              5'(ctrl_read_now[c]);
        end
        ctrl_out_q[c] <= ctrl_out_q[c] + 5'(ctrl_push[c]) - 5'(ctrl_done_now[c]);
      end
    end
  end

  // ===========================================================================
  // Job bursts in flight
  // ===========================================================================

  // A job read counts from its grant until its last beat is delivered or
  // dropped. Packet fetches and signal reads belong to no job.
  logic                         job_grant;
  logic [MaxJobs-1:0][CountWidth-1:0] job_count_q;

  assign job_grant = grant_bulk_i ||
      (grant_ctrl_i && (ctrl_pick_i == 3'(IdSched) || ctrl_pick_i == 3'(IdChain)));

  for (genvar j = 0; j < MaxJobs; j++) begin : g_job_count
    logic up;
    logic down_chain;
    logic down_rd;

    assign up = job_grant && grant_req_i.job == job_id_t'(j);
    assign down_chain = chain_end_i && chain_end_job_i == job_id_t'(j);
    assign down_rd = rd_end_i && rd_end_job_i == job_id_t'(j);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        job_count_q[j] <= '0;
      end else begin
        job_count_q[j] <= job_count_q[j] + CountWidth'(up) - CountWidth'(down_chain) -
            CountWidth'(down_rd);
      end
    end

    assign job_busy_o[j] = job_count_q[j] != '0;
  end

  // A bulk ID returns to the pool one cycle after the last beat of its burst
  // is picked. The release is registered because its ID decode would
  // otherwise follow the read-out pick in the same cycle.
  assign bulk_free_now = rob_re_i && rd_burst_end_i && (rc_pick_i >= 3'(NumCtrl));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bulk_free_q <= 1'b0;
    end else begin
      bulk_free_q <= bulk_free_now;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bulk_free_now) bulk_free_id_q <= rd_slot_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bulk_out_q <= '0;
      id_free_q  <= '0;
      for (int i = NumCtrl; i < NumSlots; i++) id_free_q[i] <= 1'b1;
    end else begin
      bulk_out_q <= bulk_out_q + CountWidth'(grant_bulk_i) -
          CountWidth'(r_last_i && (32'(r_id_i) >= NumCtrl));
      if (bulk_free_q) id_free_q[bulk_free_id_q] <= 1'b1;
      if (grant_bulk_i) id_free_q[free_id_i] <= 1'b0;
    end
  end

  assign ctrl_free_o = ctrl_free_q;
  assign ctrl_out_o  = ctrl_out_q;
  assign bulk_out_o  = bulk_out_q;
  assign id_free_o   = id_free_q;

  // ===========================================================================
  // Bulk caps
  // ===========================================================================

  // The scan is capped on the IDs it holds, queued or being read
  logic [CountWidth-1:0] scan_held_q;
  logic                  scan_release;
  logic                  scan_room;

  assign scan_grant_o = grant_bulk_i &&
      (bulk_pick_i == 3'(BulkScan) || bulk_pick_i == 3'(BulkList));
  assign scan_release = order_pop_i[BulkScan] || order_pop_i[BulkList];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_held_q <= '0;
    end else begin
      scan_held_q <= scan_held_q + CountWidth'(scan_grant_o) - CountWidth'(scan_release);
    end
  end

  // The row-ID list reads of a gather share the scan cap
  assign scan_room = (32'(scan_held_q) < Cfg.RdScanCap);

  // A gather past the scan cap borrows bursts that no merge refill asks for,
  // because each of its rows is a burst of its own and its rate is the bursts
  // it holds over the read latency. The borrowed ones are counted on the port
  // only, so a refill that asks again finds the shared pool as it left it.
  logic                  scan_borrow;
  logic [  NumSlots-1:0] id_scan_q;
  logic [CountWidth-1:0] scan_out_q;

  assign scan_borrow = gather_i && (refill_wait_i == '0) && !scan_room &&
      (32'(scan_held_q) < opw_rd_pkg::RdGatherCap);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_scan_q  <= '0;
      scan_out_q <= '0;
    end else begin
      if (grant_bulk_i) id_scan_q[free_id_i] <= scan_grant_o;
      scan_out_q <= scan_out_q + CountWidth'(scan_grant_o) -
          CountWidth'(r_last_i && id_scan_q[r_id_i]);
    end
  end

  assign lent_o = (32'(scan_out_q) > Cfg.RdScanCap) ? scan_out_q - CountWidth'(Cfg.RdScanCap) : '0;
  assign scan_lend_o = !scan_room;

  always_comb begin
    bulk_ready_o           = order_ready_i;
    bulk_ready_o[BulkScan] = (scan_room || scan_borrow) && order_ready_i[BulkScan];
    bulk_ready_o[BulkList] = (scan_room || scan_borrow) && order_ready_i[BulkList];
  end

  // ===========================================================================
  // Scan delivery plan
  // ===========================================================================

  logic [16:0] plan_index_q;
  logic        plan_last;
  logic        scan_read;

  assign grant_stream_o = (bulk_pick_i == 3'(BulkScan)) ? scan_stream_i : 4'd0;

  // The last beat of a plan step that the next tile also uses stays in its slot
  assign plan_last = (plan_index_q == plan_beats_i - 17'd1);
  assign keep_beat_o = striped_i && !flush_i && plan_last && plan_keep_i;
  assign scan_read = rob_re_i && (rc_pick_i == 3'(RcScan));
  assign plan_take_o = scan_read && striped_i && !flush_i && plan_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_index_q <= '0;
    end else if (flush_i || plan_take_o) begin
      plan_index_q <= '0;
    end else if (scan_read && striped_i) begin
      plan_index_q <= plan_index_q + 17'd1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  bulk_within_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(bulk_out_q) <= Cfg.RdOutstanding - opw_rd_pkg::RdCtrlKeep);

  scan_within_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(scan_held_q) <= opw_rd_pkg::RdGatherCap);

  port_within_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(bulk_out_q) + 32'(ctrl_out_q[0]) + 32'(ctrl_out_q[1]) + 32'(ctrl_out_q[2]) +
      32'(ctrl_out_q[3]) <= Cfg.RdOutstanding);

  job_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(chain_end_i && job_count_q[chain_end_job_i] == '0) &&
      !(rd_end_i && job_count_q[rd_end_job_i] == '0));

  ctrl_ring_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_free_q[0] <= 5'(SlotBeats) && ctrl_free_q[1] <= 5'(SlotBeats) &&
      ctrl_free_q[2] <= 5'(SlotBeats) && ctrl_free_q[3] <= 5'(SlotBeats));

  free_id_not_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bulk_free_q && grant_bulk_i |-> free_id_i != bulk_free_id_q);

  r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_last_i |-> ((32'(r_id_i) < NumCtrl) ? ctrl_out_q[r_id_i[1:0]] != '0 : bulk_out_q != '0));
`endif

endmodule
