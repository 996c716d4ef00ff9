// =============================================================================
// opw_rd_extract.sv : Scan byte extraction into column beats
// =============================================================================

module opw_rd_extract
  import opw_pkg::*;
#(
    parameter int unsigned PopWidth   = 17,
    parameter int unsigned ChunkDepth = 512,
    parameter type         chunk_t    = opw_rd_pkg::rd_chunk_t
) (
    input  logic      clk_i,
    input  logic      rst_sync_ni,
    input  logic      flush_i,
    // chunk commands
    input  chunk_t    chunk_i,
    input  logic      chunk_valid_i,
    output logic      chunk_ready_o,
    input  job_id_t   job_i,
    // source beats in request order
    input  beat_t     src_data_i,
    input  logic      src_valid_i,
    output logic      src_ready_o,
    // column beats
    output col_beat_t col_o,
    output logic      col_valid_o,
    input  logic      col_ready_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam logic [1:0] KindValue = 2'd0;
  localparam logic [1:0] KindNullMask = 2'd1;
  localparam logic [1:0] KindNullBit = 2'd2;
  localparam logic [1:0] KindEmpty = 2'd3;

  // The FIFO count is not needed: its ready covers the space check
  /* verilator lint_off PINCONNECTEMPTY */

  function automatic logic [63:0] low_bits(input logic [6:0] count);
    low_bits = '0;
    for (int i = 0; i < 64; i++) low_bits[i] = (7'(i) < count);
  endfunction

  // ===========================================================================
  // Chunk queue
  // ===========================================================================

  chunk_t head;
  logic   head_valid;
  logic   head_take;

  opw_fifo #(
      .T    (chunk_t),
      .Depth(ChunkDepth)
  ) u_chunks (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (chunk_i),
      .in_valid_i (chunk_valid_i),
      .in_ready_o (chunk_ready_o),
      .out_data_o (head),
      .out_valid_o(head_valid),
      .out_ready_i(head_take),
      .count_o    ()
  );

  // ===========================================================================
  // Source window
  // ===========================================================================

  beat_t                w0_q;
  beat_t                w1_q;
  logic  [         1:0] fill_q;
  logic  [PopWidth-1:0] discard_q;
  logic  [         1:0] need;
  logic                 s1_ready;
  logic                 fire;
  logic  [PopWidth-1:0] pop;
  logic  [         1:0] fill_after;
  logic  [PopWidth-1:0] discard_after;
  logic                 take_src;
  logic                 keep_src;

  assign need      = (head.kind == KindEmpty) ? 2'd0 : (head.span2 ? 2'd2 : 2'd1);
  assign fire      = head_valid && (fill_q >= need) && s1_ready && !flush_i;
  assign pop       = fire ? head.pop : '0;
  assign head_take = fire;

  always_comb begin
    if (pop <= PopWidth'(fill_q)) begin
      fill_after    = fill_q - 2'(pop);
      discard_after = discard_q;
    end else begin
      fill_after    = 2'd0;
      discard_after = discard_q + pop - PopWidth'(fill_q);
    end
  end

  assign src_ready_o = flush_i || (discard_after != '0) || (fill_after < 2'd2);
  assign take_src    = src_valid_i && src_ready_o;
  assign keep_src    = take_src && !flush_i && (discard_after == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q    <= '0;
      discard_q <= '0;
    end else if (flush_i) begin
      fill_q    <= '0;
      discard_q <= '0;
    end else begin
      fill_q    <= fill_after + 2'(keep_src);
      discard_q <= discard_after - PopWidth'(take_src && (discard_after != '0));
    end
  end

  always_ff @(posedge clk_i) begin
    if (keep_src && fill_after == 2'd0) begin
      w0_q <= src_data_i;
    end else if (pop == PopWidth'(1) && fill_q == 2'd2) begin
      w0_q <= w1_q;
    end
    if (keep_src && fill_after == 2'd1) w1_q <= src_data_i;
  end

  // ===========================================================================
  // Stage 1: align and mask
  // ===========================================================================

  logic  [2*AxiDataWidth-1:0] window;
  logic  [2*AxiDataWidth-1:0] shifted;
  beat_t                      aligned;
  logic  [              63:0] null_mask;
  logic  [               7:0] first_byte;

  assign window     = {w1_q, w0_q};
  assign shifted    = window >> {head.offset, 3'd0};
  assign null_mask  = 64'(shifted[71:0] >> head.bitsel) & low_bits(head.count);
  assign first_byte = shifted[7:0];

  always_comb begin
    for (int b = 0; b < BeatBytes; b++) begin
      aligned[8*b+:8] = (7'(b) < head.len) ? shifted[8*b+:8] : 8'd0;
    end
  end

  typedef struct packed {
    logic [1:0]            kind;
    beat_t                 data;
    logic [63:0]           mask;
    logic                  bit_value;
    logic [5:0]            pos;
    logic                  emit;
    logic [5:0]            index;
    logic [6:0]            count;
    logic                  clear;
    logic                  nulls;
    logic [ColIdWidth-1:0] column;
    logic [63:0]           row;
    logic                  tile_last;
    logic                  scan_last;
    job_id_t               job;
  } stage_t;

  stage_t s2_q;
  logic   s2_valid_q;
  logic   s2_emits;
  logic   s2_advance;
  logic   out_ready;

  assign s2_emits   = (s2_q.kind == KindEmpty) || (s2_q.kind == KindValue && s2_q.emit);
  assign s2_advance = s2_valid_q && (!s2_emits || out_ready);
  assign s1_ready   = !s2_valid_q || s2_advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (flush_i) begin
      s2_valid_q <= 1'b0;
    end else if (s1_ready) begin
      s2_valid_q <= fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      s2_q <= '{
          kind: head.kind,
          data: aligned,
          mask: null_mask,
          bit_value: first_byte[head.bitsel],
          pos: head.pos,
          emit: head.emit,
          index: head.index,
          count: head.count,
          clear: head.clear,
          nulls: head.nulls,
          column: head.column,
          row: head.row + 64'(head.index),
          tile_last: head.tile_last,
          scan_last: head.scan_last,
          job: job_i
      };
    end
  end

  // ===========================================================================
  // Stage 2: place, accumulate and emit
  // ===========================================================================

  beat_t            acc_q;
  beat_t            acc_next;
  logic      [63:0] mask_q;
  logic      [63:0] beat_nulls;
  col_beat_t        out_beat;

  assign acc_next   = acc_q | (s2_q.data << {s2_q.pos, 3'd0});
  assign beat_nulls = s2_q.nulls ? ((mask_q >> s2_q.index) & low_bits(s2_q.count)) : 64'd0;

  always_comb begin
    out_beat           = '0;
    out_beat.job       = s2_q.job;
    out_beat.column    = s2_q.column;
    out_beat.data      = (s2_q.kind == KindEmpty) ? '0 : acc_next;
    out_beat.nulls     = beat_nulls;
    out_beat.count     = s2_q.count;
    out_beat.row       = s2_q.row;
    out_beat.tile_last = s2_q.tile_last;
    out_beat.scan_last = s2_q.scan_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q  <= '0;
      mask_q <= '0;
    end else if (flush_i) begin
      acc_q  <= '0;
      mask_q <= '0;
    end else if (s2_advance) begin
      case (s2_q.kind)
        KindValue: acc_q <= s2_q.emit ? '0 : acc_next;
        KindNullMask: mask_q <= s2_q.mask;
        KindNullBit: begin
          if (s2_q.clear) begin
            mask_q <= 64'(s2_q.bit_value) << s2_q.index;
          end else begin
            mask_q[s2_q.index] <= s2_q.bit_value;
          end
        end
        default: ;
      endcase
    end
  end

  opw_fifo #(
      .T    (col_beat_t),
      .Depth(2)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (out_beat),
      .in_valid_i (s2_valid_q && s2_emits && !flush_i),
      .in_ready_o (out_ready),
      .out_data_o (col_o),
      .out_valid_o(col_valid_o),
      .out_ready_i(col_ready_i),
      .count_o    ()
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  window_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_q <= 2'd2);

  chunk_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire && head.kind == KindValue |->
      (head.len != 7'd0 || !head.emit) && head.len <= 7'd64 &&
      ((7'(head.offset) + head.len > 7'd64) == head.span2));

  chunk_placed_in_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire && head.kind == KindValue |-> (8'(head.pos) + 8'(head.len)) <= 8'd64);

  col_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      col_valid_o && !col_ready_i && !flush_i |=> col_valid_o && $stable(
      col_o
  ));
`endif

endmodule
