// =============================================================================
// opw_fifo.sv : Synchronous FIFO with registered output
// =============================================================================

module opw_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  T                      in_data_i,
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    output T                      out_data_o,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output logic [CountWidth-1:0] count_o
);

  localparam int unsigned DataWidth = $bits(T);
  localparam int unsigned RamThresholdBits = 4096;
  localparam bit UseRam = (Depth * DataWidth) > RamThresholdBits;

  if (Depth < 1) begin : g_bad_depth
    $error("opw_fifo needs Depth of at least 1");
  end

  // ===========================================================================
  // Occupancy and input handshake
  // ===========================================================================

  logic                  push;
  logic                  pop;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_d;
  logic                  in_ready_q;

  assign push = in_valid_i && in_ready_q && !flush_i;
  assign pop  = out_valid_o && out_ready_i && !flush_i;

  always_comb begin
    count_d = count_q;
    if (flush_i) begin
      count_d = '0;
    end else if (push && !pop) begin
      count_d = count_q + CountWidth'(1);
    end else if (pop && !push) begin
      count_d = count_q - CountWidth'(1);
    end
  end

  // Ready is a flop so that it stays low while the block is in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      in_ready_q <= 1'b0;
    end else begin
      count_q    <= count_d;
      in_ready_q <= (32'(count_d) < Depth);
    end
  end

  assign in_ready_o = in_ready_q;
  assign count_o    = count_q;

  // ===========================================================================
  // Storage
  // ===========================================================================

  if (!UseRam) begin : g_flops

    // Output register plus Depth-1 entries behind it
    localparam int unsigned StoreDepth = (Depth > 1) ? Depth - 1 : 1;
    localparam int unsigned PtrWidth = (StoreDepth > 1) ? $clog2(StoreDepth) : 1;
    localparam int unsigned StoreCountWidth = $clog2(StoreDepth + 1);

    T                           out_q;
    logic                       out_valid_q;
    T                           store_q       [StoreDepth];
    logic [       PtrWidth-1:0] read_ptr_q;
    logic [       PtrWidth-1:0] write_ptr_q;
    logic [StoreCountWidth-1:0] store_count_q;
    logic                       store_empty;
    logic                       load_out;
    logic                       store_push;
    logic                       store_pop;

    assign store_empty = (store_count_q == '0);
    assign load_out    = !out_valid_q || pop;
    assign store_pop   = load_out && !store_empty;
    assign store_push  = push && !(load_out && store_empty);

    if (Depth > 1) begin : g_store
      logic [PtrWidth-1:0] read_ptr_next;
      logic [PtrWidth-1:0] write_ptr_next;

      always_comb begin
        read_ptr_next  = read_ptr_q + PtrWidth'(1);
        write_ptr_next = write_ptr_q + PtrWidth'(1);
        if (32'(read_ptr_q) == StoreDepth - 1) read_ptr_next = '0;
        if (32'(write_ptr_q) == StoreDepth - 1) write_ptr_next = '0;
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_ptr_q    <= '0;
          write_ptr_q   <= '0;
          store_count_q <= '0;
        end else if (flush_i) begin
          read_ptr_q    <= '0;
          write_ptr_q   <= '0;
          store_count_q <= '0;
        end else begin
          if (store_pop) read_ptr_q <= read_ptr_next;
          if (store_push) write_ptr_q <= write_ptr_next;
          if (store_push && !store_pop) begin
            store_count_q <= store_count_q + StoreCountWidth'(1);
          end else if (store_pop && !store_push) begin
            store_count_q <= store_count_q - StoreCountWidth'(1);
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (store_push) store_q[write_ptr_q] <= in_data_i;
      end
    end else begin : g_no_store
      assign read_ptr_q    = '0;
      assign write_ptr_q   = '0;
      assign store_count_q = '0;
      assign store_q[0]    = '0;
    end

    // Output register
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q <= 1'b0;
      end else if (flush_i) begin
        out_valid_q <= 1'b0;
      end else if (load_out) begin
        out_valid_q <= !store_empty || push;
      end
    end

    always_ff @(posedge clk_i) begin
      if (load_out) begin
        out_q <= store_empty ? in_data_i : store_q[read_ptr_q];
      end
    end

    assign out_data_o  = out_q;
    assign out_valid_o = out_valid_q;

  end else begin : g_ram

    // RAM behind a two-entry output stage. A read is issued only when the
    // stage can take its data one cycle later, because the RAM cannot stall.
    localparam int unsigned AddrWidth = $clog2(Depth);

    logic [ DataWidth-1:0] ram_rdata;
    logic [ AddrWidth-1:0] read_ptr_q;
    logic [ AddrWidth-1:0] write_ptr_q;
    logic [ AddrWidth-1:0] read_ptr_next;
    logic [ AddrWidth-1:0] write_ptr_next;
    logic [CountWidth-1:0] ram_count_q;
    logic                  ram_empty;
    logic                  ram_read;
    logic                  ram_write;
    logic                  read_pending_q;
    logic                  bypass;
    logic                  stage_in;
    T                      stage_in_data;
    T                      out_q;
    logic                  out_valid_q;
    T                      skid_q;
    logic                  skid_valid_q;
    logic [           1:0] stage_used;

    assign ram_empty  = (ram_count_q == '0);
    assign stage_used = 2'(out_valid_q) + 2'(skid_valid_q) + 2'(read_pending_q) - 2'(pop);
    assign bypass     = push && ram_empty && !read_pending_q && (stage_used < 2'd2);
    assign ram_write  = push && !bypass;
    assign ram_read   = !ram_empty && (stage_used < 2'd2) && !flush_i;

    always_comb begin
      read_ptr_next  = read_ptr_q + AddrWidth'(1);
      write_ptr_next = write_ptr_q + AddrWidth'(1);
      if (32'(read_ptr_q) == Depth - 1) read_ptr_next = '0;
      if (32'(write_ptr_q) == Depth - 1) write_ptr_next = '0;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_ptr_q     <= '0;
        write_ptr_q    <= '0;
        ram_count_q    <= '0;
        read_pending_q <= 1'b0;
      end else if (flush_i) begin
        read_ptr_q     <= '0;
        write_ptr_q    <= '0;
        ram_count_q    <= '0;
        read_pending_q <= 1'b0;
      end else begin
        read_pending_q <= ram_read;
        if (ram_read) read_ptr_q <= read_ptr_next;
        if (ram_write) write_ptr_q <= write_ptr_next;
        if (ram_write && !ram_read) begin
          ram_count_q <= ram_count_q + CountWidth'(1);
        end else if (ram_read && !ram_write) begin
          ram_count_q <= ram_count_q - CountWidth'(1);
        end
      end
    end

    opw_ram_1r1w #(
        .Depth(Depth),
        .Width(DataWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (ram_write),
        .waddr_i(write_ptr_q),
        .wdata_i(in_data_i),
        .re_i   (ram_read),
        .raddr_i(read_ptr_q),
        .rdata_o(ram_rdata)
    );

    // Output stage: out_q is the head, skid_q the entry behind it
    assign stage_in      = read_pending_q || bypass;
    assign stage_in_data = read_pending_q ? T'(ram_rdata) : in_data_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q  <= 1'b0;
        skid_valid_q <= 1'b0;
      end else if (flush_i) begin
        out_valid_q  <= 1'b0;
        skid_valid_q <= 1'b0;
      end else if (!out_valid_q || pop) begin
        out_valid_q  <= skid_valid_q || stage_in;
        skid_valid_q <= skid_valid_q && stage_in;
      end else if (stage_in) begin
        skid_valid_q <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!out_valid_q || pop) begin
        out_q <= skid_valid_q ? skid_q : stage_in_data;
        if (skid_valid_q) skid_q <= stage_in_data;
      end else if (stage_in) begin
        skid_q <= stage_in_data;
      end
    end

    assign out_data_o  = out_q;
    assign out_valid_o = out_valid_q;

`ifndef SYNTHESIS
    stage_overrun :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(out_valid_q && skid_valid_q && !pop && stage_in));
`endif

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Depth);

  no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready_o |-> 32'(count_q) < Depth);

  no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> count_q != '0);

  empty_means_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q == '0 |-> !out_valid_o);

  out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable(
      out_data_o
  ));
`endif

endmodule
