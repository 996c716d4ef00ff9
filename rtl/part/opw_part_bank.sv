// =============================================================================
// opw_part_bank.sv : Write-combining buffers of one scatter bank
// =============================================================================

module opw_part_bank
  import opw_pkg::*;
  import opw_part_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_sync_ni,
    input  logic              flush_i,
    input  logic              kill_i,
    input  lanes_t            lanes_i,
    input  logic        [2:0] stage_shift_i,
    input  logic        [2:0] ring_shift_i,
    input  spm_line_t         area_base_i,
    input  logic        [5:0] page_base_i,
    input  bank_entry_t       entry_i,
    input  logic              entry_valid_i,
    output bank_count_t       count_o,
    input  logic              init_valid_i,
    input  bank_addr_t        init_addr_i,
    input  part_state_t       init_state_i,
    output logic              port_req_o,
    input  logic              port_grant_i,
    output part_t             query_part_o,
    output ring_t             query_ring_o,
    output staged_t           query_slot_o,
    input  logic              hazard_i,
    output logic              line_out_o,
    output spm_line_t         line_addr_o,
    output beat_t             line_data_o,
    output flush_t            flush_o,
    output logic              flush_valid_o,
    output logic              busy_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned VecLanes = 8;
  localparam int unsigned PtrWidth = $clog2(BankQueueDepth);

  // ===========================================================================
  // Pass settings
  // ===========================================================================

  // The settings are fixed for a pass and are copied here, so that the flush
  // decision starts from flops of the bank and not from its ports
  logic      [2:0] stage_shift_q;
  logic      [2:0] ring_shift_q;
  ring_t           ring_step_q;
  ring_t           ring_mask_q;
  spm_line_t       area_base_q;
  logic      [5:0] page_next_q;

  always_ff @(posedge clk_i) begin
    stage_shift_q <= stage_shift_i;
    ring_shift_q  <= ring_shift_i;
    ring_step_q   <= ring_t'(1) << stage_shift_i;
    ring_mask_q   <= ring_t'((8'd1 << ring_shift_i) - 8'd1);
    area_base_q   <= area_base_i;
    page_next_q   <= page_base_i + 6'd1;
  end

  // ===========================================================================
  // Entry queue
  // ===========================================================================

  bank_entry_t [BankQueueDepth-1:0] queue_q;
  logic        [      PtrWidth-1:0] head_q;
  logic        [      PtrWidth-1:0] tail_q;
  bank_count_t                      count_q;
  logic        [               1:0] offset_q;
  bank_entry_t                      head;
  bank_entry_t                      next;
  logic                             next_valid;
  logic        [               1:0] pops;

  assign head       = queue_q[head_q];
  assign next       = queue_q[head_q+PtrWidth'(1)];
  assign next_valid = (count_q >= BankCountWidth'(2));
  assign count_o    = count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (entry_valid_i) tail_q <= tail_q + PtrWidth'(1);
      head_q  <= head_q + PtrWidth'(pops);
      count_q <= count_q + BankCountWidth'(entry_valid_i) - BankCountWidth'(pops);
    end
  end

  always_ff @(posedge clk_i) begin
    if (entry_valid_i) queue_q[tail_q] <= entry_i;
  end

  // ===========================================================================
  // Run of one partition
  // ===========================================================================

  // The records at the head that share the first one's partition form a run
  // of up to four lanes. A run that empties the head entry continues into the
  // next entry, so a bank that receives a few records of one partition in
  // every group still places four a cycle.

  part_t                   run_part;
  logic  [            2:0] head_left;
  logic  [            2:0] head_run;
  logic  [            2:0] next_run;
  logic  [            2:0] max_run;
  logic  [            2:0] run_lanes;
  logic  [            2:0] head_lanes;
  logic  [            2:0] head_offset;
  lane_t [WindowLanes-1:0] run_lane;
  logic                    combine;
  logic                    have_run;
  logic                    move;
  logic                    b_accept;

  assign run_part  = head.part[offset_q];
  assign head_left = head.records - 3'(offset_q);
  assign max_run   = (lanes_i == 3'd1) ? 3'd4 : ((lanes_i == 3'd2) ? 3'd2 : 3'd1);

  always_comb begin
    logic stop;
    head_run = '0;
    stop     = 1'b0;
    for (int r = 0; r < GroupRecords; r++) begin
      if (3'(r) >= 3'(offset_q) && 3'(r) < head.records) begin
        if (!stop && head.part[r] == run_part) head_run = head_run + 3'd1;
        else stop = 1'b1;
      end
    end
  end

  assign combine = !head.drain && (head_run == head_left) && next_valid && !next.drain;

  always_comb begin
    logic stop;
    next_run = '0;
    stop     = !combine;
    for (int r = 0; r < GroupRecords; r++) begin
      if (!stop && 3'(r) < next.records && head_run + next_run < max_run &&
          next.part[r] == run_part) begin
        next_run = next_run + 3'd1;
      end else begin
        stop = 1'b1;
      end
    end
  end

  always_comb begin
    unique case (lanes_i)
      3'd1: begin
        head_offset = 3'(offset_q);
        head_lanes  = head_run;
        run_lanes   = head_run + next_run;
      end
      3'd2: begin
        head_offset = {offset_q, 1'b0};
        head_lanes  = {head_run[1:0], 1'b0};
        run_lanes   = {head_run[1:0] + next_run[1:0], 1'b0};
      end
      default: begin
        head_offset = '0;
        head_lanes  = lanes_i;
        run_lanes   = lanes_i;
      end
    endcase
  end

  always_comb begin
    for (int i = 0; i < WindowLanes; i++) begin
      run_lane[i] = '0;
      for (int o = 0; o < LanesPerBeat; o++) begin
        if (head_offset == 3'(o) && i + o < WindowLanes) run_lane[i] = head.lane[i+o];
      end
      for (int o = 1; o < WindowLanes; o++) begin
        if (3'(o) == head_lanes && i >= o) run_lane[i] = next.lane[i-o];
      end
    end
  end

  assign have_run = (count_q != '0);
  assign move     = have_run && b_accept && !kill_i;

  always_comb begin
    pops = 2'd0;
    if (move) begin
      if (head.drain) pops = 2'd1;
      else if (next_run != '0) pops = (next_run == next.records) ? 2'd2 : 2'd1;
      else if (head_run == head_left) pops = 2'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
    end else if (flush_i) begin
      offset_q <= '0;
    end else if (move) begin
      if (head.drain) offset_q <= '0;
      else if (next_run != '0) offset_q <= (next_run == next.records) ? '0 : next_run[1:0];
      else if (head_run == head_left) offset_q <= '0;
      else offset_q <= offset_q + head_run[1:0];
    end
  end

  // ===========================================================================
  // Partition state and buffers
  // ===========================================================================

  part_state_t state_rdata;
  wcb_t        wcb_rdata;
  logic        b_write;
  part_t       b_part_q;
  part_state_t next_state;
  wcb_t        next_wcb;

  opw_ram_1r1w #(
      .Depth(BankDepth),
      .Width($bits(part_state_t))
  ) u_state (
      .clk_i  (clk_i),
      .we_i   (init_valid_i || b_write),
      .waddr_i(init_valid_i ? init_addr_i : b_part_q[MaxPartBits-1:BankBits]),
      .wdata_i(init_valid_i ? init_state_i : next_state),
      .re_i   (move),
      .raddr_i(run_part[MaxPartBits-1:BankBits]),
      .rdata_o(state_rdata)
  );

  opw_ram_1r1w #(
      .Depth(BankDepth),
      .Width($bits(wcb_t))
  ) u_wcb (
      .clk_i  (clk_i),
      .we_i   (b_write),
      .waddr_i(b_part_q[MaxPartBits-1:BankBits]),
      .wdata_i(next_wcb),
      .re_i   (move),
      .raddr_i(run_part[MaxPartBits-1:BankBits]),
      .rdata_o(wcb_rdata)
  );

  // ===========================================================================
  // Append
  // ===========================================================================

  logic                          b_valid_q;
  lane_t       [WindowLanes-1:0] b_data_q;
  lane_t       [WindowLanes-1:0] b_lane;
  logic                          b_skip_q;
  lanes_t                        b_lanes_q;
  logic                          b_drain_q;
  logic                          b_done;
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
  logic                          slots_full;
  logic                          flush;
  logic                          blocked;
  logic                          wants_port;
  spm_line_t                     ring_base;

  assign b_accept = !b_valid_q || b_done;

  // The RAM returns old data when written in the cycle of the read, so the
  // last update is forwarded to a run of the same partition. The match is
  // registered when the run moves in, so that the select does not wait for a
  // partition compare behind the RAM read.
  logic forward_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_hit_q <= 1'b0;
    end else if (flush_i || init_valid_i) begin
      forward_hit_q <= 1'b0;
    end else if (move) begin
      forward_hit_q <= b_write ? (b_part_q == run_part) :
          (forward_valid_q && forward_part_q == run_part);
    end else if (b_write) begin
      forward_hit_q <= 1'b1;
    end
  end

  assign state = forward_hit_q ? forward_state_q : state_rdata;
  assign wcb   = forward_hit_q ? forward_wcb_q : wcb_rdata;

  // A record of five lanes on a buffer holding three fills two lines. The
  // first lane is taken alone, and the other four follow in the next cycle.
  assign split = !b_drain_q && (4'(state.fill) + 4'(b_lanes_q) == 4'(VecLanes));
  assign lanes = b_drain_q ? 4'd0 : (split ? 4'd1 : 4'(b_lanes_q));
  assign total = 4'(state.fill) + lanes;

  always_comb begin
    for (int i = 0; i < WindowLanes; i++) begin
      b_lane[i] = b_data_q[i];
      if (b_skip_q) b_lane[i] = (i + 1 < WindowLanes) ? b_data_q[i+1] : '0;
    end
  end

  // The run is shifted behind the buffered lanes in two steps. Lanes past
  // the run or the buffer hold stale data, which no write uses.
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
  assign line_out = b_drain_q ? (state.fill != 2'd0) : (total >= 4'd4);
  assign staged = state.staged + staged_t'(line_out);
  // The staged count is always below the slot cap, so the next line fills the
  // slots when it reaches either the slot count or the page end. Both follow
  // from the state alone, without forming the cap on the flush path.
  assign slots_full = (staged_t'(state.staged + staged_t'(1)) == (staged_t'(1) << stage_shift_q)) ||
      (6'(page_next_q + state.line[5:0] + 6'(state.staged)) == 6'd0);
  assign flush = b_drain_q ? (staged != '0) : (line_out && slots_full);
  assign ring_base = area_base_q + spm_line_t'(spm_line_t'(b_part_q) << ring_shift_q);

  // A flush moves the partition on to the next burst of its ring
  always_comb begin
    next_state        = state;
    next_state.fill   = b_drain_q ? 2'd0 : total[1:0];
    next_state.staged = flush ? '0 : staged;
    next_state.line   = flush ? state.line + line_t'(staged) : state.line;
    next_state.ring   = flush ? (state.ring + ring_step_q) & ring_mask_q : state.ring;
    for (int i = 0; i < 3; i++) next_wcb[i] = (total >= 4'd4) ? vec[i+4] : vec[i];
  end

  // A run that writes a staging line or queues a flush hands them to the
  // port register, which is free again in the cycle that the port takes it
  logic   port_valid_q;
  logic   port_line_q;
  flush_t port_stage_q;
  logic   port_flush_q;
  logic   port_free;
  logic   own_hazard;

  assign own_hazard = port_valid_q && port_flush_q && port_stage_q.part == b_part_q &&
      port_stage_q.ring == state.ring && state.staged < port_stage_q.lines;

  assign wants_port = line_out || flush;
  assign port_free = !port_valid_q || port_grant_i;
  assign blocked = line_out && (hazard_i || own_hazard);
  assign b_write = b_valid_q && !blocked && !kill_i && (!wants_port || port_free);
  assign b_done = b_write && !split;

  assign query_part_o = b_part_q;
  assign query_ring_o = state.ring;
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
      b_data_q  <= run_lane;
      b_lanes_q <= head.drain ? '0 : run_lanes;
      b_part_q  <= run_part;
      b_drain_q <= head.drain;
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
  // Port register
  // ===========================================================================

  spm_line_t port_addr_q;
  beat_t     port_data_q;
  flush_t    stage;

  always_comb begin
    stage            = '0;
    stage.part       = b_part_q;
    stage.ring       = state.ring;
    stage.slot       = ring_base + spm_line_t'(state.ring);
    stage.lines      = staged;
    stage.mem_line   = state.line;
    stage.last_lanes = b_drain_q ? state.fill : 2'd0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= 1'b0;
    end else if (flush_i) begin
      port_valid_q <= 1'b0;
    end else if (b_write && wants_port) begin
      port_valid_q <= 1'b1;
    end else if (port_grant_i) begin
      port_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_write && wants_port) begin
      port_line_q  <= line_out;
      port_flush_q <= flush;
      port_addr_q  <= ring_base + spm_line_t'(ring_t'(state.ring | ring_t'(state.staged)));
      port_data_q  <= {vec[3], vec[2], vec[1], vec[0]};
      port_stage_q <= stage;
    end
  end

  assign port_req_o    = port_valid_q && !kill_i;
  assign line_out_o    = port_line_q;
  assign line_addr_o   = port_addr_q;
  assign line_data_o   = port_data_q;
  assign flush_o       = port_stage_q;
  assign flush_valid_o = port_flush_q;
  assign busy_o        = (count_q != '0) || b_valid_q || port_valid_q;

`ifndef SYNTHESIS
  settings_fixed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_q |-> stage_shift_q == stage_shift_i && ring_shift_q == ring_shift_i &&
      area_base_q == area_base_i && page_next_q == page_base_i + 6'd1);

  burst_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_q |-> (state.ring & (ring_step_q - ring_t'(1))) == '0 &&
      (state.ring & ~ring_mask_q) == '0 && stage_shift_q <= ring_shift_q);

  // Slot cap of the partition at its current line
  logic [6:0] page_room;
  logic [6:0] cap;

  assign page_room = 7'(PageLines) - 7'(6'(page_base_i + state.line[5:0]));
  assign cap = ((7'd1 << stage_shift_i) < page_room) ? (7'd1 << stage_shift_i) : page_room;

  forward_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      forward_hit_q == (forward_valid_q && forward_part_q == b_part_q));

  flush_at_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_q && !b_drain_q |-> flush == (line_out && 7'(staged) == cap));

  split_only_on_three_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_q && split |-> state.fill == 2'd3 && b_lanes_q == 3'd5);

  staged_below_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_q && !b_drain_q |-> 7'(state.staged) < cap);

  queue_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_valid_i |-> count_q < BankCountWidth'(BankQueueDepth));

  run_in_one_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      move && !head.drain && lanes_i <= 3'd2 |-> run_lanes <= 3'd4 && run_lanes != '0);

  grant_only_on_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) port_grant_i |-> port_req_o);

  no_init_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_valid_i |-> !b_valid_q);
`endif

endmodule
