// =============================================================================
// opw_sched_rdmux.sv : Scheduler and filter share the control read client
// =============================================================================

module opw_sched_rdmux
  import opw_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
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
    output addr_t        filt_addr_o,        // last program read, for the error log
    // opw_rd control client
    output rd_ctrl_req_t rd_req_o,
    output logic         rd_req_valid_o,
    input  logic         rd_req_ready_i,
    input  rd_ctrl_rsp_t rd_rsp_i,
    input  logic         rd_rsp_valid_i,
    output logic         rd_rsp_ready_o
);

  // The top tag bit marks a filter read, the fetch uses the bits below it
  localparam int unsigned FiltTagBit = QueueIdWidth - 1;

  // ===========================================================================
  // Requests
  // ===========================================================================

  // A request is held to its handshake, so the grant is kept while it waits
  logic  hold_q;
  logic  hold_filt_q;
  logic  pick_filt;
  addr_t filt_addr_q;

  assign pick_filt = hold_q ? hold_filt_q : (filt_req_valid_i && !fetch_req_valid_i);

  always_comb begin
    rd_req_o = pick_filt ? filt_req_i : fetch_req_i;
    rd_req_o.tag   = pick_filt ? {1'b1, filt_req_i.tag[FiltTagBit-1:0]} :
        {1'b0, fetch_req_i.tag[FiltTagBit-1:0]};
    rd_req_valid_o = pick_filt ? filt_req_valid_i : fetch_req_valid_i;
    fetch_req_ready_o = !pick_filt && rd_req_ready_i;
    filt_req_ready_o = pick_filt && rd_req_ready_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q      <= 1'b0;
      hold_filt_q <= 1'b0;
      filt_addr_q <= '0;
    end else begin
      hold_q      <= rd_req_valid_o && !rd_req_ready_i;
      hold_filt_q <= pick_filt;
      if (filt_req_valid_i && filt_req_ready_o) filt_addr_q <= filt_req_i.addr;
    end
  end

  assign filt_addr_o = filt_addr_q;

  // ===========================================================================
  // Responses
  // ===========================================================================

  always_comb begin
    fetch_rsp_o       = rd_rsp_i;
    filt_rsp_o        = rd_rsp_i;
    filt_rsp_o.tag    = {1'b0, rd_rsp_i.tag[FiltTagBit-1:0]};
    fetch_rsp_valid_o = rd_rsp_valid_i && !rd_rsp_i.tag[FiltTagBit];
    filt_rsp_valid_o  = rd_rsp_valid_i && rd_rsp_i.tag[FiltTagBit];
    rd_rsp_ready_o    = rd_rsp_i.tag[FiltTagBit] ? filt_rsp_ready_i : fetch_rsp_ready_i;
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
`endif

endmodule
