// =============================================================================
// opw_spm_bank.sv : Scratchpad bank with SECDED and port arbiter
// =============================================================================

module opw_spm_bank
  import opw_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg,
    parameter logic [NumSpmPorts-1:0] WritePorts = '1,
    localparam int unsigned RowWidth = $clog2(Cfg.SpmBankLines),
    localparam int unsigned PortWidth = $clog2(NumSpmPorts)
) (
    input  logic                        clk_i,
    input  logic                        rst_sync_ni,
    input  spm_req_t  [NumSpmPorts-1:0] req_i,
    input  logic      [NumSpmPorts-1:0] req_valid_i,
    output logic      [NumSpmPorts-1:0] req_ready_o,
    output spm_rsp_t                    rsp_o,
    output logic                        rsp_valid_o,
    output logic      [  PortWidth-1:0] rsp_port_o,
    output job_id_t                     rsp_job_o,
    output spm_line_t                   rsp_line_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned WordWidth = 32;
  localparam int unsigned CodeWidth = WordWidth + SpmEccWidth;

  typedef logic [RowWidth-1:0] row_t;
  typedef logic [PortWidth-1:0] port_t;

  // ===========================================================================
  // Arbitration
  // ===========================================================================

  spm_req_t grant_req;
  logic     grant_valid;
  logic     grant_taken;
  port_t    grant_port;
  logic     active_q;

  // Grants are held off until the first edge after reset, because the
  // arbiter's ready is combinational and must stay low while in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign grant_taken = grant_valid && active_q;

  // Read ports carry no write data, which removes most of the request
  // multiplexer
  spm_req_t [NumSpmPorts-1:0] port_req;

  always_comb begin
    for (int p = 0; p < NumSpmPorts; p++) begin
      port_req[p] = req_i[p];
      if (!WritePorts[p]) begin
        port_req[p].write = 1'b0;
        port_req[p].wdata = '0;
      end
    end
  end

  opw_rr_arb #(
      .T(spm_req_t),
      .N(NumSpmPorts)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_data_i (port_req),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready_o),
      .out_data_o (grant_req),
      .out_valid_o(grant_valid),
      .out_ready_i(active_q),
      .out_index_o(grant_port)
  );

  // ===========================================================================
  // Access stage
  // ===========================================================================

  logic      access_valid_q;
  logic      access_write_q;
  row_t      access_row_q;
  port_t     access_port_q;
  job_id_t   access_job_q;
  spm_line_t access_line_q;
  beat_t     access_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_valid_q <= 1'b0;
      access_write_q <= 1'b0;
      access_row_q   <= '0;
      access_port_q  <= '0;
      access_job_q   <= '0;
      access_line_q  <= '0;
    end else begin
      access_valid_q <= grant_taken;
      if (grant_taken) begin
        access_write_q <= grant_req.write;
        access_row_q   <= grant_req.line[SpmBankWidth+:RowWidth];
        access_port_q  <= grant_port;
        access_job_q   <= grant_req.job;
        access_line_q  <= grant_req.line;
      end
    end
  end

  // Data registers load every cycle, because their valid bits travel beside
  // them and an enable would cost a multiplexer on every bit
  always_ff @(posedge clk_i) begin
    access_wdata_q <= grant_req.wdata;
  end

  // ===========================================================================
  // Macros
  // ===========================================================================

  logic [CodeWidth-1:0] write_code[SpmWords];
  logic [CodeWidth-1:0] read_code [SpmWords];

  for (genvar w = 0; w < SpmWords; w++) begin : g_word
    opw_secded_enc u_enc (
        .data_i(access_wdata_q[w*WordWidth+:WordWidth]),
        .code_o(write_code[w])
    );

    opw_ram_sp #(
        .Depth(Cfg.SpmBankLines),
        .Width(CodeWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (access_valid_q),
        .we_i   (access_write_q),
        .addr_i (access_row_q),
        .wdata_i(write_code[w]),
        .rdata_o(read_code[w])
    );
  end

  // ===========================================================================
  // Read stage
  // ===========================================================================

  // The macro output is registered before decode, so the macro access time and
  // the syndrome tree fall in separate cycles
  logic      macro_valid_q;
  port_t     macro_port_q;
  job_id_t   macro_job_q;
  spm_line_t macro_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      macro_valid_q <= 1'b0;
      macro_port_q  <= '0;
      macro_job_q   <= '0;
      macro_line_q  <= '0;
    end else begin
      macro_valid_q <= access_valid_q && !access_write_q;
      if (access_valid_q) begin
        macro_port_q <= access_port_q;
        macro_job_q  <= access_job_q;
        macro_line_q <= access_line_q;
      end
    end
  end

  logic                      decode_valid_q;
  port_t                     decode_port_q;
  job_id_t                   decode_job_q;
  spm_line_t                 decode_line_q;
  logic      [CodeWidth-1:0] decode_code_q  [SpmWords];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_valid_q <= 1'b0;
      decode_port_q  <= '0;
      decode_job_q   <= '0;
      decode_line_q  <= '0;
    end else begin
      decode_valid_q <= macro_valid_q;
      if (macro_valid_q) begin
        decode_port_q <= macro_port_q;
        decode_job_q  <= macro_job_q;
        decode_line_q <= macro_line_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    decode_code_q <= read_code;
  end

  // ===========================================================================
  // Decode stage
  // ===========================================================================

  beat_t                decoded_data;
  logic  [SpmWords-1:0] decoded_corrected;
  logic  [SpmWords-1:0] decoded_uncorrectable;

  for (genvar w = 0; w < SpmWords; w++) begin : g_dec
    opw_secded_dec u_dec (
        .code_i         (decode_code_q[w]),
        .data_o         (decoded_data[w*WordWidth+:WordWidth]),
        .corrected_o    (decoded_corrected[w]),
        .uncorrectable_o(decoded_uncorrectable[w])
    );
  end

  logic      rsp_valid_q;
  port_t     rsp_port_q;
  job_id_t   rsp_job_q;
  spm_line_t rsp_line_q;
  logic      rsp_corrected_q;
  logic      rsp_uncorrectable_q;
  beat_t     rsp_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q         <= 1'b0;
      rsp_port_q          <= '0;
      rsp_job_q           <= '0;
      rsp_line_q          <= '0;
      rsp_corrected_q     <= 1'b0;
      rsp_uncorrectable_q <= 1'b0;
    end else begin
      rsp_valid_q <= decode_valid_q;
      if (decode_valid_q) begin
        rsp_port_q          <= decode_port_q;
        rsp_job_q           <= decode_job_q;
        rsp_line_q          <= decode_line_q;
        rsp_corrected_q     <= (decoded_corrected != '0) && (decoded_uncorrectable == '0);
        rsp_uncorrectable_q <= (decoded_uncorrectable != '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_data_q <= decoded_data;
  end

  assign rsp_valid_o         = rsp_valid_q;
  assign rsp_port_o          = rsp_port_q;
  assign rsp_job_o           = rsp_job_q;
  assign rsp_line_o          = rsp_line_q;
  assign rsp_o.rdata         = rsp_data_q;
  assign rsp_o.corrected     = rsp_corrected_q;
  assign rsp_o.uncorrectable = rsp_uncorrectable_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(req_ready_o));

  grant_follows_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_ready_o & ~req_valid_i) == '0);

  flags_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o |-> !(rsp_o.corrected && rsp_o.uncorrectable));
`endif

endmodule
