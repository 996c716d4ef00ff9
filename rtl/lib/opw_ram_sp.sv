// =============================================================================
// opw_ram_sp.sv : Single-port RAM wrapper, model or ASAP7 macros
// =============================================================================

module opw_ram_sp #(
    parameter int unsigned Depth = 2048,
    parameter int unsigned Width = 39,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  localparam int unsigned MacroThresholdBits = 4096;

  // fakeram7 single-port macros of the platform, depth by width
  localparam int unsigned NumKinds = 9;
  localparam int unsigned KindDepth[NumKinds] = '{2048, 256, 64, 256, 256, 128, 64, 64, 64};
  localparam int unsigned KindWidth[NumKinds] = '{39, 256, 256, 32, 34, 64, 21, 25, 28};

  // Pick the macro with the fewest bits in total, counting a fixed
  // periphery cost a macro so that one large macro beats many small ones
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

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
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

    logic [MacroAddrWidth-1:0] macro_addr;
    logic [      RowWidth-1:0] row;
    logic [      PadWidth-1:0] wdata_pad;
    logic [      PadWidth-1:0] rdata_row  [Rows];

    assign wdata_pad = PadWidth'(wdata_i);

    if (Rows > 1) begin : g_rows
      logic [RowWidth-1:0] read_row_q;

      assign macro_addr = addr_i[MacroAddrWidth-1:0];
      assign row        = RowWidth'(addr_i >> MacroAddrWidth);

      // Read data is selected by the row of the last read
      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) read_row_q <= row;
      end

      assign rdata_o = rdata_row[read_row_q][Width-1:0];
    end else begin : g_one_row
      assign macro_addr = MacroAddrWidth'(addr_i);
      assign row        = '0;
      assign rdata_o    = rdata_row[0][Width-1:0];
    end


    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic ce;
      assign ce = req_i && (row == RowWidth'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] rd;
        assign wd = wdata_pad[c*MacroWidth+:MacroWidth];
        assign rdata_row[r][c*MacroWidth+:MacroWidth] = rd;

        case (Kind)
          0: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          2: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          3: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          4: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          5: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          6: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          7: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          default:
          begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
        endcase
      end
    end

  end

`ifndef SYNTHESIS
  address_in_range :
  assert property (@(posedge clk_i) req_i |-> 32'(addr_i) < Depth);
`endif

endmodule
