// =============================================================================
// opw_spm_bank.sv : Scratchpad bank with SECDED
// =============================================================================

module opw_spm_bank
  import opw_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg,
    localparam int unsigned RowWidth = $clog2(Cfg.SpmBankLines)
) (
    input  logic          clk_i,
    input  logic          rst_sync_ni,
    input  spm_bank_req_t req_i,
    input  logic          req_valid_i,
    output spm_bank_rsp_t rsp_o,
    output logic          rsp_valid_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned WordWidth = 32;
  localparam int unsigned CodeWidth = WordWidth + SpmEccWidth;

  // ===========================================================================
  // Macros
  // ===========================================================================

  // The request side registers the granted access, so its flops drive the
  // macros directly and every access is performed in the cycle after its
  // grant, in grant order
  logic [CodeWidth-1:0] write_code[SpmWords];
  logic [CodeWidth-1:0] read_code [SpmWords];

  for (genvar w = 0; w < SpmWords; w++) begin : g_word
    opw_secded_enc u_enc (
        .data_i(req_i.wdata[w*WordWidth+:WordWidth]),
        .code_o(write_code[w])
    );

    opw_ram_sp #(
        .Depth(Cfg.SpmBankLines),
        .Width(CodeWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (req_valid_i),
        .we_i   (req_i.write),
        .addr_i (req_i.row[RowWidth-1:0]),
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
  spm_row_t  macro_row_q;
  spm_port_t macro_port_q;
  job_id_t   macro_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      macro_valid_q <= 1'b0;
      macro_row_q   <= '0;
      macro_port_q  <= '0;
      macro_job_q   <= '0;
    end else begin
      macro_valid_q <= req_valid_i && !req_i.write;
      if (req_valid_i) begin
        macro_row_q  <= req_i.row;
        macro_port_q <= req_i.port;
        macro_job_q  <= req_i.job;
      end
    end
  end

  logic                      decode_valid_q;
  spm_row_t                  decode_row_q;
  spm_port_t                 decode_port_q;
  job_id_t                   decode_job_q;
  logic      [CodeWidth-1:0] decode_code_q  [SpmWords];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_valid_q <= 1'b0;
      decode_row_q   <= '0;
      decode_port_q  <= '0;
      decode_job_q   <= '0;
    end else begin
      decode_valid_q <= macro_valid_q;
      if (macro_valid_q) begin
        decode_row_q  <= macro_row_q;
        decode_port_q <= macro_port_q;
        decode_job_q  <= macro_job_q;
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
  spm_row_t  rsp_row_q;
  spm_port_t rsp_port_q;
  job_id_t   rsp_job_q;
  logic      rsp_corrected_q;
  logic      rsp_uncorrectable_q;
  beat_t     rsp_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q         <= 1'b0;
      rsp_row_q           <= '0;
      rsp_port_q          <= '0;
      rsp_job_q           <= '0;
      rsp_corrected_q     <= 1'b0;
      rsp_uncorrectable_q <= 1'b0;
    end else begin
      rsp_valid_q <= decode_valid_q;
      if (decode_valid_q) begin
        rsp_row_q           <= decode_row_q;
        rsp_port_q          <= decode_port_q;
        rsp_job_q           <= decode_job_q;
        rsp_corrected_q     <= (decoded_corrected != '0) && (decoded_uncorrectable == '0);
        rsp_uncorrectable_q <= (decoded_uncorrectable != '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_data_q <= decoded_data;
  end

  always_comb begin
    rsp_o.row               = rsp_row_q;
    rsp_o.port              = rsp_port_q;
    rsp_o.job               = rsp_job_q;
    rsp_o.rsp.rdata         = rsp_data_q;
    rsp_o.rsp.corrected     = rsp_corrected_q;
    rsp_o.rsp.uncorrectable = rsp_uncorrectable_q;
  end

  assign rsp_valid_o = rsp_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  row_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i |-> 32'(req_i.row) < Cfg.SpmBankLines);

  logic read_issued;

  assign read_issued = req_valid_i && !req_i.write;

  read_returns :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o == $past(read_issued, 3));

  read_port_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> rsp_o.port == $past(
      req_i.port, 3
  ));

  flags_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o |-> !(rsp_o.rsp.corrected && rsp_o.rsp.uncorrectable));
`endif

endmodule
