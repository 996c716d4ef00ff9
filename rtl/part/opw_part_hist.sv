// =============================================================================
// opw_part_hist.sv : Partition histogram and partition offsets
// =============================================================================

module opw_part_hist
  import opw_pkg::*;
  import opw_part_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_sync_ni,
    input  logic               flush_i,
    input  logic        [ 3:0] bits_i,
    input  lanes_t             lanes_i,
    input  logic               clear_i,
    output logic               clear_busy_o,
    input  group_part_t        group_i,
    input  logic               group_valid_i,
    output logic               update_busy_o,
    input  logic               sum_i,
    output logic               sum_busy_o,
    output logic        [63:0] records_o,
    output logic        [63:0] required_o,
    output logic               init_valid_o,
    output part_t              init_part_o,
    output part_state_t        init_state_o,
    input  logic               count_re_i,
    input  part_t              count_addr_i,
    output count_t             count_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned RecordsWidth = 48;
  localparam int unsigned ProductWidth = CountWidth + 3;

  part_t last_part;
  line_t header_lines;

  assign last_part    = part_t'((11'd1 << bits_i) - 11'd1);
  assign header_lines = (bits_i <= 4'd2) ? line_t'(1) : line_t'(1) << (bits_i - 4'd2);

  // ===========================================================================
  // Count copies, one a record lane
  // ===========================================================================

  // Four records a cycle may all name different partitions, so every lane
  // counts into its own copy and the copies are summed after the pass.

  logic   [GroupRecords-1:0] ram_we;
  part_t  [GroupRecords-1:0] ram_waddr;
  count_t [GroupRecords-1:0] ram_wdata;
  logic   [GroupRecords-1:0] ram_re;
  part_t  [GroupRecords-1:0] ram_raddr;
  count_t [GroupRecords-1:0] ram_rdata;

  for (genvar r = 0; r < GroupRecords; r++) begin : g_copy
    opw_ram_1r1w #(
        .Depth(MaxParts),
        .Width(CountWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (ram_we[r]),
        .waddr_i(ram_waddr[r]),
        .wdata_i(ram_wdata[r]),
        .re_i   (ram_re[r]),
        .raddr_i(ram_raddr[r]),
        .rdata_o(ram_rdata[r])
    );
  end

  assign count_o = ram_rdata[0];

  // The end of the pass is seen by the caller
  logic unused_eop;
  assign unused_eop = group_i.eop;

  // ===========================================================================
  // Clear sweep
  // ===========================================================================

  logic  clear_q;
  part_t clear_part_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q      <= 1'b0;
      clear_part_q <= '0;
    end else if (clear_i) begin
      clear_q      <= 1'b1;
      clear_part_q <= '0;
    end else if (flush_i) begin
      clear_q <= 1'b0;
    end else if (clear_q) begin
      clear_part_q <= clear_part_q + part_t'(1);
      if (clear_part_q == last_part) clear_q <= 1'b0;
    end
  end

  assign clear_busy_o = clear_q;

  // ===========================================================================
  // Count update
  // ===========================================================================

  logic   [GroupRecords-1:0] update_valid_q;
  part_t  [GroupRecords-1:0] update_part_q;
  logic   [GroupRecords-1:0] forward_valid_q;
  part_t  [GroupRecords-1:0] forward_part_q;
  count_t [GroupRecords-1:0] forward_count_q;
  count_t [GroupRecords-1:0] update_count;

  // The RAM returns old data when it is written in the cycle of the read, so
  // the last count written by each lane is forwarded
  always_comb begin
    for (int r = 0; r < GroupRecords; r++) begin
      update_count[r] = ram_rdata[r];
      if (forward_valid_q[r] && forward_part_q[r] == update_part_q[r]) begin
        update_count[r] = forward_count_q[r];
      end
      update_count[r] = update_count[r] + count_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_q  <= '0;
      forward_valid_q <= '0;
    end else if (flush_i || clear_i || sum_i) begin
      update_valid_q  <= '0;
      forward_valid_q <= '0;
    end else begin
      for (int r = 0; r < GroupRecords; r++) begin
        update_valid_q[r] <= group_valid_i && (3'(r) < group_i.records);
        if (update_valid_q[r]) forward_valid_q[r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    update_part_q <= group_i.part;
    for (int r = 0; r < GroupRecords; r++) begin
      if (update_valid_q[r]) begin
        forward_part_q[r]  <= update_part_q[r];
        forward_count_q[r] <= update_count[r];
      end
    end
  end

  assign update_busy_o = |update_valid_q;

  // ===========================================================================
  // Sum sweep
  // ===========================================================================

  logic                      sum_q;
  part_t                     sum_part_q;
  logic   [             4:0] stage_valid_q;
  part_t                     stage_part_q  [5];
  count_t                    pair_low_q;
  count_t                    pair_high_q;
  count_t                    total_q;
  logic   [ProductWidth-1:0] product_q;
  line_t                     lines_q;
  line_t                     offset_q;
  logic   [RecordsWidth-1:0] records_q;
  logic   [ProductWidth-1:0] product;

  always_comb begin
    unique case (lanes_i)
      3'd1:    product = ProductWidth'(total_q);
      3'd2:    product = ProductWidth'(total_q) << 1;
      3'd3:    product = ProductWidth'(total_q) + (ProductWidth'(total_q) << 1);
      3'd4:    product = ProductWidth'(total_q) << 2;
      default: product = ProductWidth'(total_q) + (ProductWidth'(total_q) << 2);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q         <= 1'b0;
      sum_part_q    <= '0;
      stage_valid_q <= '0;
      offset_q      <= '0;
      records_q     <= '0;
    end else if (flush_i) begin
      sum_q         <= 1'b0;
      stage_valid_q <= '0;
    end else if (sum_i) begin
      sum_q      <= 1'b1;
      sum_part_q <= '0;
      offset_q   <= '0;
      records_q  <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[3:0], sum_q};
      if (sum_q) begin
        sum_part_q <= sum_part_q + part_t'(1);
        if (sum_part_q == last_part) sum_q <= 1'b0;
      end
      if (stage_valid_q[2]) records_q <= records_q + RecordsWidth'(total_q);
      if (stage_valid_q[4]) offset_q <= offset_q + lines_q;
    end
  end

  always_ff @(posedge clk_i) begin
    stage_part_q[0] <= sum_part_q;
    for (int s = 1; s < 5; s++) stage_part_q[s] <= stage_part_q[s-1];
    pair_low_q  <= ram_rdata[0] + ram_rdata[1];
    pair_high_q <= ram_rdata[2] + ram_rdata[3];
    total_q     <= pair_low_q + pair_high_q;
    product_q   <= product;
    lines_q     <= line_t'((product_q + ProductWidth'(3)) >> 2);
  end

  assign sum_busy_o   = sum_q || (stage_valid_q != '0);

  // Partition j starts at the header plus the lines of partitions below j
  assign init_valid_o = stage_valid_q[4];
  assign init_part_o  = stage_part_q[4];
  always_comb begin
    init_state_o        = '0;
    init_state_o.line   = header_lines + offset_q;
    init_state_o.staged = '0;
    init_state_o.fill   = '0;
  end

  assign records_o  = 64'(records_q);
  assign required_o = 64'(header_lines + offset_q) << 6;

  // ===========================================================================
  // RAM ports
  // ===========================================================================

  always_comb begin
    for (int r = 0; r < GroupRecords; r++) begin
      ram_re[r]    = group_valid_i && (3'(r) < group_i.records);
      ram_raddr[r] = group_i.part[r];
      if (sum_q) begin
        ram_re[r]    = 1'b1;
        ram_raddr[r] = sum_part_q;
      end else if (r == 0 && count_re_i) begin
        ram_re[r]    = 1'b1;
        ram_raddr[r] = count_addr_i;
      end

      ram_we[r]    = update_valid_q[r];
      ram_waddr[r] = update_part_q[r];
      ram_wdata[r] = update_count[r];
      if (clear_q) begin
        ram_we[r]    = 1'b1;
        ram_waddr[r] = clear_part_q;
        ram_wdata[r] = '0;
      end else if (stage_valid_q[2]) begin
        ram_we[r]    = 1'b1;
        ram_waddr[r] = stage_part_q[2];
        ram_wdata[r] = (r == 0) ? total_q : '0;
      end
    end
  end

`ifndef SYNTHESIS
  one_phase_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {clear_q, sum_q || (stage_valid_q != '0), group_valid_i || update_busy_o}
  ));

  count_port_idle_in_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_re_i |-> !sum_busy_o && !clear_q);
`endif

endmodule
