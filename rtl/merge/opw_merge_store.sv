// =============================================================================
// opw_merge_store.sv : One read copy of the leaf storage
// =============================================================================

module opw_merge_store
  import opw_pkg::*;
  import opw_merge_pkg::*;
#(
    // Every unit module takes the configuration, whether or not it reads a field
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t Cfg = OpwDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                            clk_i,
    input  logic                            rst_sync_ni,
    // line writes from the fetch
    input  logic                            we_i,
    input  leaf_t                           leaf_i,
    input  store_line_t                     line_i,
    input  beat_t                           data_i,
    // reads of a line pair from the root
    input  logic                            re_i,
    input  logic        [StoreRowWidth-1:0] read_even_i,
    input  logic        [StoreRowWidth-1:0] read_odd_i,
    output beat_t                           even_o,
    output beat_t                           odd_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  // ===========================================================================
  // Request registers
  // ===========================================================================

  // Both ports take their request one cycle late, so that the macro address
  // pins are driven from flops and a read still sees every earlier write
  logic                      we_q;
  logic                      write_odd_q;
  logic  [StoreRowWidth-1:0] write_row_q;
  beat_t                     wdata_q;
  logic                      re_q;
  logic  [StoreRowWidth-1:0] read_even_q;
  logic  [StoreRowWidth-1:0] read_odd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      we_q <= 1'b0;
      re_q <= 1'b0;
    end else begin
      we_q <= we_i;
      re_q <= re_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      write_odd_q <= line_i[0];
      write_row_q <= {leaf_i, line_i[StoreLineWidth-1:1]};
      wdata_q     <= data_i;
    end
    if (re_i) begin
      read_even_q <= read_even_i;
      read_odd_q  <= read_odd_i;
    end
  end

  // ===========================================================================
  // Even and odd lines
  // ===========================================================================

  opw_ram_1r1w #(
      .Depth(StoreRows),
      .Width(AxiDataWidth)
  ) u_even (
      .clk_i  (clk_i),
      .we_i   (we_q && !write_odd_q),
      .waddr_i(write_row_q),
      .wdata_i(wdata_q),
      .re_i   (re_q),
      .raddr_i(read_even_q),
      .rdata_o(even_o)
  );

  opw_ram_1r1w #(
      .Depth(StoreRows),
      .Width(AxiDataWidth)
  ) u_odd (
      .clk_i  (clk_i),
      .we_i   (we_q && write_odd_q),
      .waddr_i(write_row_q),
      .wdata_i(wdata_q),
      .re_i   (re_q),
      .raddr_i(read_odd_q),
      .rdata_o(odd_o)
  );

endmodule
