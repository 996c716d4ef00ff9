// =============================================================================
// opw_rd_readout.sv : Reorder buffer, burst order and read-out pick
// =============================================================================

module opw_rd_readout
  import opw_pkg::*;
#(
    parameter  int unsigned NumCtrl       = opw_rd_pkg::RdNumCtrl,
    parameter  int unsigned NumBulk       = opw_rd_pkg::RdNumBulk,
    parameter  int unsigned NumRc         = opw_rd_pkg::RdNumRc,
    parameter  int unsigned NumSlots      = opw_rd_pkg::RdNumSlots,
    parameter  int unsigned RobBeats      = 1024,
    parameter  int unsigned ScanStreams   = opw_rd_pkg::RdScanStreams,
    parameter  int unsigned ScanDepth     = opw_rd_pkg::RdGatherCap,
    parameter  int unsigned RefillDepth   = 20,
    parameter  int unsigned ListDepth     = 4,
    parameter  int unsigned RspDepth      = opw_rd_pkg::RdRspDepth,
    parameter  int unsigned CtrlRspDepth  = opw_rd_pkg::RdCtrlRspDepth,
    parameter  int unsigned RspCountWidth = opw_rd_pkg::RdRspCountWidth,
    parameter  type         ctrl_meta_t   = opw_rd_pkg::rd_ctrl_meta_t,
    parameter  type         rd_meta_t     = opw_rd_pkg::rd_read_meta_t,
    localparam int unsigned RobAddrWidth  = $clog2(RobBeats)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_sync_ni,
    // bulk grant: ID, burst and order queue
    input  logic                                           grant_i,
    input  logic       [           1:0]                    grant_queue_i,
    input  axi_id_t                                        grant_id_i,
    input  addr_t                                          grant_addr_i,
    input  logic       [           4:0]                    grant_beats_i,
    input  job_id_t                                        grant_job_i,
    input  logic                                           grant_last_i,
    input  logic       [           3:0]                    grant_stream_i,
    output logic       [   NumBulk-1:0]                    order_ready_o,
    // AXI4 R channel
    input  axi_r_t                                         r_i,
    input  logic                                           r_valid_i,
    output logic                                           r_ready_o,
    output logic                                           r_last_o,
    output axi_id_t                                        r_id_o,
    output logic                                           beat_o,
    // chain beats, in request order past the buffer
    output logic       [AxiDataWidth:0]                    chain_beat_o,
    output logic                                           chain_beat_last_o,
    output logic                                           chain_beat_valid_o,
    // control slots
    input  ctrl_meta_t [   NumCtrl-1:0]                    ctrl_meta_i,
    input  logic       [   NumCtrl-1:0]                    ctrl_meta_valid_i,
    output logic       [   NumCtrl-1:0]                    ctrl_meta_pop_o,
    // scan delivery plan
    input  logic                                           striped_i,
    input  logic                                           flush_i,
    input  logic       [           3:0]                    plan_stream_i,
    input  logic                                           plan_valid_i,
    input  logic                                           keep_beat_i,
    // response credits
    input  logic       [     NumRc-1:0][RspCountWidth-1:0] rc_count_i,
    // pick
    output logic                                           rob_re_o,
    output logic       [           2:0]                    rc_pick_o,
    output axi_id_t                                        rd_slot_o,
    output logic                                           rd_burst_end_o,
    output logic       [   NumBulk-1:0]                    order_pop_o,
    output logic       [     NumRc-1:0]                    rc_pending_o,
    output logic                                           scan_empty_o,
    // read data and its client, two cycles after the pick
    output logic                                           rd2_valid_o,
    output logic                                           rd2_end_o,
    output rd_meta_t                                       rd2_o,
    output logic       [AxiDataWidth:0]                    rdata_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned BulkScan = 0;
  localparam int unsigned BulkList = 3;
  localparam int unsigned IdChain = 3;
  localparam int unsigned RcRefill0 = 4;
  localparam int unsigned RcList = 7;
  localparam int unsigned RcScan = 6;
  localparam int unsigned MiscStream = ScanStreams - 1;

  // Open counts of the order FIFOs are not needed
  /* verilator lint_off PINCONNECTEMPTY */

  function automatic int unsigned rsp_depth(input int unsigned client);
    return (client < 3) ? CtrlRspDepth : RspDepth;
  endfunction

  // Read-out client of each bulk queue after the scan: the two refills, then
  // the gather row-ID list
  function automatic logic [2:0] bulk_client(input int unsigned queue);
    return (queue == BulkList) ? 3'(RcList) : 3'(RcRefill0 + queue - 1);
  endfunction

  typedef struct packed {
    axi_id_t    id;
    logic [4:0] beats;
    logic [3:0] stream;
  } order_t;

  typedef struct packed {
    logic       valid;
    axi_id_t    id;
    logic [4:0] beats;
    logic [3:0] beat;
    logic [4:0] arrived;
  } burst_t;

  // Fields of a bulk burst that are needed only with its data
  typedef struct packed {
    addr_t   addr;
    job_id_t job;
    logic    last;
  } slot_info_t;

  // ===========================================================================
  // R capture
  // ===========================================================================

  logic                     r_ready_q;
  logic                     write_q;
  axi_r_t                   r_q;
  axi_id_t                  write_id;
  logic    [AxiDataWidth:0] write_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_ready_q <= 1'b0;
      write_q   <= 1'b0;
    end else begin
      r_ready_q <= 1'b1;
      write_q   <= r_valid_i && r_ready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i && r_ready_q) r_q <= r_i;
  end

  assign write_id   = r_q.id;
  assign write_data = {r_q.resp[1], r_q.data};
  assign r_ready_o  = r_ready_q;
  assign r_last_o   = write_q && r_q.last;
  assign r_id_o     = r_q.id;
  assign beat_o     = r_valid_i && r_ready_q;

  logic write_chain;
  logic write_rob;

  assign write_chain        = write_q && write_id == axi_id_t'(IdChain);
  assign write_rob          = write_q && !write_chain;
  assign chain_beat_o       = write_data;
  assign chain_beat_last_o  = r_q.last;
  assign chain_beat_valid_o = write_chain;

  // ===========================================================================
  // Write side: per-ID beat count
  // ===========================================================================

  logic [NumSlots-1:0][4:0] wcount_q;
  logic [NumCtrl-1:0][4:0] ctrl_rcount_q;
  logic [NumCtrl-1:0][3:0] ctrl_index_q;
  logic [RobAddrWidth-1:0] rob_waddr;

  assign rob_waddr = {write_id, wcount_q[write_id][3:0]};

  // Each ID counts on its own, so no selected count is fanned out to all IDs
  for (genvar i = 0; i < NumSlots; i++) begin : g_wcount
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wcount_q[i] <= '0;
      end else if (grant_i && grant_id_i == axi_id_t'(i)) begin
        wcount_q[i] <= '0;
      end else if (write_rob && write_id == axi_id_t'(i)) begin
        wcount_q[i] <= wcount_q[i] + 5'd1;
      end
    end
  end

  // The buffer is written one cycle after the capture, from registers, because
  // its write address drives every regfile. A beat is read no earlier than two
  // cycles after it is counted, so it is always written by then.
  logic                    rob_we_q;
  logic [RobAddrWidth-1:0] rob_waddr_q;
  logic [  AxiDataWidth:0] rob_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_we_q <= 1'b0;
    end else begin
      rob_we_q <= write_rob;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_rob) begin
      rob_waddr_q <= rob_waddr;
      rob_wdata_q <= write_data;
    end
  end

  // ===========================================================================
  // Bulk order: queue of granted bursts, then the burst each stream reads
  // ===========================================================================

  order_t [NumBulk-1:0] order_head;
  logic   [NumBulk-1:0] order_head_valid;
  logic   [NumBulk-1:0] order_load;
  logic   [NumBulk-1:0] grant_to;

  always_comb begin
    grant_to = '0;
    grant_to[grant_queue_i] = grant_i;
  end

  for (genvar k = 0; k < NumBulk; k++) begin : g_order
    opw_fifo #(
        .T    (order_t),
        .Depth((k == BulkScan) ? ScanDepth : (k == BulkList) ? ListDepth : RefillDepth)
    ) u_order (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_data_i  ('{id: grant_id_i, beats: grant_beats_i, stream: grant_stream_i}),
        .in_valid_i (grant_to[k]),
        .in_ready_o (order_ready_o[k]),
        .out_data_o (order_head[k]),
        .out_valid_o(order_head_valid[k]),
        .out_ready_i(order_load[k]),
        .count_o    ()
    );
  end

  // The scan reads its bursts per column stream, and each stream's bursts
  // are opened in grant order, so the queue head always belongs to the next
  // stream that runs out of data. Each current burst counts its own arrived
  // beats, so that the pick compares local registers only.
  burst_t [ScanStreams-1:0] scan_q;
  burst_t [    NumBulk-1:1] bulk_q;
  burst_t                   scan_cur;
  logic   [            3:0] scan_stream;
  logic   [ScanStreams-1:0] scan_busy;

  always_comb begin
    for (int s = 0; s < ScanStreams; s++) scan_busy[s] = scan_q[s].valid;
    scan_stream = 4'(MiscStream);
    if (flush_i) begin
      for (int s = ScanStreams - 1; s >= 0; s--) begin
        if (scan_q[s].valid) scan_stream = 4'(s);
      end
    end else if (striped_i) begin
      scan_stream = plan_stream_i;
    end
    scan_cur = scan_q[scan_stream];
  end

  // ===========================================================================
  // Pick
  // ===========================================================================

  logic    [       NumRc-1:0]      rc_req;
  logic    [       NumRc-1:0]      rc_read1_q;
  logic    [       NumRc-1:0]      rc_read2_q;
  logic    [             2:0]      rc_last_q;
  logic    [             2:0]      rc_pick;
  logic                            rob_re;
  axi_id_t [       NumRc-1:0]      rc_slot;
  logic    [       NumRc-1:0][3:0] rc_beat;
  logic    [       NumRc-1:0]      rc_end;
  logic    [       NumRc-1:0]      rc_room;
  axi_id_t                         rd_slot;
  logic                            rd_burst_end;
  logic    [RobAddrWidth-1:0]      rob_raddr;
  logic                            scan_read;
  logic    [     NumBulk-1:0]      bulk_read;

  always_comb begin
    for (int c = 0; c < NumRc; c++) begin
      rc_room[c] = (32'(rc_count_i[c]) + 32'(rc_read1_q[c]) + 32'(rc_read2_q[c])) < rsp_depth(c);
    end

    // The row-ID ring reserved room for every list beat at issue
    rc_room[RcList] = 1'b1;
    for (int c = 0; c < NumCtrl; c++) begin
      rc_slot[c] = axi_id_t'(c);
      rc_beat[c] = ctrl_rcount_q[c][3:0];
      rc_req[c]  = (wcount_q[c] != ctrl_rcount_q[c]) && ctrl_meta_valid_i[c] && rc_room[c];
      rc_end[c]  = (5'(ctrl_index_q[c]) == ctrl_meta_i[c].beats - 5'd1);
    end
    rc_req[IdChain] = 1'b0;
    for (int k = 1; k < NumBulk; k++) begin
      rc_slot[bulk_client(k)] = bulk_q[k].id;
      rc_beat[bulk_client(k)] = bulk_q[k].beat;
      rc_end[bulk_client(k)] = (5'(bulk_q[k].beat) == bulk_q[k].beats - 5'd1);
      rc_req[bulk_client(k)] = bulk_q[k].valid && (bulk_q[k].arrived > 5'(bulk_q[k].beat)) &&
          rc_room[bulk_client(k)];
    end
    rc_slot[RcScan] = scan_cur.id;
    rc_beat[RcScan] = scan_cur.beat;
    rc_end[RcScan] = (5'(scan_cur.beat) == scan_cur.beats - 5'd1) && !keep_beat_i;
    rc_req[RcScan]  = scan_cur.valid && (scan_cur.arrived > 5'(scan_cur.beat)) && rc_room[RcScan] &&
        (flush_i || !striped_i || plan_valid_i);
  end

  assign rc_pick      = pick_rr8(8'(rc_req), rc_last_q);
  assign rob_re       = (rc_req != '0);
  assign rd_slot      = rc_slot[rc_pick];
  assign rd_burst_end = rc_end[rc_pick];
  assign rob_raddr    = {rd_slot, rc_beat[rc_pick]};
  assign scan_read    = rob_re && (rc_pick == 3'(RcScan));

  always_comb begin
    ctrl_meta_pop_o = '0;
    bulk_read       = '0;
    for (int c = 0; c < NumCtrl; c++) begin
      ctrl_meta_pop_o[c] = rob_re && (rc_pick == 3'(c)) && rd_burst_end;
    end
    bulk_read[BulkScan] = scan_read;
    for (int k = 1; k < NumBulk; k++) begin
      bulk_read[k] = rob_re && (rc_pick == bulk_client(k));
    end
    order_pop_o = bulk_read & {NumBulk{rd_burst_end}};
  end

  // ===========================================================================
  // Current bursts
  // ===========================================================================

  // A stream takes the queue head when it is empty or ends its burst now
  logic [3:0] head_stream;
  logic       scan_frees;

  assign head_stream = order_head[BulkScan].stream;
  assign scan_frees = scan_read && rd_burst_end && (scan_stream == head_stream);
  assign order_load[BulkScan] = order_head_valid[BulkScan] &&
      (!scan_busy[head_stream] || scan_frees);

  for (genvar k = 1; k < NumBulk; k++) begin : g_bulk_load
    assign order_load[k] = order_head_valid[k] &&
        (!bulk_q[k].valid || (bulk_read[k] && rd_burst_end));
  end

  // Beats already in at the time of loading, including one written now
  logic [NumBulk-1:0][4:0] head_arrived;

  always_comb begin
    for (int k = 0; k < NumBulk; k++) begin
      head_arrived[k] = wcount_q[order_head[k].id] + 5'(write_q && write_id == order_head[k].id);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q <= '0;
      bulk_q <= '0;
    end else begin
      for (int s = 0; s < ScanStreams; s++) begin
        if (write_q && scan_q[s].valid && write_id == scan_q[s].id) begin
          scan_q[s].arrived <= scan_q[s].arrived + 5'd1;
        end
      end
      if (scan_read) begin
        if (rd_burst_end) scan_q[scan_stream].valid <= 1'b0;
        else if (!keep_beat_i) scan_q[scan_stream].beat <= scan_cur.beat + 4'd1;
      end
      if (order_load[BulkScan]) begin
        scan_q[head_stream] <= '{
            valid: 1'b1,
            id: order_head[BulkScan].id,
            beats: order_head[BulkScan].beats,
            beat: '0,
            arrived: head_arrived[BulkScan]
        };
      end
      for (int k = 1; k < NumBulk; k++) begin
        if (write_q && bulk_q[k].valid && write_id == bulk_q[k].id) begin
          bulk_q[k].arrived <= bulk_q[k].arrived + 5'd1;
        end
        if (bulk_read[k]) begin
          if (rd_burst_end) bulk_q[k].valid <= 1'b0;
          else bulk_q[k].beat <= bulk_q[k].beat + 4'd1;
        end
        if (order_load[k]) begin
          bulk_q[k] <= '{
              valid: 1'b1,
              id: order_head[k].id,
              beats: order_head[k].beats,
              beat: '0,
              arrived: head_arrived[k]
          };
        end
      end
    end
  end

  assign scan_empty_o = !order_head_valid[BulkScan] && (scan_busy == '0) &&
      !order_head_valid[BulkList] && !bulk_q[BulkList].valid;

  // ===========================================================================
  // Reorder buffer and slot table
  // ===========================================================================

  // The pick is registered before it reaches the buffer. Its read address
  // drives every regfile of the buffer and would not fit after the pick.
  logic                       read_q;
  logic    [RobAddrWidth-1:0] read_addr_q;
  axi_id_t                    read_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= rob_re;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rob_re) begin
      read_addr_q <= rob_raddr;
      read_slot_q <= rd_slot;
    end
  end

  opw_ram_1r1w #(
      .Depth(RobBeats),
      .Width(AxiDataWidth + 1)
  ) u_rob (
      .clk_i  (clk_i),
      .we_i   (rob_we_q),
      .waddr_i(rob_waddr_q),
      .wdata_i(rob_wdata_q),
      .re_i   (read_q),
      .raddr_i(read_addr_q),
      .rdata_o(rdata_o)
  );

  slot_info_t slot_info;
  slot_info_t slot_entry;

  assign slot_entry = '{addr: grant_addr_i, job: grant_job_i, last: grant_last_i};

  opw_ram_1r1w #(
      .Depth(NumSlots),
      .Width($bits(slot_info_t))
  ) u_slot (
      .clk_i  (clk_i),
      .we_i   (grant_i),
      .waddr_i(grant_id_i),
      .wdata_i(slot_entry),
      .re_i   (read_q),
      .raddr_i(read_slot_q),
      .rdata_o(slot_info)
  );

  // ===========================================================================
  // Read metadata
  // ===========================================================================

  typedef struct packed {
    logic [2:0]              client;
    logic [QueueIdWidth-1:0] tag;
    job_id_t                 job;
    logic                    last;
    logic [AxiAddrWidth-7:0] beat_addr;
  } ctrl_side_t;

  ctrl_side_t rd1_ctrl;
  logic       rd1_end_q;
  ctrl_side_t rd1_ctrl_q;
  logic       rd2_valid_q;
  logic       rd2_end_q;
  ctrl_side_t rd2_ctrl_q;

  always_comb begin
    rd1_ctrl        = '0;
    rd1_ctrl.client = rc_pick;
    if (rc_pick < 3'(NumCtrl)) begin
      rd1_ctrl.tag       = ctrl_meta_i[rc_pick[1:0]].tag;
      rd1_ctrl.job       = ctrl_meta_i[rc_pick[1:0]].job;
      rd1_ctrl.last      = ctrl_meta_i[rc_pick[1:0]].last;
      rd1_ctrl.beat_addr = ctrl_meta_i[rc_pick[1:0]].beat_addr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd2_valid_q   <= 1'b0;
      rc_last_q     <= 3'(NumRc - 1);
      rc_read1_q    <= '0;
      rc_read2_q    <= '0;
      ctrl_rcount_q <= '0;
      ctrl_index_q  <= '0;
    end else begin
      rd2_valid_q <= read_q;
      rc_read1_q  <= '0;
      rc_read2_q  <= rc_read1_q;
      if (rob_re) begin
        rc_last_q           <= rc_pick;
        rc_read1_q[rc_pick] <= 1'b1;
      end
      for (int c = 0; c < NumCtrl; c++) begin
        if (rob_re && rc_pick == 3'(c)) begin
          ctrl_rcount_q[c] <= ctrl_rcount_q[c] + 5'd1;
          ctrl_index_q[c]  <= rd_burst_end ? 4'd0 : ctrl_index_q[c] + 4'd1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rob_re) begin
      rd1_ctrl_q <= rd1_ctrl;
      rd1_end_q  <= rd_burst_end;
    end
    if (read_q) begin
      rd2_ctrl_q <= rd1_ctrl_q;
      rd2_end_q  <= rd1_end_q;
    end
  end

  always_comb begin
    rd2_o        = '0;
    rd2_o.client = rd2_ctrl_q.client;
    rd2_o.tag    = rd2_ctrl_q.tag;
    if (rd2_ctrl_q.client < 3'(NumCtrl)) begin
      rd2_o.job       = rd2_ctrl_q.job;
      rd2_o.last      = rd2_end_q && rd2_ctrl_q.last;
      rd2_o.beat_addr = rd2_ctrl_q.beat_addr;
    end else begin
      rd2_o.job       = slot_info.job;
      rd2_o.last      = rd2_end_q && slot_info.last;
      rd2_o.beat_addr = slot_info.addr[AxiAddrWidth-1:6];
    end
  end

  assign rob_re_o       = rob_re;
  assign rc_pick_o      = rc_pick;
  assign rd_slot_o      = rd_slot;
  assign rd_burst_end_o = rd_burst_end;
  assign rc_pending_o   = rc_read1_q | rc_read2_q;
  assign rd2_valid_o    = rd2_valid_q;
  assign rd2_end_o      = rd2_valid_q && rd2_end_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  slot_not_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_rob && 32'(write_id) < NumCtrl |-> (wcount_q[write_id] - ctrl_rcount_q[write_id[1:0]]) < 5'd16);

  bulk_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_rob && 32'(write_id) >= NumCtrl |-> wcount_q[write_id] < 5'd16);

  scan_arrived_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scan_cur.valid |-> scan_cur.arrived <= scan_cur.beats);

  // A plan step never waits on a stream whose next burst is stuck behind
  // the burst of another busy stream
  scan_order_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      striped_i && !flush_i && plan_valid_i && !scan_busy[plan_stream_i] &&
      order_head_valid[BulkScan] |-> head_stream == plan_stream_i || !scan_busy[head_stream]);

  ctrl_read_has_meta :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rob_re && rc_pick < 3'(NumCtrl) |-> ctrl_meta_valid_i[rc_pick[1:0]]);
`endif

endmodule
