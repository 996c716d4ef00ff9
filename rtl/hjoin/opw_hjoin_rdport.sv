// =============================================================================
// opw_hjoin_rdport.sv : Scratchpad read port with response credits
// =============================================================================

module opw_hjoin_rdport
  import opw_pkg::*;
#(
    parameter int unsigned RspDepth = 8,
    parameter int unsigned ReqDepth = 2
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  job_id_t   job_i,
    input  spm_line_t line_i,
    input  logic      push_i,
    output logic      ready_o,       // request room and a response credit
    output spm_req_t  req_o,
    output logic      req_valid_o,
    input  logic      req_pop_i,
    input  spm_rsp_t  rsp_i,
    input  logic      rsp_push_i,
    output spm_rsp_t  head_o,
    output logic      head_valid_o,
    input  logic      head_pop_i,
    output logic      idle_o         // every response taken
);

  localparam int unsigned CreditWidth = $clog2(RspDepth + 1);

  // A queued read holds only its line and job, so a deep request queue stays
  // small
  typedef struct packed {
    spm_line_t line;
    job_id_t   job;
  } read_t;

  /* verilator lint_off PINCONNECTEMPTY */

  logic                   req_ready;
  read_t                  req_head;
  logic [CreditWidth-1:0] credit_q;
  logic                   pushed;
  logic                   popped;

  assign ready_o = req_ready && credit_q != '0;
  assign idle_o  = credit_q == CreditWidth'(RspDepth);
  assign pushed  = push_i && ready_o;
  assign popped  = head_pop_i && head_valid_o;

  opw_fifo #(
      .T    (read_t),
      .Depth(ReqDepth)
  ) u_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  ('{line: line_i, job: job_i}),
      .in_valid_i (pushed),
      .in_ready_o (req_ready),
      .out_data_o (req_head),
      .out_valid_o(req_valid_o),
      .out_ready_i(req_pop_i),
      .count_o    ()
  );

  assign req_o = '{write: 1'b0, line: req_head.line, wdata: '0, job: req_head.job};

  opw_fifo #(
      .T    (spm_rsp_t),
      .Depth(RspDepth)
  ) u_rsp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (rsp_i),
      .in_valid_i (rsp_push_i),
      .in_ready_o (),
      .out_data_o (head_o),
      .out_valid_o(head_valid_o),
      .out_ready_i(head_pop_i),
      .count_o    ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditWidth'(RspDepth);
    end else begin
      credit_q <= credit_q - CreditWidth'(pushed) + CreditWidth'(popped);
    end
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CreditWidth'(RspDepth));

  response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_push_i |-> credit_q != CreditWidth'(RspDepth));
`endif

endmodule
