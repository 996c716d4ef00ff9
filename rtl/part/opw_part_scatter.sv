// =============================================================================
// opw_part_scatter.sv : Write-combining buffers and staging writes
// =============================================================================

module opw_part_scatter
  import opw_pkg::*;
  import opw_part_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          flush_i,
    input  logic                          kill_i,
    input  job_id_t                       job_i,
    input  lanes_t                        lanes_i,
    input  logic        [            3:0] bits_i,
    input  logic        [            2:0] stage_shift_i,
    input  spm_line_t                     area_base_i,
    input  logic        [            5:0] page_base_i,
    input  logic                          run_i,
    input  group_part_t                   group_part_i,
    input  logic                          group_valid_i,
    output logic                          part_pop_o,
    output logic                          group_done_o,
    output logic                          lane_read_o,
    input  lane_t       [WindowLanes-1:0] lane_i,
    output logic                          input_done_o,
    input  logic                          drain_i,
    output logic                          drain_done_o,
    output logic        [           63:0] records_o,
    input  logic                          init_valid_i,
    input  part_t                         init_part_i,
    input  part_state_t                   init_state_i,
    output spm_req_t                      spm_wr_req_o,
    output logic                          spm_wr_req_valid_o,
    input  logic                          spm_wr_req_ready_i,
    output flush_t                        flush_o,
    output logic                          flush_valid_o,
    input  logic                          flush_ready_i,
    output part_t                         query_part_o,
    output staged_t                       query_slot_o,
    input  logic                          hazard_i,
    output logic                          wr_accept_o,
    output logic                          busy_o
);

  localparam int unsigned VecLanes = 8;
  localparam int unsigned RecordsWidth = 48;

  part_t last_part;
  assign last_part = part_t'((11'd1 << bits_i) - 11'd1);

  // ===========================================================================
  // Record pick
  // ===========================================================================

  // Groups of the scatter pass hold one record, at lane 0. The next record
  // or drained partition waits in a register, so the buffer RAMs take their
  // read address straight from a flop.

  logic  b_valid_q;
  logic  b_done;
  logic  b_accept;
  logic  a_valid_q;
  part_t a_part_q;
  logic  a_empty_q;
  logic  a_eop_q;
  logic  a_drain_q;
  logic  a_last_q;
  logic  a_skip;
  logic  a_free;
  logic  part_take;
  logic  drain_take;
  logic  move;
  logic  drain_q;
  part_t drain_part_q;
  logic  eop_seen_q;

  assign b_accept     = !b_valid_q || b_done;
  assign move         = a_valid_q && !a_empty_q && b_accept && !kill_i;
  assign a_skip       = a_valid_q && a_empty_q && !kill_i;
  assign a_free       = !a_valid_q || move || a_skip;
  assign part_take    = a_free && !drain_q && run_i && group_valid_i && !kill_i;
  assign drain_take   = a_free && drain_q && !kill_i;
  assign part_pop_o   = part_take;
  assign group_done_o = (move && !a_drain_q) || a_skip;

  // Record count and end of pass come with the group itself
  logic unused_group_part;
  assign unused_group_part = ^group_part_i.part[GroupRecords-1:1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q      <= 1'b0;
      drain_part_q <= '0;
      eop_seen_q   <= 1'b0;
      a_valid_q    <= 1'b0;
      a_part_q     <= '0;
      a_empty_q    <= 1'b0;
      a_eop_q      <= 1'b0;
      a_drain_q    <= 1'b0;
      a_last_q     <= 1'b0;
    end else if (flush_i) begin
      drain_q    <= 1'b0;
      eop_seen_q <= 1'b0;
      a_valid_q  <= 1'b0;
    end else begin
      if (group_done_o && a_eop_q) eop_seen_q <= 1'b1;
      if (drain_i) begin
        drain_q      <= 1'b1;
        drain_part_q <= '0;
      end else if (drain_take) begin
        drain_part_q <= drain_part_q + part_t'(1);
        if (drain_part_q == last_part) drain_q <= 1'b0;
      end

      if (part_take || drain_take) a_valid_q <= 1'b1;
      else if (move || a_skip) a_valid_q <= 1'b0;

      if (part_take) begin
        a_part_q  <= group_part_i.part[0];
        a_empty_q <= (group_part_i.records == 3'd0);
        a_eop_q   <= group_part_i.eop;
        a_drain_q <= 1'b0;
        a_last_q  <= 1'b0;
      end else if (drain_take) begin
        a_part_q  <= drain_part_q;
        a_empty_q <= 1'b0;
        a_eop_q   <= 1'b0;
        a_drain_q <= 1'b1;
        a_last_q  <= (drain_part_q == last_part);
      end
    end
  end

  assign input_done_o = eop_seen_q && !b_valid_q && !a_valid_q;

  // ===========================================================================
  // Partition state and buffers
  // ===========================================================================

  part_state_t state_rdata;
  wcb_t        wcb_rdata;
  logic        b_write;
  part_t       b_part_q;
  part_state_t next_state;
  wcb_t        next_wcb;

  // The buffers are split in four banks by the low partition bits, and each
  // bank keeps its own read and write address flops. One address net then
  // reaches 14 macros rather than 56.
  localparam int unsigned Banks = 4;
  localparam int unsigned BankBits = 2;
  localparam int unsigned BankDepth = MaxParts / Banks;

  typedef logic [MaxPartBits-BankBits-1:0] bank_addr_t;

  logic        [BankBits-1:0] read_bank;
  logic        [BankBits-1:0] b_bank;
  part_t                      next_pick;
  bank_addr_t  [   Banks-1:0] read_addr_q;
  bank_addr_t  [   Banks-1:0] write_addr_q;
  part_state_t [   Banks-1:0] bank_state;
  wcb_t        [   Banks-1:0] bank_wcb;

  assign next_pick = part_take ? group_part_i.part[0] : drain_part_q;
  assign read_bank = a_part_q[BankBits-1:0];
  assign b_bank    = b_part_q[BankBits-1:0];

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Banks; k++) begin
      if ((part_take || drain_take) && next_pick[BankBits-1:0] == BankBits'(k)) begin
        read_addr_q[k] <= next_pick[MaxPartBits-1:BankBits];
      end
      if (move && read_bank == BankBits'(k)) write_addr_q[k] <= a_part_q[MaxPartBits-1:BankBits];
    end
  end

  for (genvar k = 0; k < Banks; k++) begin : g_bank
    logic init_here;
    logic write_here;

    assign init_here  = init_valid_i && init_part_i[BankBits-1:0] == BankBits'(k);
    assign write_here = b_write && b_bank == BankBits'(k);

    opw_ram_1r1w #(
        .Depth(BankDepth),
        .Width($bits(part_state_t))
    ) u_state (
        .clk_i  (clk_i),
        .we_i   (init_here || write_here),
        .waddr_i(init_valid_i ? init_part_i[MaxPartBits-1:BankBits] : write_addr_q[k]),
        .wdata_i(init_valid_i ? init_state_i : next_state),
        .re_i   (move && read_bank == BankBits'(k)),
        .raddr_i(read_addr_q[k]),
        .rdata_o(bank_state[k])
    );

    opw_ram_1r1w #(
        .Depth(BankDepth),
        .Width($bits(wcb_t))
    ) u_wcb (
        .clk_i  (clk_i),
        .we_i   (write_here),
        .waddr_i(write_addr_q[k]),
        .wdata_i(next_wcb),
        .re_i   (move && read_bank == BankBits'(k)),
        .raddr_i(read_addr_q[k]),
        .rdata_o(bank_wcb[k])
    );
  end

  assign state_rdata = bank_state[b_bank];
  assign wcb_rdata   = bank_wcb[b_bank];

  // ===========================================================================
  // Append
  // ===========================================================================

  lane_t       [WindowLanes-1:0] b_lane;
  logic                          b_skip_q;
  lanes_t                        b_lanes_q;
  logic                          b_drain_q;
  logic                          b_last_q;
  logic                          forward_valid_q;
  part_t                         forward_part_q;
  part_state_t                   forward_state_q;
  wcb_t                          forward_wcb_q;
  part_state_t                   state;
  wcb_t                          wcb;
  lane_t       [   VecLanes-1:0] vec;
  logic        [            3:0] lanes;
  logic        [            3:0] total;
  logic                          split;
  logic                          line_out;
  staged_t                       staged;
  logic        [            6:0] page_room;
  logic        [            6:0] cap;
  logic        [            5:0] page_pos;
  logic                          flush;
  logic                          block;
  logic                          wr_valid_q;
  logic                          wr_busy;
  spm_line_t                     slot_base;

  // The RAM returns old data when written in the cycle of the read, so the
  // last update is forwarded to a record of the same partition
  assign state = (forward_valid_q && forward_part_q == b_part_q) ? forward_state_q : state_rdata;
  assign wcb = (forward_valid_q && forward_part_q == b_part_q) ? forward_wcb_q : wcb_rdata;

  // A record of five lanes on a buffer holding three fills two lines. The
  // first lane is taken alone, and the other four follow in the next cycle.
  assign split = !b_drain_q && (4'(state.fill) + 4'(b_lanes_q) == 4'(VecLanes));
  assign lanes = b_drain_q ? 4'd0 : (split ? 4'd1 : 4'(b_lanes_q));
  assign total = 4'(state.fill) + lanes;

  // Record lanes come from the group RAM, which holds its output while no
  // record moves. After a split the first lane is already in a line.
  assign lane_read_o = move && !a_drain_q;

  always_comb begin
    for (int i = 0; i < WindowLanes; i++) begin
      b_lane[i] = lane_i[i];
      if (b_skip_q) b_lane[i] = (i + 1 < WindowLanes) ? lane_i[i+1] : '0;
    end
  end

  // The record is shifted behind the buffered lanes in two steps. Lanes
  // past the record or the buffer hold stale data, which no write uses.
  lane_t [VecLanes-1:0] shift_one;
  lane_t [VecLanes-1:0] shift_two;

  always_comb begin
    for (int i = 0; i < VecLanes; i++) begin
      shift_one[i] = (i < WindowLanes) ? b_lane[i] : '0;
      if (state.fill[0]) shift_one[i] = (i >= 1 && i - 1 < WindowLanes) ? b_lane[i-1] : '0;
    end
    for (int i = 0; i < VecLanes; i++) begin
      shift_two[i] = shift_one[i];
      if (state.fill[1]) shift_two[i] = (i >= 2) ? shift_one[i-2] : '0;
    end
    for (int i = 0; i < VecLanes; i++) begin
      vec[i] = shift_two[i];
      if (i < 3 && 2'(i) < state.fill) vec[i] = wcb[i];
    end
  end

  // Staging slots of a flush never cross a 4 KiB page of the output
  assign line_out  = b_drain_q ? (state.fill != 2'd0) : (total >= 4'd4);
  assign staged    = state.staged + staged_t'(line_out);
  assign page_pos  = page_base_i + state.line[5:0];
  assign page_room = 7'(PageLines) - 7'(page_pos);
  assign cap       = ((7'd1 << stage_shift_i) < page_room) ? (7'd1 << stage_shift_i) : page_room;
  assign flush     = b_drain_q ? (staged != '0) : (line_out && 7'(staged) == cap);
  assign slot_base = area_base_i + spm_line_t'(spm_line_t'(b_part_q) << stage_shift_i);

  always_comb begin
    next_state        = state;
    next_state.fill   = b_drain_q ? 2'd0 : total[1:0];
    next_state.staged = flush ? '0 : staged;
    next_state.line   = flush ? state.line + line_t'(staged) : state.line;
    for (int i = 0; i < 3; i++) next_wcb[i] = (total >= 4'd4) ? vec[i+4] : vec[i];
  end

  assign wr_busy = wr_valid_q && !spm_wr_req_ready_i;
  assign block = (line_out && (hazard_i || wr_busy)) || (flush && !flush_ready_i);
  assign b_write = b_valid_q && !block && !kill_i;
  assign b_done = b_write && !split;

  assign query_part_o = b_part_q;
  assign query_slot_o = state.staged;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q       <= 1'b0;
      forward_valid_q <= 1'b0;
    end else if (flush_i) begin
      b_valid_q       <= 1'b0;
      forward_valid_q <= 1'b0;
    end else begin
      if (move) b_valid_q <= 1'b1;
      else if (b_done) b_valid_q <= 1'b0;
      if (init_valid_i) forward_valid_q <= 1'b0;
      else if (b_write) forward_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (move) begin
      b_skip_q  <= 1'b0;
      b_lanes_q <= lanes_i;
      b_part_q  <= a_part_q;
      b_drain_q <= a_drain_q;
      b_last_q  <= a_last_q;
    end else if (b_write && split) begin
      b_skip_q  <= 1'b1;
      b_lanes_q <= b_lanes_q - lanes_t'(1);
    end
    if (b_write) begin
      forward_part_q  <= b_part_q;
      forward_state_q <= next_state;
      forward_wcb_q   <= next_wcb;
    end
  end

  // ===========================================================================
  // Staging writes and flush requests
  // ===========================================================================

  logic                    drain_done_q;
  logic [RecordsWidth-1:0] records_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q   <= 1'b0;
      drain_done_q <= 1'b0;
      records_q    <= '0;
    end else begin
      if (b_write && line_out) wr_valid_q <= 1'b1;
      else if (spm_wr_req_ready_i) wr_valid_q <= 1'b0;
      if (flush_i || drain_i) drain_done_q <= 1'b0;
      else if (b_done && b_last_q) drain_done_q <= 1'b1;
      if (flush_i) records_q <= '0;
      else if (b_done && !b_drain_q) records_q <= records_q + RecordsWidth'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_write && line_out) begin
      spm_wr_req_o.write <= 1'b1;
      spm_wr_req_o.line  <= slot_base + spm_line_t'(state.staged);
      spm_wr_req_o.wdata <= {vec[3], vec[2], vec[1], vec[0]};
      spm_wr_req_o.job   <= job_i;
    end
  end

  assign spm_wr_req_valid_o = wr_valid_q;
  assign wr_accept_o        = wr_valid_q && spm_wr_req_ready_i;
  assign drain_done_o       = drain_done_q;
  assign records_o          = 64'(records_q);

  always_comb begin
    flush_o            = '0;
    flush_o.part       = b_part_q;
    flush_o.slot       = slot_base;
    flush_o.lines      = staged;
    flush_o.mem_line   = state.line;
    flush_o.last_lanes = b_drain_q ? state.fill : 2'd0;
    flush_o.wait_write = line_out || wr_busy;
  end

  assign flush_valid_o = b_valid_q && flush && !kill_i && !(line_out && (hazard_i || wr_busy));
  assign busy_o        = a_valid_q || b_valid_q || wr_valid_q || drain_q;

`ifndef SYNTHESIS
  write_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spm_wr_req_valid_o && !spm_wr_req_ready_i |=> spm_wr_req_valid_o && $stable(
      spm_wr_req_o
  ));

  split_only_on_three_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_q && split |-> state.fill == 2'd3 && b_lanes_q == 3'd5);

  staged_below_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_q && !b_drain_q |-> 7'(state.staged) < cap);

  one_record_a_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      part_take |-> group_part_i.records <= 3'd1);

  no_init_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_valid_i |-> !b_valid_q);
`endif

endmodule
