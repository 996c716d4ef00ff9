// =============================================================================
// opw_part_port.sv : Staging write and flush port shared by the banks
// =============================================================================

module opw_part_port
  import opw_pkg::*;
  import opw_part_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_sync_ni,
    input  logic                         flush_i,
    input  job_id_t                      job_i,
    input  logic      [ScatterBanks-1:0] req_i,
    output logic      [ScatterBanks-1:0] grant_o,
    input  logic      [ScatterBanks-1:0] line_out_i,
    input  spm_line_t [ScatterBanks-1:0] line_addr_i,
    input  beat_t     [ScatterBanks-1:0] line_data_i,
    input  flush_t    [ScatterBanks-1:0] stage_i,
    input  logic      [ScatterBanks-1:0] stage_valid_i,
    input  logic                         flush_ready_i,
    output spm_req_t                     spm_wr_req_o,
    output logic                         spm_wr_req_valid_o,
    input  logic                         spm_wr_req_ready_i,
    output flush_t                       flush_o,
    output logic                         flush_valid_o,
    output logic                         wr_accept_o,
    output logic                         busy_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  typedef logic [BankBits-1:0] bank_t;

  logic                    wr_valid_q;
  logic                    wr_busy;
  logic [ScatterBanks-1:0] eligible;

  // A line waits while the write register is held, and a flush while the
  // flush queue is full
  assign wr_busy = wr_valid_q && !spm_wr_req_ready_i;

  always_comb begin
    for (int b = 0; b < ScatterBanks; b++) begin
      eligible[b] = req_i[b] && !(line_out_i[b] && wr_busy) && !(stage_valid_i[b] && !flush_ready_i);
    end
  end

  // ===========================================================================
  // Grant
  // ===========================================================================

  // Banks are served round-robin from the one after the last grant. The
  // grant is the lowest request above the last one, or else the lowest of
  // all, found by a prefix OR and kept one-hot for the selects below.
  bank_t                    last_q;
  bank_t                    winner;
  logic                     any;
  logic  [ScatterBanks-1:0] above;
  logic  [ScatterBanks-1:0] masked;
  logic  [ScatterBanks-1:0] below_masked;
  logic  [ScatterBanks-1:0] below_all;

  always_comb begin
    for (int b = 0; b < ScatterBanks; b++) above[b] = (bank_t'(b) > last_q);
    masked       = eligible & above;
    below_masked = masked;
    below_all    = eligible;
    for (int step = 1; step < ScatterBanks; step = step * 2) begin
      below_masked = below_masked | (below_masked << step);
      below_all    = below_all | (below_all << step);
    end
    any     = (eligible != '0);
    grant_o = (masked != '0) ? (masked & ~(below_masked << 1)) : (eligible & ~(below_all << 1));
    winner  = '0;
    for (int b = 0; b < ScatterBanks; b++) begin
      if (grant_o[b]) winner = winner | bank_t'(b);
    end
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

  logic      line_write;

  spm_line_t granted_addr;
  beat_t     granted_data;
  flush_t    granted_stage;
  logic      granted_line;
  logic      granted_flush;

  always_comb begin
    granted_addr  = '0;
    granted_data  = '0;
    granted_stage = '0;
    granted_line  = 1'b0;
    granted_flush = 1'b0;
    for (int b = 0; b < ScatterBanks; b++) begin
      if (grant_o[b]) begin
        granted_addr  = granted_addr | line_addr_i[b];
        granted_data  = granted_data | line_data_i[b];
        granted_stage = granted_stage | stage_i[b];
        granted_line  = granted_line | line_out_i[b];
        granted_flush = granted_flush | stage_valid_i[b];
      end
    end
  end

  assign line_write = granted_line;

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
      spm_wr_req_o.line  <= granted_addr;
      spm_wr_req_o.wdata <= granted_data;
      spm_wr_req_o.job   <= job_i;
    end
  end

  // The flush is registered at the unit boundary, and the flush queue keeps
  // a place for it
  flush_t flush_q;
  logic   flush_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_valid_q <= 1'b0;
    end else if (flush_i) begin
      flush_valid_q <= 1'b0;
    end else begin
      flush_valid_q <= granted_flush;
    end
  end

  always_ff @(posedge clk_i) begin
    if (granted_flush) begin
      flush_q            <= granted_stage;
      flush_q.wait_write <= granted_line || wr_busy;
    end
  end

  assign spm_wr_req_valid_o = wr_valid_q;
  assign wr_accept_o        = wr_valid_q && spm_wr_req_ready_i;
  assign flush_o            = flush_q;
  assign flush_valid_o      = flush_valid_q;
  assign busy_o             = wr_valid_q || flush_valid_q;

`ifndef SYNTHESIS
  write_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spm_wr_req_valid_o && !spm_wr_req_ready_i |=> spm_wr_req_valid_o && $stable(
      spm_wr_req_o
  ));

  one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));

  no_write_over_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_write |-> !wr_busy);

  flush_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) granted_flush |-> flush_ready_i);
`endif

endmodule
