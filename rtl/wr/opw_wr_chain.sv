// =============================================================================
// opw_wr_chain.sv : Chain writer queue gathering lines into bursts
// =============================================================================

module opw_wr_chain
  import opw_pkg::*;
#(
    parameter int unsigned Owed = WrChainOwed
) (
    input  logic          clk_i,
    input  logic          rst_sync_ni,
    // client, one line a request and one response a line
    input  wr_ctrl_req_t  req_i,
    input  logic          req_valid_i,
    output logic          req_ready_o,
    output wr_ctrl_rsp_t  rsp_o,
    output logic          rsp_valid_o,
    input  logic          rsp_ready_i,
    // AW arbiter
    output job_id_t       accept_job_o,
    output logic          accept_counted_o,
    output wr_ctrl_req_t  head_o,
    output logic [   4:0] head_beats_o,
    output logic          head_valid_o,
    input  logic          pop_i,
    output logic          meta_ready_o,
    // W beats of the issued bursts
    output beat_t         beat_o,
    output strb_t         beat_strb_o,
    output logic          beat_valid_o,
    input  logic          beat_pop_i,
    // B response of the oldest issued burst
    output wr_ctrl_meta_t meta_o,
    output logic [   4:0] meta_beats_o,
    input  logic          b_pop_i,
    input  logic          b_error_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned BurstsWidth = $clog2(Owed + 1);
  localparam int unsigned ClosedDepth = 4;
  localparam int unsigned Linger = 8;

  typedef struct packed {
    beat_t data;
    strb_t strb;
  } chain_line_t;

  typedef struct packed {
    addr_t                   addr;
    pasid_t                  pasid;
    job_id_t                 job;
    logic                    job_write;
    logic [QueueIdWidth-1:0] tag;
    logic [4:0]              beats;
  } burst_t;

  typedef struct packed {
    wr_ctrl_meta_t meta;
    logic [4:0]    beats;
  } issued_t;

  typedef struct packed {
    wr_ctrl_rsp_t rsp;
    logic [4:0]   beats;
  } answer_t;

  // Open outputs of the library FIFOs are not needed here
  /* verilator lint_off PINCONNECTEMPTY */

  logic        accept;
  logic        line_ready;
  chain_line_t line_head;

  logic closed_ready;

  assign req_ready_o      = line_ready && closed_ready;
  assign accept           = req_valid_i && req_ready_o;
  assign accept_job_o     = req_i.job;
  assign accept_counted_o = accept && req_i.job_write;

  // ===========================================================================
  // Line data
  // ===========================================================================

  opw_fifo #(
      .T    (chain_line_t),
      .Depth(MaxBurstBeats)
  ) u_line (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  ('{data: req_i.data, strb: req_i.strb}),
      .in_valid_i (accept),
      .in_ready_o (line_ready),
      .out_data_o (line_head),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_pop_i),
      .count_o    ()
  );

  assign beat_o      = line_head.data;
  assign beat_strb_o = line_head.strb;

  // ===========================================================================
  // Burst forming
  // ===========================================================================

  // A line joins the open burst when it is the next line of the same writer
  // and does not start a 4 KiB page. The open burst is offered to the port
  // when it is full or when no line has come for Linger cycles. Offering it
  // at once would send one-line bursts whenever a B response frees a slot,
  // and the bursts would stay short.
  burst_t open_q;
  logic   open_valid_q;
  addr_t  open_next_q;
  burst_t closed_head;
  logic   closed_valid;
  logic   closed_push;
  burst_t head;
  logic   joins;
  logic   take_open;
  logic   take_closed;
  logic   open_ready;
  logic [$clog2(Linger+1)-1:0] quiet_q;

  assign joins = open_valid_q && !take_open && req_i.addr == open_next_q &&
      req_i.addr[11:6] != '0 && open_q.beats != 5'(MaxBurstBeats) &&
      req_i.pasid == open_q.pasid && req_i.job == open_q.job &&
      req_i.job_write == open_q.job_write && req_i.tag == open_q.tag;

  assign open_ready  = open_q.beats == 5'(MaxBurstBeats) || 32'(quiet_q) == Linger;
  assign take_closed = pop_i && closed_valid;
  assign take_open   = pop_i && !closed_valid;
  assign closed_push = accept && open_valid_q && !take_open && !joins;

  opw_fifo #(
      .T    (burst_t),
      .Depth(ClosedDepth)
  ) u_closed (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (open_q),
      .in_valid_i (closed_push),
      .in_ready_o (closed_ready),
      .out_data_o (closed_head),
      .out_valid_o(closed_valid),
      .out_ready_i(take_closed),
      .count_o    ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_valid_q <= 1'b0;
      quiet_q      <= '0;
    end else begin
      if (accept) open_valid_q <= 1'b1;
      else if (take_open) open_valid_q <= 1'b0;
      if (accept) quiet_q <= '0;
      else if (32'(quiet_q) != Linger) quiet_q <= quiet_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      open_next_q <= req_i.addr + addr_t'(64);
      if (joins) begin
        open_q.beats <= open_q.beats + 5'd1;
      end else begin
        open_q <= '{
            addr: req_i.addr,
            pasid: req_i.pasid,
            job: req_i.job,
            job_write: req_i.job_write,
            tag: req_i.tag,
            beats: 5'd1
        };
      end
    end
  end

  assign head         = closed_valid ? closed_head : open_q;
  assign head_beats_o = head.beats;
  assign head_valid_o = closed_valid || (open_valid_q && open_ready);
  assign head_o       = '{
          addr: head.addr,
          data: '0,
          strb: '0,
          pasid: head.pasid,
          job: head.job,
          job_write: head.job_write,
          tag: head.tag
      };

  // ===========================================================================
  // Issued bursts and responses
  // ===========================================================================

  // Bursts on the port and bursts whose lines are still being answered share
  // one limit, so the answer queue never fills
  logic [BurstsWidth-1:0] bursts_q;
  issued_t                issued_head;
  answer_t                answer_head;
  logic                   answer_valid;
  logic                   answer_pop;
  logic [4:0]             answered_q;

  assign meta_ready_o = 32'(bursts_q) < Owed;

  opw_fifo #(
      .T    (issued_t),
      .Depth(Owed)
  ) u_issued (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_data_i('{
          meta: '{tag: head.tag, job: head.job, job_write: head.job_write},
          beats: head_beats_o
      }),
      .in_valid_i(pop_i),
      .in_ready_o(),
      .out_data_o(issued_head),
      .out_valid_o(),
      .out_ready_i(b_pop_i),
      .count_o()
  );

  assign meta_o       = issued_head.meta;
  assign meta_beats_o = issued_head.beats;

  opw_fifo #(
      .T    (answer_t),
      .Depth(Owed)
  ) u_answer (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_data_i('{rsp: '{tag: issued_head.meta.tag, error: b_error_i}, beats: issued_head.beats}),
      .in_valid_i(b_pop_i),
      .in_ready_o(),
      .out_data_o(answer_head),
      .out_valid_o(answer_valid),
      .out_ready_i(answer_pop),
      .count_o()
  );

  // Every line of a burst gets its own response, all with the burst's error
  assign rsp_o       = answer_head.rsp;
  assign rsp_valid_o = answer_valid;
  assign answer_pop  = answer_valid && rsp_ready_i && answered_q == answer_head.beats - 5'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts_q   <= '0;
      answered_q <= '0;
    end else begin
      bursts_q <= bursts_q + BurstsWidth'(pop_i) - BurstsWidth'(answer_pop);
      if (answer_pop) answered_q <= '0;
      else if (rsp_valid_o && rsp_ready_i) answered_q <= answered_q + 5'd1;
    end
  end

  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  burst_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_o |-> head_beats_o != '0 && 32'(head_beats_o) <= MaxBurstBeats);

  burst_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_o |-> 32'(head_o.addr[11:6]) + 32'(head_beats_o) <= 64);

  issue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_i |-> head_valid_o && meta_ready_o);

  answer_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_pop_i |-> u_answer.in_ready_o);

  head_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_o && !pop_i && closed_valid |=> head_valid_o && $stable(
      head_o
  ) && $stable(
      head_beats_o
  ));
`endif

endmodule
