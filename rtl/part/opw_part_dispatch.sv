// =============================================================================
// opw_part_dispatch.sv : Scatter record groups split over the banks
// =============================================================================

module opw_part_dispatch
  import opw_pkg::*;
  import opw_part_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_sync_ni,
    input  logic                           flush_i,
    input  logic                           kill_i,
    input  lanes_t                         lanes_i,
    input  logic        [             3:0] bits_i,
    input  logic                           run_i,
    input  group_part_t                    group_part_i,
    input  logic                           group_valid_i,
    output logic                           part_pop_o,
    output logic                           group_done_o,
    output logic                           lane_read_o,
    input  lane_t       [ WindowLanes-1:0] lane_i,
    output logic                           input_done_o,
    input  logic                           drain_i,
    output logic                           drain_done_o,
    output logic        [            63:0] records_o,
    output bank_entry_t [ScatterBanks-1:0] entry_o,
    output logic        [ScatterBanks-1:0] entry_valid_o,
    input  bank_count_t [ScatterBanks-1:0] bank_count_i,
    input  logic        [ScatterBanks-1:0] bank_busy_i,
    output logic                           busy_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned RecordsWidth = 48;

  typedef logic [BankBits-1:0] bank_t;

  part_t last_part;
  assign last_part = part_t'((11'd1 << bits_i) - 11'd1);

  // ===========================================================================
  // Group pick
  // ===========================================================================

  // The partitions of the next group or the next partition to drain wait in
  // a register. The group lanes are read from the group RAM when the group
  // is sent, and split over the banks in the next cycle.

  logic                     d_valid_q;
  part_t [GroupRecords-1:0] d_part_q;
  logic  [             2:0] d_records_q;
  logic                     d_eop_q;
  logic                     d_drain_q;
  logic                     d_last_q;
  logic  [ScatterBanks-1:0] d_need;
  logic  [ScatterBanks-1:0] room;
  logic                     d_skip;
  logic                     d_free;
  logic                     send;
  logic                     part_take;
  logic                     drain_take;
  logic                     drain_q;
  logic                     draining_q;
  part_t                    drain_part_q;
  logic                     eop_seen_q;
  logic                     e_valid_q;
  logic  [ScatterBanks-1:0] e_need_q;
  part_t [GroupRecords-1:0] e_part_q;
  logic  [             2:0] e_records_q;
  logic                     e_drain_q;
  logic  [RecordsWidth-1:0] records_q;

  always_comb begin
    d_need = '0;
    for (int r = 0; r < GroupRecords; r++) begin
      if (3'(r) < d_records_q) d_need[d_part_q[r][BankBits-1:0]] = 1'b1;
    end
    if (d_drain_q) begin
      d_need = '0;
      d_need[d_part_q[0][BankBits-1:0]] = 1'b1;
    end
  end

  // An entry still on its way to a bank counts against the bank's queue
  always_comb begin
    for (int b = 0; b < ScatterBanks; b++) begin
      room[b] = (32'(bank_count_i[b]) + 32'(e_valid_q && e_need_q[b]) < BankQueueDepth);
    end
  end

  assign send       = d_valid_q && (d_records_q != '0 || d_drain_q) && ((d_need & ~room) == '0) &&
      !kill_i;
  assign d_skip = d_valid_q && (d_records_q == '0) && !d_drain_q && !kill_i;
  assign d_free = !d_valid_q || send || d_skip;
  assign part_take = d_free && !drain_q && run_i && group_valid_i && !kill_i;
  assign drain_take = d_free && drain_q && !kill_i;

  assign part_pop_o = part_take;
  assign lane_read_o = send && !d_drain_q;
  assign group_done_o = (send && !d_drain_q) || d_skip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q      <= 1'b0;
      draining_q   <= 1'b0;
      drain_part_q <= '0;
      eop_seen_q   <= 1'b0;
      d_valid_q    <= 1'b0;
      d_part_q     <= '0;
      d_records_q  <= '0;
      d_eop_q      <= 1'b0;
      d_drain_q    <= 1'b0;
      d_last_q     <= 1'b0;
      e_valid_q    <= 1'b0;
      records_q    <= '0;
    end else if (flush_i) begin
      drain_q    <= 1'b0;
      draining_q <= 1'b0;
      eop_seen_q <= 1'b0;
      d_valid_q  <= 1'b0;
      e_valid_q  <= 1'b0;
      records_q  <= '0;
    end else begin
      if (group_done_o && d_eop_q) eop_seen_q <= 1'b1;
      if (drain_i) begin
        drain_q      <= 1'b1;
        draining_q   <= 1'b1;
        drain_part_q <= '0;
      end else if (drain_take) begin
        drain_part_q <= drain_part_q + part_t'(1);
        if (drain_part_q == last_part) drain_q <= 1'b0;
      end

      if (part_take || drain_take) d_valid_q <= 1'b1;
      else if (send || d_skip) d_valid_q <= 1'b0;

      if (part_take) begin
        d_part_q    <= group_part_i.part;
        d_records_q <= group_part_i.records;
        d_eop_q     <= group_part_i.eop;
        d_drain_q   <= 1'b0;
        d_last_q    <= 1'b0;
      end else if (drain_take) begin
        d_part_q    <= '0;
        d_part_q[0] <= drain_part_q;
        d_records_q <= '0;
        d_eop_q     <= 1'b0;
        d_drain_q   <= 1'b1;
        d_last_q    <= (drain_part_q == last_part);
      end

      e_valid_q <= send;
      if (send && !d_drain_q) records_q <= records_q + RecordsWidth'(d_records_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      e_need_q    <= d_need;
      e_part_q    <= d_part_q;
      e_records_q <= d_records_q;
      e_drain_q   <= d_drain_q;
    end
  end

  // The last drained partition is passed once every bank has finished
  logic unused_last;
  assign unused_last = d_last_q;

  // ===========================================================================
  // Bank entries
  // ===========================================================================

  // Records of one bank keep their input order. A group holds four records
  // of one lane, two of two lanes or one wider record.
  always_comb begin
    for (int b = 0; b < ScatterBanks; b++) begin
      logic [2:0] count;
      count              = '0;
      entry_o[b]         = '0;
      entry_o[b].drain   = e_drain_q;
      entry_o[b].part[0] = e_part_q[0];
      if (lanes_i >= 3'd3) entry_o[b].lane = lane_i;
      for (int r = 0; r < GroupRecords; r++) begin
        if (3'(r) < e_records_q && e_part_q[r][BankBits-1:0] == bank_t'(b)) begin
          entry_o[b].part[count[1:0]] = e_part_q[r];
          if (lanes_i == 3'd1) begin
            entry_o[b].lane[count[1:0]] = lane_i[r];
          end else if (lanes_i == 3'd2 && r < 2 && count < 3'd2) begin
            entry_o[b].lane[2*count[0]]   = lane_i[2*r];
            entry_o[b].lane[2*count[0]+1] = lane_i[2*r+1];
          end
          count = count + 3'd1;
        end
      end
      entry_o[b].records = e_drain_q ? 3'd0 : count;
      entry_valid_o[b]   = e_valid_q && e_need_q[b];
    end
  end

  // ===========================================================================
  // Pass state
  // ===========================================================================

  logic banks_idle;
  assign banks_idle   = (bank_busy_i == '0);
  assign input_done_o = eop_seen_q && !d_valid_q && !e_valid_q && banks_idle;
  assign drain_done_o = draining_q && !drain_q && !d_valid_q && !e_valid_q && banks_idle;
  assign records_o    = 64'(records_q);
  assign busy_o       = d_valid_q || e_valid_q || drain_q || !banks_idle;

`ifndef SYNTHESIS
  group_fits_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      part_take |-> group_part_i.records <= 3'(GroupRecords));

  wide_records_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      part_take && lanes_i >= 3'd3 |-> group_part_i.records <= 3'd1);

  two_lane_pairs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      part_take && lanes_i == 3'd2 |-> group_part_i.records <= 3'd2);
`endif

endmodule
