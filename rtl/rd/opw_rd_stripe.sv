// =============================================================================
// opw_rd_stripe.sv : Column-tile planner for multi-column scans
// =============================================================================

module opw_rd_stripe
  import opw_pkg::*;
#(
    parameter int unsigned PopWidth = 17,
    parameter bit          Delivery = 1'b1,
    parameter type         item_t   = opw_rd_pkg::rd_item_t,
    parameter type         plan_t   = opw_rd_pkg::rd_plan_t,
    parameter type         desc_t   = opw_rd_pkg::rd_desc_t
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             flush_i,
    input  logic                             start_i,
    input  logic      [           3:0]       num_columns_i,
    input  logic      [          63:0]       row_start_i,
    input  logic      [          63:0]       row_count_i,
    input  scan_col_t [MaxColumns-1:0]       col_i,
    input  logic      [MaxColumns-1:0][63:0] col_addr_i,
    output item_t                            item_o,
    output logic                             item_valid_o,
    input  logic                             item_ready_i,
    output plan_t                            plan_o,
    output logic                             plan_valid_o,
    input  logic                             plan_ready_i,
    output desc_t                            desc_o,
    output logic                             desc_valid_o,
    // An issue-only planner has no descriptor queue to pop
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                             desc_ready_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned TileRows = 64;
  localparam int unsigned MiscStream = MaxColumns;

  // The planner runs this many column tiles ahead, so that reads are issued early
  localparam int unsigned DescDepth = 4;

  // The FIFO count is not needed: its ready covers the space check
  /* verilator lint_off PINCONNECTEMPTY */

  typedef enum logic [2:0] {
    PIdle,
    PStart,
    PCalc,
    PNull,
    PPush
  } state_e;

  state_e                           state_q;
  logic      [MaxColumns-1:0][63:0] addr_q;
  logic      [           2:0]       col_q;
  logic      [          63:0]       rows_left_q;
  logic      [          63:0]       tile_row_q;
  logic      [           6:0]       n_q;
  logic      [          23:0]       end_off_q;
  logic      [MaxColumns-1:0][23:0] full_off_q;
  logic      [          63:0]       tile_next_q;
  logic      [          63:0]       nb_first_q;
  logic      [          57:0]       last_q;
  logic      [          57:0]       nb_last_q;

  // Column bases arrive already advanced to the first row in col_addr_i
  /* verilator lint_off UNUSEDSIGNAL */
  scan_col_t                        cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [          63:0]       start;
  logic      [           5:0]       last_row;
  logic      [           6:0]       mask_tail;
  logic                             last_tile;
  logic                             last_column;
  logic      [          57:0]       first_beat;
  logic      [          57:0]       next_first;
  logic      [          57:0]       last_eff;
  logic                             keep;
  logic      [           6:0]       n_after;
  logic                             desc_ready;
  logic                             push_ready;
  logic                             null_ready;
  desc_t                            desc;

  assign cfg         = col_i[col_q];
  assign start       = addr_q[col_q];
  assign last_row    = n_q[5:0] - 6'd1;
  assign mask_tail   = (7'(tile_row_q[2:0]) + n_q - 7'd1) >> 3;
  assign last_tile   = (rows_left_q == 64'(n_q));
  assign last_column = (4'(col_q) == num_columns_i - 4'd1);
  assign first_beat  = start[63:6];
  assign next_first  = tile_next_q[63:6];
  assign n_after     = (rows_left_q[63:7] != '0) ? 7'(TileRows) : rows_left_q[6:0] - 7'(TileRows);

  // Beats between two tiles of a column are delivered with the first tile, and
  // a beat that both tiles use is delivered to each of them
  assign keep        = !last_tile && (next_first == last_q);
  assign last_eff    = (!last_tile && next_first > last_q) ? next_first - 58'd1 : last_q;

  // Next column tile
  logic [ 2:0] col_next;
  logic [ 6:0] n_next;
  logic [63:0] start_next;
  logic [15:0] stride_next;
  logic        fast_next;
  logic        step;

  assign step        = (state_q == PPush) && push_ready && !(last_column && last_tile);
  assign col_next    = last_column ? 3'd0 : col_q + 3'd1;
  assign n_next      = last_column ? n_after : n_q;
  assign stride_next = col_i[col_next].stride;
  assign start_next  = (col_next == col_q) ? tile_next_q : addr_q[col_next];
  assign fast_next   = (n_next == 7'(TileRows)) && (col_i[col_next].null_bitmap == '0);

  assign null_ready  = item_ready_i && plan_ready_i;
  assign push_ready  = item_ready_i && plan_ready_i && desc_ready;

  always_comb begin
    item_o       = '0;
    plan_o       = '0;
    item_valid_o = 1'b0;
    plan_valid_o = 1'b0;
    if (state_q == PNull) begin
      item_o.beat   = nb_first_q[63:6];
      item_o.count  = 48'(nb_last_q - nb_first_q[63:6] + 58'd1);
      plan_o.stream = 4'(MiscStream);
      plan_o.beats  = PopWidth'(nb_last_q - nb_first_q[63:6] + 58'd1);
      item_valid_o  = null_ready;
      plan_valid_o  = null_ready && Delivery;
    end else if (state_q == PPush) begin
      item_o.column_item = 1'b1;
      item_o.column      = col_q;
      item_o.beat        = last_eff;
      plan_o.stream      = 4'(col_q);
      plan_o.beats       = PopWidth'(last_eff - first_beat + 58'd1);
      plan_o.keep        = keep;
      item_valid_o       = push_ready;
      plan_valid_o       = push_ready && Delivery;
    end
  end

  always_comb begin
    desc            = '0;
    desc.column     = col_q;
    desc.start      = start;
    desc.n          = n_q;
    desc.tile_row   = tile_row_q;
    desc.seg_last   = last_eff;
    desc.tile_next  = tile_next_q;
    desc.nulls      = (cfg.null_bitmap != '0);
    desc.nb_offset  = nb_first_q[5:0];
    desc.mask_span2 = (nb_last_q != nb_first_q[63:6]);
    desc.last_tile  = last_tile;
    desc.last_col   = last_column;
    desc.width      = cfg.width;
    desc.stride     = cfg.stride;
    desc.dense      = (16'(cfg.width) == cfg.stride);
    desc.vpb        = opw_rd_pkg::values_per_beat(cfg.width);
    desc.full       = opw_rd_pkg::full_bytes(cfg.width);
  end

  if (Delivery) begin : g_desc
    opw_fifo #(
        .T    (desc_t),
        .Depth(DescDepth)
    ) u_desc (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_data_i  (desc),
        .in_valid_i (state_q == PPush && push_ready),
        .in_ready_o (desc_ready),
        .out_data_o (desc_o),
        .out_valid_o(desc_valid_o),
        .out_ready_i(desc_ready_i),
        .count_o    ()
    );
  end else begin : g_no_desc
    assign desc_ready   = 1'b1;
    assign desc_o       = desc;
    assign desc_valid_o = 1'b0;
  end

  // ===========================================================================
  // Walk over tiles and columns
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PIdle;
      col_q   <= '0;
      n_q     <= '0;
    end else if (flush_i) begin
      state_q <= PIdle;
    end else begin
      case (state_q)
        PIdle: begin
          if (start_i) begin
            state_q <= PStart;
            col_q   <= '0;
            n_q     <= (row_count_i >= 64'(TileRows)) ? 7'(TileRows) : 7'(row_count_i);
          end
        end
        PStart:  state_q <= (n_q == 7'(TileRows) && cfg.null_bitmap == '0) ? PPush : PCalc;
        PCalc:   state_q <= (cfg.null_bitmap != '0) ? PNull : PPush;
        PNull:   if (null_ready) state_q <= PPush;
        PPush: begin
          if (step) begin
            col_q   <= col_next;
            n_q     <= n_next;
            state_q <= fast_next ? PPush : PStart;
          end else if (push_ready) begin
            state_q <= PIdle;
          end
        end
        default: state_q <= PIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == PIdle && start_i) begin
      addr_q      <= col_addr_i;
      rows_left_q <= row_count_i;
      tile_row_q  <= row_start_i;
      for (int c = 0; c < MaxColumns; c++) begin
        full_off_q[c] <= 24'({col_i[c].stride, 6'd0}) - 24'(col_i[c].stride) +
            24'(col_i[c].width) - 24'd1;
      end
    end

    // A full tile ends at an offset known per column, so its last beat is found at once
    // A full column tile without nulls is set up while the one before it is
    // pushed, so such tiles go out one a cycle
    if (step && fast_next) begin
      end_off_q   <= full_off_q[col_next];
      last_q      <= 58'((start_next + 64'(full_off_q[col_next])) >> 6);
      tile_next_q <= start_next + 64'({stride_next, 6'd0});
    end
    if (state_q == PStart) begin
      if (n_q == 7'(TileRows)) begin
        end_off_q <= full_off_q[col_q];
        last_q    <= 58'((start + 64'(full_off_q[col_q])) >> 6);
      end else begin
        end_off_q <= 24'(22'(last_row) * 22'(cfg.stride)) + 24'(cfg.width) - 24'd1;
      end
      tile_next_q <= start + 64'({cfg.stride, 6'd0});
      nb_first_q  <= cfg.null_bitmap + {3'd0, tile_row_q[63:3]};
    end
    if (state_q == PCalc) begin
      last_q    <= 58'((start + 64'(end_off_q)) >> 6);
      nb_last_q <= 58'((nb_first_q + 64'(mask_tail)) >> 6);
    end
    if (state_q == PPush && push_ready) begin
      addr_q[col_q] <= tile_next_q;
      if (last_column && !last_tile) begin
        rows_left_q <= rows_left_q - 64'(n_q);
        tile_row_q  <= tile_row_q + 64'(TileRows);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == PIdle);

  tiles_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == PPush |-> last_eff >= last_q && last_eff >= first_beat);
`endif

endmodule
