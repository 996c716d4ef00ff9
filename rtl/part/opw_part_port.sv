// =============================================================================
// opw_part_port.sv : Staging write and flush port shared by the banks
// =============================================================================

module opw_part_port
  import opw_pkg::*;
  import opw_part_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         flush_i,
    input  job_id_t                      job_i,
    input  logic      [ScatterBanks-1:0] req_i,
    output logic      [ScatterBanks-1:0] grant_o,
    input  logic      [ScatterBanks-1:0] line_out_i,
    input  spm_line_t [ScatterBanks-1:0] line_addr_i,
    input  beat_t     [ScatterBanks-1:0] line_data_i,
    input  flush_t    [ScatterBanks-1:0] stage_i,
    input  logic      [ScatterBanks-1:0] stage_valid_i,
    output spm_req_t                     spm_wr_req_o,
    output logic                         spm_wr_req_valid_o,
    input  logic                         spm_wr_req_ready_i,
    output flush_t                       flush_o,
    output logic                         flush_valid_o,
    output logic                         wr_busy_o,
    output logic                         wr_accept_o,
    output logic                         busy_o
);

  typedef logic [BankBits-1:0] bank_t;

  // ===========================================================================
  // Grant
  // ===========================================================================

  // Banks are served round-robin from the one after the last grant
  bank_t last_q;
  bank_t winner;
  logic  any;

  always_comb begin
    winner = '0;
    any    = 1'b0;
    for (int i = 1; i <= ScatterBanks; i++) begin
      bank_t candidate;
      candidate = last_q + bank_t'(i);
      if (!any && req_i[candidate]) begin
        winner = candidate;
        any    = 1'b1;
      end
    end
    grant_o = '0;
    if (any) grant_o[winner] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else if (flush_i) begin
      last_q <= '0;
    end else if (any) begin
      last_q <= winner;
    end
  end

  // ===========================================================================
  // Staging write and flush
  // ===========================================================================

  logic wr_valid_q;
  logic line_write;

  assign line_write = any && line_out_i[winner];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else if (flush_i) begin
      wr_valid_q <= 1'b0;
    end else begin
      if (line_write) wr_valid_q <= 1'b1;
      else if (spm_wr_req_ready_i) wr_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_write) begin
      spm_wr_req_o.write <= 1'b1;
      spm_wr_req_o.line  <= line_addr_i[winner];
      spm_wr_req_o.wdata <= line_data_i[winner];
      spm_wr_req_o.job   <= job_i;
    end
  end

  assign spm_wr_req_valid_o = wr_valid_q;
  assign wr_busy_o          = wr_valid_q && !spm_wr_req_ready_i;
  assign wr_accept_o        = wr_valid_q && spm_wr_req_ready_i;
  assign flush_o            = stage_i[winner];
  assign flush_valid_o      = any && stage_valid_i[winner];
  assign busy_o             = wr_valid_q;

`ifndef SYNTHESIS
  write_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spm_wr_req_valid_o && !spm_wr_req_ready_i |=> spm_wr_req_valid_o && $stable(
      spm_wr_req_o
  ));

  one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));

  no_write_over_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_write |-> !wr_busy_o);
`endif

endmodule
