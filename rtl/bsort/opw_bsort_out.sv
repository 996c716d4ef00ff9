// =============================================================================
// opw_bsort_out.sv : Sorted group writer and area half tokens
// =============================================================================

module opw_bsort_out
  import opw_pkg::*;
  import opw_bsort_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            flush_i,
    input  logic                                            start_i,
    // pass settings
    input  logic       [            2:0]                    lanes_per_record_i,
    input  spm_line_t                                       group_base_i,
    input  logic       [           15:0]                    group_lines_i,
    input  job_id_t                                         job_i,
    // sorted groups
    input  group_t                                          group_i,
    input  logic                                            group_valid_i,
    output logic                                            group_ready_o,
    input  perm_t                                           perm_i,
    input  logic                                            perm_valid_i,
    output logic                                            perm_ready_o,
    // lane store reads, all replicas together
    output logic                                            store_read_o,
    output logic       [   Replicas-1:0][StoreRowWidth-1:0] store_row_o,
    input  beat_t      [   Replicas-1:0]                    store_data_i,
    output logic                                            rows_free_valid_o,
    output logic       [StoreRowWidth:0]                    rows_free_o,
    // scratchpad and merge0
    output spm_req_t                                        spm_req_o,
    output logic                                            spm_req_valid_o,
    input  logic                                            spm_req_ready_i,
    output set_token_t                                      half_o,
    output logic                                            half_valid_o,
    input  logic                                            half_ready_i,
    input  logic                                            half_free_i,
    output logic                                            halves_free_o,
    output logic                                            pass_done_o
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned CountWidth = $clog2(OutDepth + 1);
  localparam int unsigned LineCountWidth = 16;
  localparam int unsigned RankWidth = 6;
  localparam int unsigned LaneSelWidth = 2;

  typedef logic [RankWidth-1:0] rank_t;
  typedef logic [2:0] lane_in_record_t;
  typedef logic [LineCountWidth-1:0] line_count_t;

  typedef enum logic [1:0] {
    TokenNone,
    TokenLookahead,
    TokenReady
  } token_state_e;

  // ===========================================================================
  // Group and half state
  // ===========================================================================

  logic            [StoreRowWidth:0]                      line_q;
  rank_t                                                  rank_q;
  lane_in_record_t                                        lane_q;

  logic                                                   half_q;
  logic            [            5:0]                      half_groups_q;
  logic            [           15:0]                      half_records_q;
  logic                                                   half_run_last_q;
  logic            [           15:0]                      group_offset_q;
  logic            [            1:0]                      held_q;
  logic                                                   free_ptr_q;

  token_state_e                                           token_state_q;
  set_token_t                                             token_q;
  logic                                                   token_half_q;
  line_count_t                                            token_mark_q;
  line_count_t                                            issued_q;
  line_count_t                                            accepted_q;

  logic                                                   data_valid_q;
  logic            [   Replicas-1:0][   LaneSelWidth-1:0] data_sel_q;
  logic            [   Replicas-1:0]                      data_lane_valid_q;
  spm_line_t                                              data_line_q;

  // ===========================================================================
  // Lane sources of the next line
  // ===========================================================================

  rank_t           [     Replicas:0]                      lane_rank;
  lane_in_record_t [     Replicas:0]                      lane_part;
  logic            [   Replicas-1:0][SourceLaneWidth-1:0] source_lane;
  logic            [   Replicas-1:0]                      lane_valid;

  always_comb begin
    rank_t           rank_at;
    lane_in_record_t part_at;
    rank_at      = rank_q;
    part_at      = lane_q;
    lane_rank[0] = rank_at;
    lane_part[0] = part_at;
    for (int j = 0; j < Replicas; j++) begin
      if (part_at == lanes_per_record_i - 3'd1) begin
        rank_at = rank_at + RankWidth'(1);
        part_at = '0;
      end else begin
        part_at = part_at + 3'd1;
      end
      lane_rank[j+1] = rank_at;
      lane_part[j+1] = part_at;
    end
  end

  always_comb begin
    for (int j = 0; j < Replicas; j++) begin
      source_lane[j] = SourceLaneWidth'(perm_i[lane_rank[j][PosWidth-1:0]]) *
          SourceLaneWidth'(lanes_per_record_i) + SourceLaneWidth'(lane_part[j]);
      lane_valid[j] = (lane_rank[j] < rank_t'(group_i.records));
      store_row_o[j] = group_i.first_row + StoreRowWidth'(source_lane[j] >> LaneSelWidth);
    end
  end

  // ===========================================================================
  // Line issue
  // ===========================================================================

  logic      [CountWidth-1:0] out_count;
  logic                       out_space;
  logic                       last_line;
  logic                       half_complete;
  logic                       issue;
  logic                       group_end;
  logic                       group_ready;
  logic                       marker;
  logic                       marker_take;
  logic                       token_free;
  spm_line_t                  half_base;

  assign out_space = (32'(out_count) + 32'(data_valid_q)) < OutDepth;
  assign last_line = (line_q == group_i.rows - 1'b1);
  assign half_complete = (half_groups_q == 6'(GroupsPerHalf - 1)) || group_i.run_last ||
      group_i.pass_last;
  assign token_free = (token_state_q == TokenNone);

  // The writer works on the head of the group queue, so consecutive groups
  // follow without a gap. The half is checked before the first line only.
  assign marker = group_valid_i && (group_i.records == '0);
  assign group_ready   = group_valid_i && !marker && perm_valid_i &&
      ((line_q != '0) || !held_q[half_q]);

  // A half that completes needs the token register, so its last line waits
  assign issue = group_ready && out_space && !(last_line && half_complete && !token_free);
  assign group_end = issue && last_line;

  // The pass end marker (no records) closes the current half on its own
  // unless a completed half is still looking for it
  assign marker_take = marker && token_free && !held_q[half_q];

  assign group_ready_o = group_end || marker_take || (marker && token_state_q == TokenLookahead);
  assign perm_ready_o = group_end;
  assign store_read_o = issue;
  assign half_base = group_base_i + (half_q ? spm_line_t'(group_lines_i) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q          <= '0;
      rank_q          <= '0;
      lane_q          <= '0;
      half_q          <= 1'b0;
      half_groups_q   <= '0;
      half_records_q  <= '0;
      half_run_last_q <= 1'b0;
      group_offset_q  <= '0;
      issued_q        <= '0;
    end else if (flush_i || start_i) begin
      line_q          <= '0;
      rank_q          <= '0;
      lane_q          <= '0;
      half_q          <= 1'b0;
      half_groups_q   <= '0;
      half_records_q  <= '0;
      half_run_last_q <= 1'b0;
      group_offset_q  <= '0;
      issued_q        <= '0;
    end else begin
      if (issue) begin
        issued_q <= issued_q + 1'b1;
        line_q   <= line_q + 1'b1;
        rank_q   <= lane_rank[Replicas];
        lane_q   <= lane_part[Replicas];
      end

      if (group_end) begin
        line_q <= '0;
        rank_q <= '0;
        lane_q <= '0;
      end

      if (group_end || marker_take) begin
        if (half_complete || marker_take) begin
          half_q          <= !half_q;
          half_groups_q   <= '0;
          half_records_q  <= '0;
          half_run_last_q <= 1'b0;
          group_offset_q  <= '0;
        end else begin
          half_groups_q   <= half_groups_q + 1'b1;
          half_records_q  <= half_records_q + 16'(group_i.records);
          half_run_last_q <= half_run_last_q || group_i.run_last;
          group_offset_q  <= group_offset_q + (16'(lanes_per_record_i) << 3);
        end
      end
    end
  end

  // ===========================================================================
  // Line data
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q      <= 1'b0;
      data_sel_q        <= '0;
      data_lane_valid_q <= '0;
      data_line_q       <= '0;
    end else begin
      data_valid_q <= issue && !flush_i;
      if (issue) begin
        for (int j = 0; j < Replicas; j++) begin
          data_sel_q[j] <= source_lane[j][LaneSelWidth-1:0];
        end
        data_lane_valid_q <= lane_valid;
        data_line_q       <= half_base + spm_line_t'(group_offset_q) + spm_line_t'(line_q);
      end
    end
  end

  spm_req_t line_req;

  always_comb begin
    line_req       = '0;
    line_req.write = 1'b1;
    line_req.line  = data_line_q;
    line_req.job   = job_i;
    for (int j = 0; j < Replicas; j++) begin
      if (data_lane_valid_q[j]) begin
        line_req.wdata[j*LaneWidth+:LaneWidth] =
            store_data_i[j][data_sel_q[j]*LaneWidth+:LaneWidth];
      end
    end
  end

  logic out_in_ready;

  opw_fifo #(
      .T    (spm_req_t),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (line_req),
      .in_valid_i (data_valid_q),
      .in_ready_o (out_in_ready),
      .out_data_o (spm_req_o),
      .out_valid_o(spm_req_valid_o),
      .out_ready_i(spm_req_ready_i),
      .count_o    (out_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
    end else if (flush_i || start_i) begin
      accepted_q <= '0;
    end else if (spm_req_valid_o && spm_req_ready_i) begin
      accepted_q <= accepted_q + 1'b1;
    end
  end

  assign rows_free_valid_o = group_end;
  assign rows_free_o       = group_i.rows;

  // ===========================================================================
  // Half tokens
  // ===========================================================================

  // A completed half that is not the pass end waits for the next group: when
  // that is the pass end marker, the marker joins this token
  logic        token_written;
  logic        token_send;
  line_count_t token_gap;

  assign token_gap     = accepted_q - token_mark_q;
  assign token_written = !token_gap[LineCountWidth-1];
  assign half_valid_o  = (token_state_q == TokenReady) && token_written;
  assign half_o        = token_q;
  assign token_send    = half_valid_o && half_ready_i;
  assign pass_done_o   = token_send && token_q.pass_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_state_q <= TokenNone;
      token_q       <= '0;
      token_half_q  <= 1'b0;
      token_mark_q  <= '0;
    end else if (flush_i || start_i) begin
      token_state_q <= TokenNone;
    end else begin
      if (group_end && half_complete) begin
        token_state_q     <= group_i.pass_last ? TokenReady : TokenLookahead;
        token_q.records   <= half_records_q + 16'(group_i.records);
        token_q.run_last  <= half_run_last_q || group_i.run_last;
        token_q.pass_last <= group_i.pass_last;
        token_half_q      <= half_q;
        token_mark_q      <= issued_q + 1'b1;
      end else if (marker_take) begin
        token_state_q     <= TokenReady;
        token_q.records   <= half_records_q;
        token_q.run_last  <= 1'b1;
        token_q.pass_last <= 1'b1;
        token_half_q      <= half_q;
        token_mark_q      <= issued_q;
      end else if (token_state_q == TokenLookahead && group_valid_i) begin
        token_state_q <= TokenReady;
        if (marker) begin
          token_q.run_last  <= 1'b1;
          token_q.pass_last <= 1'b1;
        end
      end else if (token_send) begin
        token_state_q <= TokenNone;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q     <= '0;
      free_ptr_q <= 1'b0;
    end else if (flush_i || start_i) begin
      held_q     <= '0;
      free_ptr_q <= 1'b0;
    end else begin
      if (token_send) held_q[token_half_q] <= 1'b1;
      if (half_free_i) begin
        held_q[free_ptr_q] <= 1'b0;
        free_ptr_q         <= !free_ptr_q;
      end
    end
  end

  assign halves_free_o = (held_q == '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_valid_q |-> out_in_ready);

  // A free in the cycle of a kill is dropped with the rest of the pass
  free_only_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      half_free_i |-> held_q[free_ptr_q]);

  token_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      half_valid_o && !half_ready_i && !flush_i |=> half_valid_o && $stable(
      half_o
  ));

  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spm_req_valid_o && !spm_req_ready_i && !flush_i |=> spm_req_valid_o && $stable(
      spm_req_o
  ));

  half_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !group_lines_i[15]);

  group_has_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) group_ready |-> group_i.rows != '0);
`endif

endmodule
