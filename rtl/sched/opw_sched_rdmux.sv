// =============================================================================
// opw_sched_rdmux.sv : Scheduler and filter share the control read client
// =============================================================================

module opw_sched_rdmux
  import opw_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_sync_ni,
    // descriptor fetch
    input  rd_ctrl_req_t fetch_req_i,
    input  logic         fetch_req_valid_i,
    output logic         fetch_req_ready_o,
    output rd_ctrl_rsp_t fetch_rsp_o,
    output logic         fetch_rsp_valid_o,
    input  logic         fetch_rsp_ready_i,
    // filter program
    input  rd_ctrl_req_t filt_req_i,
    input  logic         filt_req_valid_i,
    output logic         filt_req_ready_o,
    output rd_ctrl_rsp_t filt_rsp_o,
    output logic         filt_rsp_valid_o,
    input  logic         filt_rsp_ready_i,
    output addr_t        filt_addr_o,        // last program burst with an error response
    // opw_rd control client
    output rd_ctrl_req_t rd_req_o,
    output logic         rd_req_valid_o,
    input  logic         rd_req_ready_i,
    input  rd_ctrl_rsp_t rd_rsp_i,
    input  logic         rd_rsp_valid_i,
    output logic         rd_rsp_ready_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  // The top tag bit marks a filter read, the fetch uses the bits below it
  localparam int unsigned FiltTagBit = QueueIdWidth - 1;

  // The program loader has at most two bursts in flight, and a full queue
  // only holds back the next filter request
  localparam int unsigned BurstDepth = 4;
  localparam int unsigned BurstCountWidth = $clog2(BurstDepth + 1);

  logic                        burst_room;
  addr_t                       burst_head;
  logic                        burst_head_valid;
  logic                        burst_pop;
  logic  [BurstCountWidth-1:0] burst_count;
  logic                        hold_q;
  logic                        hold_filt_q;
  logic                        pick_filt;
  addr_t                       filt_addr_q;
  logic                        filt_beat;

  // ===========================================================================
  // Requests
  // ===========================================================================

  // A request is held to its handshake, so the grant is kept while it waits.
  // A filter request waits for room in the burst queue, and that room only
  // falls with a filter handshake, so a raised valid stays up.
  assign pick_filt = hold_q ? hold_filt_q : (filt_req_valid_i && !fetch_req_valid_i);

  always_comb begin
    rd_req_o = pick_filt ? filt_req_i : fetch_req_i;
    rd_req_o.tag   = pick_filt ? {1'b1, filt_req_i.tag[FiltTagBit-1:0]} :
        {1'b0, fetch_req_i.tag[FiltTagBit-1:0]};
    rd_req_valid_o = pick_filt ? filt_req_valid_i && burst_room : fetch_req_valid_i;
    fetch_req_ready_o = !pick_filt && rd_req_ready_i;
    filt_req_ready_o = pick_filt && burst_room && rd_req_ready_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q      <= 1'b0;
      hold_filt_q <= 1'b0;
    end else begin
      hold_q      <= rd_req_valid_o && !rd_req_ready_i;
      hold_filt_q <= pick_filt;
    end
  end

  // ===========================================================================
  // Program burst addresses
  // ===========================================================================

  // Filter reads share one read ID, so their responses return in burst order
  opw_fifo #(
      .T    (addr_t),
      .Depth(BurstDepth)
  ) u_bursts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (filt_req_i.addr),
      .in_valid_i (filt_req_valid_i && filt_req_ready_o),
      .in_ready_o (burst_room),
      .out_data_o (burst_head),
      .out_valid_o(burst_head_valid),
      .out_ready_i(burst_pop),
      .count_o    (burst_count)
  );

  assign burst_pop = filt_rsp_valid_o && filt_rsp_ready_i && rd_rsp_i.last;

  // The loader stops after the predicate whose constants failed, and opw_sched
  // samples the address with the loader's result, so the latest failing burst
  // is the one of that predicate
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filt_addr_q <= '0;
    end else if (filt_rsp_valid_o && filt_rsp_ready_i && rd_rsp_i.error) begin
      filt_addr_q <= burst_head;
    end
  end

  assign filt_addr_o = filt_addr_q;

  // ===========================================================================
  // Responses
  // ===========================================================================

  assign filt_beat   = rd_rsp_i.tag[FiltTagBit];

  always_comb begin
    fetch_rsp_o       = rd_rsp_i;
    filt_rsp_o        = rd_rsp_i;
    filt_rsp_o.tag    = {1'b0, rd_rsp_i.tag[FiltTagBit-1:0]};
    fetch_rsp_valid_o = rd_rsp_valid_i && !filt_beat;
    filt_rsp_valid_o  = rd_rsp_valid_i && filt_beat && burst_head_valid;
    rd_rsp_ready_o    = filt_beat ? filt_rsp_ready_i && burst_head_valid : fetch_rsp_ready_i;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));

  filt_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_rsp_valid_i && filt_beat |-> burst_count != '0);
`endif

endmodule
