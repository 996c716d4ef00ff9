// =============================================================================
// opw_lib_layout.sv : Common library cells gathered for one layout run
// =============================================================================

module opw_lib_layout #(
    localparam int unsigned FifoDepth    = 128,
    localparam int unsigned RamDepth     = 2048,
    localparam int unsigned RamAddrWidth = $clog2(RamDepth),
    localparam int unsigned ArbPorts     = 4
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic [        63:0]                    fifo_in_data_i,
    input  logic                                   fifo_in_valid_i,
    output logic                                   fifo_in_ready_o,
    output logic [        63:0]                    fifo_out_data_o,
    output logic                                   fifo_out_valid_o,
    input  logic                                   fifo_out_ready_i,
    input  logic [ArbPorts-1:0]                    arb_valid_i,
    input  logic [ArbPorts-1:0][RamAddrWidth+31:0] arb_data_i,
    input  logic [ArbPorts-1:0]                    arb_write_i,
    output logic [ArbPorts-1:0]                    arb_ready_o,
    output logic [        31:0]                    ram_rdata_o,
    output logic                                   ram_corrected_o,
    output logic                                   ram_uncorrectable_o
);

  typedef struct packed {
    logic                    write;
    logic [RamAddrWidth-1:0] addr;
    logic [31:0]             data;
  } ram_req_t;

  logic rst_n;

  opw_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ===========================================================================
  // FIFO on register-file macros
  // ===========================================================================

  opw_fifo #(
      .T    (logic [63:0]),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .flush_i    (1'b0),
      .in_data_i  (fifo_in_data_i),
      .in_valid_i (fifo_in_valid_i),
      .in_ready_o (fifo_in_ready_o),
      .out_data_o (fifo_out_data_o),
      .out_valid_o(fifo_out_valid_o),
      .out_ready_i(fifo_out_ready_i),
      // The count is not needed outside the FIFO
      // verilator lint_off PINCONNECTEMPTY
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ===========================================================================
  // Arbitrated SEC-DED RAM on one 2048x39 macro
  // ===========================================================================

  ram_req_t [ArbPorts-1:0] requests;
  ram_req_t                granted;
  logic                    granted_valid;
  logic     [        38:0] write_code;
  logic     [        38:0] read_code;
  logic                    read_pending_q;
  logic     [        31:0] read_data;
  logic                    read_corrected;
  logic                    read_uncorrectable;

  for (genvar i = 0; i < ArbPorts; i++) begin : g_request
    assign requests[i] = '{
            write: arb_write_i[i],
            addr: arb_data_i[i][RamAddrWidth+31:32],
            data: arb_data_i[i][31:0]
        };
  end

  opw_rr_arb #(
      .T(ram_req_t),
      .N(ArbPorts)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .req_data_i (requests),
      .req_valid_i(arb_valid_i),
      .req_ready_o(arb_ready_o),
      .out_data_o (granted),
      .out_valid_o(granted_valid),
      .out_ready_i(1'b1),
      // The winner is carried in the request itself
      // verilator lint_off PINCONNECTEMPTY
      .out_index_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  opw_secded_enc u_enc (
      .data_i(granted.data),
      .code_o(write_code)
  );

  opw_ram_sp #(
      .Depth(RamDepth),
      .Width(39)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (granted_valid),
      .we_i   (granted.write),
      .addr_i (granted.addr),
      .wdata_i(write_code),
      .rdata_o(read_code)
  );

  opw_secded_dec u_dec (
      .code_i         (read_code),
      .data_o         (read_data),
      .corrected_o    (read_corrected),
      .uncorrectable_o(read_uncorrectable)
  );

  // Registered read result
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q      <= 1'b0;
      ram_corrected_o     <= 1'b0;
      ram_uncorrectable_o <= 1'b0;
    end else begin
      read_pending_q      <= granted_valid && !granted.write;
      ram_corrected_o     <= read_pending_q && read_corrected;
      ram_uncorrectable_o <= read_pending_q && read_uncorrectable;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_pending_q) ram_rdata_o <= read_data;
  end

endmodule
