// =============================================================================
// opw_ram_1r1w.sv : Two-port RAM wrapper, model or ASAP7 regfiles
// =============================================================================

module opw_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o
);

  localparam int unsigned MacroThresholdBits = 4096;

  // fakeregfile macros of the platform, depth by width
  localparam int unsigned NumKinds = 3;
  localparam int unsigned KindDepth[NumKinds] = '{128, 64, 32};
  localparam int unsigned KindWidth[NumKinds] = '{64, 64, 46};

  function automatic int unsigned pick_kind();
    int unsigned best;
    int unsigned best_cost;
    int unsigned cost;
    best      = 0;
    best_cost = '1;
    for (int unsigned k = 0; k < NumKinds; k++) begin
      cost = ((Depth + KindDepth[k] - 1) / KindDepth[k]) *
          ((Width + KindWidth[k] - 1) / KindWidth[k]) *
          (KindDepth[k] * KindWidth[k] + MacroThresholdBits);
      if (cost < best_cost) begin
        best      = k;
        best_cost = cost;
      end
    end
    return best;
  endfunction

`ifdef OPW_ASAP7_MACROS
  localparam bit UseMacro = (Depth * Width) > MacroThresholdBits;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : g_model

    logic [Width-1:0] mem_q[Depth];

    // Read before write: a read of the address being written returns old data
    always_ff @(posedge clk_i) begin
      if (re_i) rdata_o <= mem_q[raddr_i];
      if (we_i) mem_q[waddr_i] <= wdata_i;
    end

  end else begin : g_macro

    // =========================================================================
    // Macro choice
    // =========================================================================


    localparam int unsigned Kind = pick_kind();
    localparam int unsigned MacroDepth = KindDepth[Kind];
    localparam int unsigned MacroWidth = KindWidth[Kind];
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadWidth = Cols * MacroWidth;

    // =========================================================================
    // Tiles
    // =========================================================================

    logic [MacroAddrWidth-1:0] macro_waddr;
    logic [MacroAddrWidth-1:0] macro_raddr;
    logic [      RowWidth-1:0] write_row;
    logic [      RowWidth-1:0] read_row;
    logic [      PadWidth-1:0] wdata_pad;
    logic [      PadWidth-1:0] rdata_row   [Rows];

    assign wdata_pad = PadWidth'(wdata_i);

    if (Rows > 1) begin : g_rows
      logic [RowWidth-1:0] read_row_q;

      assign macro_waddr = waddr_i[MacroAddrWidth-1:0];
      assign macro_raddr = raddr_i[MacroAddrWidth-1:0];
      assign write_row   = RowWidth'(waddr_i >> MacroAddrWidth);
      assign read_row    = RowWidth'(raddr_i >> MacroAddrWidth);

      always_ff @(posedge clk_i) begin
        if (re_i) read_row_q <= read_row;
      end

      assign rdata_o = rdata_row[read_row_q][Width-1:0];
    end else begin : g_one_row
      assign macro_waddr = MacroAddrWidth'(waddr_i);
      assign macro_raddr = MacroAddrWidth'(raddr_i);
      assign write_row   = '0;
      assign read_row    = '0;
      assign rdata_o     = rdata_row[0][Width-1:0];
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic wen;
      logic ren;
      assign wen = we_i && (write_row == RowWidth'(r));
      assign ren = re_i && (read_row == RowWidth'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] rd;
        assign wd = wdata_pad[c*MacroWidth+:MacroWidth];
        assign rdata_row[r][c*MacroWidth+:MacroWidth] = rd;

        case (Kind)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk_i),
                .rclk     (clk_i),
                .wen_in   (wen),
                .ren_in   (ren),
                .waddr_in (macro_waddr),
                .raddr_in (macro_raddr),
                .wdata_in (wd),
                .wmask_in ('1),
                .rdata_out(rd)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk_i),
                .rclk     (clk_i),
                .wen_in   (wen),
                .ren_in   (ren),
                .waddr_in (macro_waddr),
                .raddr_in (macro_raddr),
                .wdata_in (wd),
                .wmask_in ('1),
                .rdata_out(rd)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk_i),
                .rclk     (clk_i),
                .wen_in   (wen),
                .ren_in   (ren),
                .waddr_in (macro_waddr),
                .raddr_in (macro_raddr),
                .wdata_in (wd),
                .wmask_in ('1),
                .rdata_out(rd)
            );
          end
        endcase
      end
    end

  end

`ifndef SYNTHESIS
  write_in_range :
  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < Depth);

  read_in_range :
  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < Depth);
`endif

endmodule
