// =============================================================================
// opw_part_align.sv : Record groups from the slot lane stream
// =============================================================================

module opw_part_align
  import opw_pkg::*;
  import opw_part_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       flush_i,
    input  logic       enable_i,
    input  lanes_t     lanes_i,
    input  slot_beat_t rec_i,
    input  logic       rec_valid_i,
    output logic       rec_ready_o,
    output group_t     group_o,
    output logic       group_valid_o,
    input  logic       group_ready_i
);

  localparam int unsigned BufLanes = 8;

  lane_t [    BufLanes-1:0] buf_q;
  lane_t [    BufLanes-1:0] buf_d;
  lane_t [    BufLanes-1:0] shifted;
  lane_t [LanesPerBeat-1:0] in_lane;
  logic  [             3:0] count_q;
  logic  [             3:0] count_d;
  logic                     ending_q;
  logic                     ending_d;
  logic                     space_q;
  logic  [             2:0] records;
  logic  [             3:0] used;
  logic  [             3:0] consumed;
  logic  [             3:0] left;
  logic                     last_group;
  logic                     take;
  logic                     accept;

  assign in_lane = rec_i.data;

  // Set boundaries mean nothing to a partition pass
  logic unused_eos;
  assign unused_eos = rec_i.eos;

  // ===========================================================================
  // Group on offer
  // ===========================================================================

  always_comb begin
    unique case (lanes_i)
      3'd1: begin
        records = (count_q >= 4'd4) ? 3'd4 : count_q[2:0];
        used    = 4'(records);
      end
      3'd2: begin
        records = (count_q >= 4'd4) ? 3'd2 : ((count_q >= 4'd2) ? 3'd1 : 3'd0);
        used    = {records, 1'b0};
      end
      default: begin
        records = (count_q >= 4'(lanes_i)) ? 3'd1 : 3'd0;
        used    = (records != 3'd0) ? 4'(lanes_i) : 4'd0;
      end
    endcase
  end

  // Lanes short of a whole record at the end of the pass are dropped
  assign last_group    = ending_q && ((count_q - used) < 4'(lanes_i));
  assign group_valid_o = enable_i && ((records != 3'd0) || ending_q);
  assign take          = group_valid_o && group_ready_i;

  always_comb begin
    for (int i = 0; i < WindowLanes; i++) group_o.lane[i] = buf_q[i];
    group_o.records = records;
    group_o.eop     = last_group;
  end

  // ===========================================================================
  // Lane buffer
  // ===========================================================================

  assign rec_ready_o = space_q && enable_i;
  assign accept      = rec_valid_i && rec_ready_o;
  assign consumed    = take ? used : 4'd0;
  assign left        = (take && last_group) ? 4'd0 : count_q - consumed;

  always_comb begin
    for (int i = 0; i < BufLanes; i++) begin
      shifted[i] = '0;
      for (int u = 0; u <= WindowLanes; u++) begin
        if (consumed == 4'(u) && i + u < BufLanes) shifted[i] = buf_q[i+u];
      end
    end

    for (int i = 0; i < BufLanes; i++) begin
      buf_d[i] = shifted[i];
      for (int l = 0; l < LanesPerBeat; l++) begin
        if (accept && 3'(l) < rec_i.lanes && left + 4'(l) == 4'(i)) buf_d[i] = in_lane[l];
      end
    end

    count_d  = left + (accept ? 4'(rec_i.lanes) : 4'd0);
    ending_d = (ending_q && !(take && last_group)) || (accept && rec_i.eop);
  end

  // Ready is taken from the registered count so that it stays off the group path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      ending_q <= 1'b0;
      space_q  <= 1'b0;
    end else if (flush_i) begin
      count_q  <= '0;
      ending_q <= 1'b0;
      space_q  <= 1'b1;
    end else begin
      count_q  <= count_d;
      ending_q <= ending_d;
      space_q  <= (count_d <= 4'(BufLanes - LanesPerBeat)) && !ending_d;
    end
  end

  always_ff @(posedge clk_i) begin
    buf_q <= buf_d;
  end

`ifndef SYNTHESIS
  count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= 4'(BufLanes));

  lanes_only_with_eop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && rec_i.lanes == 3'd0 |-> rec_i.eop);

  group_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      group_valid_o && !group_ready_i |=> group_valid_o || !enable_i);
`endif

endmodule
