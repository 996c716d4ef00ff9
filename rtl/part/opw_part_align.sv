// =============================================================================
// opw_part_align.sv : Record groups from the slot lane stream
// =============================================================================

module opw_part_align
  import opw_pkg::*;
  import opw_part_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_sync_ni,
    input  logic             flush_i,
    input  logic             enable_i,
    input  lanes_t           lanes_i,
    input  logic       [2:0] max_records_i,
    input  slot_beat_t       rec_i,
    input  logic             rec_valid_i,
    output logic             rec_ready_o,
    output group_t           group_o,
    output logic             group_valid_o,
    input  logic             group_ready_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  // The normalizer and the filter send full beats until the last one, so
  // records are cut from two whole beats with one lane offset. Only the
  // older beat is ever partly used.

  lane_t [  LanesPerBeat-1:0] older_q;
  lane_t [  LanesPerBeat-1:0] newer_q;
  lane_t [  LanesPerBeat-1:0] in_lane;
  lane_t [2*LanesPerBeat-1:0] both;
  logic  [               2:0] older_lanes_q;
  logic  [               2:0] newer_lanes_q;
  logic  [               1:0] offset_q;
  logic                       ending_q;
  logic                       alive_q;
  logic  [               3:0] avail;
  logic  [               2:0] records;
  logic  [               3:0] used;
  logic  [               3:0] position;
  logic                       last_group;
  logic                       take;
  logic                       accept;
  logic                       older_gone;
  logic                       newer_gone;
  logic  [               2:0] older_left;
  logic  [               2:0] newer_left;

  assign in_lane = rec_i.data;
  assign both    = {newer_q, older_q};

  // Set boundaries mean nothing to a partition pass
  logic unused_eos;
  assign unused_eos = rec_i.eos;

  // ===========================================================================
  // Group on offer
  // ===========================================================================

  assign avail = 4'(older_lanes_q) + 4'(newer_lanes_q) - 4'(offset_q);

  always_comb begin
    unique case (lanes_i)
      3'd1: begin
        records = (avail >= 4'd4) ? 3'd4 : avail[2:0];
        used    = 4'(records);
      end
      3'd2: begin
        records = (avail >= 4'd4) ? 3'd2 : ((avail >= 4'd2) ? 3'd1 : 3'd0);
        used    = {records, 1'b0};
      end
      default: begin
        records = (avail >= 4'(lanes_i)) ? 3'd1 : 3'd0;
        used    = (records != 3'd0) ? 4'(lanes_i) : 4'd0;
      end
    endcase

    if (records > max_records_i) begin
      records = max_records_i;
      used    = (lanes_i == 3'd1) ? 4'(records) : {records, 1'b0};
    end
  end

  // Lanes short of a whole record at the end of the pass are dropped
  assign last_group    = ending_q && ((avail - used) < 4'(lanes_i));
  assign group_valid_o = enable_i && ((records != 3'd0) || ending_q);
  assign take          = group_valid_o && group_ready_i;

  always_comb begin
    for (int i = 0; i < WindowLanes; i++) begin
      group_o.lane[i] = '0;
      for (int o = 0; o < LanesPerBeat; o++) begin
        if (offset_q == 2'(o)) group_o.lane[i] = both[i+o];
      end
    end
    group_o.records = records;
    group_o.eop     = last_group;
  end

  // ===========================================================================
  // Beats
  // ===========================================================================

  // Position after this cycle's group, counted from lane 0 of the older beat
  assign position    = 4'(offset_q) + (take ? used : 4'd0);
  assign older_gone  = (take && last_group) || (position >= 4'(older_lanes_q));
  assign newer_gone  = (take && last_group) || (position >= 4'(older_lanes_q) + 4'(newer_lanes_q));
  assign older_left  = older_gone ? (newer_gone ? 3'd0 : newer_lanes_q) : older_lanes_q;
  assign newer_left  = older_gone ? 3'd0 : newer_lanes_q;

  // A beat is taken into whichever beat register is free after this group
  assign rec_ready_o = enable_i && alive_q && !ending_q && (newer_left == 3'd0);
  assign accept      = rec_valid_i && rec_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q       <= 1'b0;
      older_lanes_q <= '0;
      newer_lanes_q <= '0;
      offset_q      <= '0;
      ending_q      <= 1'b0;
    end else if (flush_i) begin
      alive_q       <= 1'b1;
      older_lanes_q <= '0;
      newer_lanes_q <= '0;
      offset_q      <= '0;
      ending_q      <= 1'b0;
    end else begin
      alive_q       <= 1'b1;
      older_lanes_q <= older_left;
      newer_lanes_q <= newer_left;
      if (newer_gone) offset_q <= '0;
      else if (older_gone) offset_q <= 2'(position - 4'(older_lanes_q));
      else offset_q <= position[1:0];
      if (accept) begin
        if (older_left == 3'd0) older_lanes_q <= rec_i.lanes;
        else newer_lanes_q <= rec_i.lanes;
      end
      if (take && last_group) ending_q <= 1'b0;
      else if (accept && rec_i.eop) ending_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (older_gone) older_q <= newer_q;
    if (accept && older_left == 3'd0) older_q <= in_lane;
    if (accept && older_left != 3'd0) newer_q <= in_lane;
  end

`ifndef SYNTHESIS
  full_beats_until_eop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && rec_i.lanes != 3'(LanesPerBeat) |-> rec_i.eop);

  offset_inside_older_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      older_lanes_q != 3'd0 |-> 3'(offset_q) < older_lanes_q);

  group_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_valid_o && !group_ready_i |=> group_valid_o || !enable_i);
`endif

endmodule
