// =============================================================================
// opw_bsort_out.sv : Sorted group writer and area half tokens
// =============================================================================

module opw_bsort_out
  import opw_pkg::*;
  import opw_bsort_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_sync_ni,
    input  logic                                            flush_next_i,
    input  logic                                            start_next_i,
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
    input  logic                                            store_busy_i,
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

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  logic start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) start_i <= 1'b0;
    else start_i <= start_next_i;
  end

  logic flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flush_i <= 1'b0;
    else flush_i <= flush_next_i;
  end

  localparam int unsigned OutDepth = 5;
  localparam int unsigned CountWidth = $clog2(OutDepth + 1);
  localparam int unsigned LineCountWidth = 16;
  localparam int unsigned RankWidth = 6;
  localparam int unsigned LaneSelWidth = 2;

  typedef logic [RankWidth-1:0] rank_t;
  typedef logic [2:0] lane_in_record_t;
  typedef logic [LineCountWidth-1:0] line_count_t;

  // Each queued line keeps the area half it writes, so that a line of a half
  // still held by merge0 waits at the head of the queue
  typedef struct packed {
    logic     half;
    spm_req_t req;
  } out_entry_t;

  typedef enum logic [1:0] {
    TokenNone,
    TokenLookahead,
    TokenReady
  } token_state_e;

  // ===========================================================================
  // Group and half state
  // ===========================================================================

  logic            [StoreRowWidth:0]                    line_q;
  rank_t           [   Replicas-1:0]                    rank_q;
  lane_in_record_t [   Replicas-1:0]                    part_q;
  lane_in_record_t                                      lanes_q;

  logic                                                 half_q;
  logic            [            5:0]                    half_groups_q;
  logic            [           15:0]                    half_records_q;
  logic                                                 half_run_last_q;
  logic            [           15:0]                    group_offset_q;
  logic            [            1:0]                    held_q;
  logic                                                 free_ptr_q;

  token_state_e                                         token_state_q;
  set_token_t                                           token_q;
  logic                                                 token_half_q;
  line_count_t                                          token_mark_q;
  line_count_t                                          issued_q;
  line_count_t                                          accepted_q;

  logic                                                 read_valid_q;
  logic            [   Replicas-1:0][StoreRowWidth-1:0] read_row_q;
  logic            [   Replicas-1:0][ LaneSelWidth-1:0] read_sel_q;
  logic            [   Replicas-1:0]                    read_lane_valid_q;
  spm_line_t                                            read_line_q;
  logic                                                 rows_free_valid_q;
  logic            [StoreRowWidth:0]                    rows_free_q;

  logic                                                 read_half_q;
  logic                                                 data_valid_q;
  logic            [   Replicas-1:0][ LaneSelWidth-1:0] data_sel_q;
  logic            [   Replicas-1:0]                    data_lane_valid_q;
  spm_line_t                                            data_line_q;
  logic                                                 data_half_q;

  // ===========================================================================
  // Lane sources of the next line
  // ===========================================================================

  // The pass setting is copied into a flop so that the lane positions and the
  // store rows start from registers. It is constant for the whole pass.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lanes_q <= 3'd1;
    else lanes_q <= lanes_per_record_i;
  end

  // Rank and lane of the record in each replica, for the first line of a
  // group and for the line after the current one
  rank_t           [Replicas-1:0]                      first_rank;
  lane_in_record_t [Replicas-1:0]                      first_part;
  rank_t           [Replicas-1:0]                      next_rank;
  lane_in_record_t [Replicas-1:0]                      next_part;
  logic            [Replicas-1:0][SourceLaneWidth-1:0] source_lane;
  logic            [Replicas-1:0]                      lane_valid;
  logic            [Replicas-1:0][  StoreRowWidth-1:0] source_row;

  always_comb begin
    rank_t           rank_at;
    lane_in_record_t part_at;
    rank_at = '0;
    part_at = '0;
    for (int j = 0; j < Replicas; j++) begin
      first_rank[j] = rank_at;
      first_part[j] = part_at;
      if (part_at == lanes_q - 3'd1) begin
        rank_at = rank_at + RankWidth'(1);
        part_at = '0;
      end else begin
        part_at = part_at + 3'd1;
      end
    end

    rank_at = rank_q[Replicas-1];
    part_at = part_q[Replicas-1];
    for (int j = 0; j < Replicas; j++) begin
      if (part_at == lanes_q - 3'd1) begin
        rank_at = rank_at + RankWidth'(1);
        part_at = '0;
      end else begin
        part_at = part_at + 3'd1;
      end
      next_rank[j] = rank_at;
      next_part[j] = part_at;
    end
  end

  always_comb begin
    for (int j = 0; j < Replicas; j++) begin
      source_lane[j] = SourceLaneWidth'(perm_i[rank_q[j][PosWidth-1:0]]) *
          SourceLaneWidth'(lanes_q) + SourceLaneWidth'(part_q[j]);
      lane_valid[j] = (rank_q[j] < rank_t'(group_i.records));
      source_row[j] = group_i.first_row + StoreRowWidth'(source_lane[j] >> LaneSelWidth);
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

  assign out_space = (32'(out_count) + 32'(read_valid_q) + 32'(data_valid_q)) < OutDepth;
  assign last_line = (line_q == group_i.rows - 1'b1);
  assign half_complete = (half_groups_q == 6'(GroupsPerHalf - 1)) || group_i.run_last ||
      group_i.pass_last;
  assign token_free = (token_state_q == TokenNone);

  // The writer works on the head of the group queue, so consecutive groups
  // follow without a gap. Lines of a held half are read ahead and wait in the
  // line queue, so the first write follows the free of the half at once.
  assign marker = group_valid_i && (group_i.records == '0);
  assign group_ready = group_valid_i && !marker && perm_valid_i;

  // A half that completes needs the token register, so its last line waits.
  // Lines also wait while the tie-break rounds read the lane store, because
  // the rounds of the next group are what the writer waits for.
  assign issue = group_ready && out_space && !store_busy_i &&
      !(last_line && half_complete && !token_free);
  assign group_end = issue && last_line;

  // The pass end marker (no records) closes the current half on its own
  // unless a completed half is still looking for it
  assign marker_take = marker && token_free && !held_q[half_q];

  assign group_ready_o = group_end || marker_take || (marker && token_state_q == TokenLookahead);
  assign perm_ready_o = group_end;
  assign half_base = group_base_i + (half_q ? spm_line_t'(group_lines_i) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q          <= '0;
      rank_q          <= '0;
      part_q          <= '0;
      half_q          <= 1'b0;
      half_groups_q   <= '0;
      half_records_q  <= '0;
      half_run_last_q <= 1'b0;
      group_offset_q  <= '0;
      issued_q        <= '0;
    end else if (flush_i || start_i) begin
      line_q          <= '0;
      rank_q          <= first_rank;
      part_q          <= first_part;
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
        rank_q   <= next_rank;
        part_q   <= next_part;
      end

      // Positions of a group start are refreshed while the writer waits, so a
      // new lane count is picked up before the first line of a pass
      if (group_end || (line_q == '0 && !issue)) begin
        line_q <= '0;
        rank_q <= first_rank;
        part_q <= first_part;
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
          group_offset_q  <= group_offset_q + (16'(lanes_q) << 3);
        end
      end
    end
  end

  // ===========================================================================
  // Store read and line data
  // ===========================================================================

  // Store rows and the row release are registered, so the store read follows
  // the issue by one cycle. The release moves with it, because a row freed in
  // the cycle of its read could otherwise be written in that same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q      <= 1'b0;
      read_row_q        <= '0;
      read_sel_q        <= '0;
      read_lane_valid_q <= '0;
      read_line_q       <= '0;
      read_half_q       <= 1'b0;
      rows_free_valid_q <= 1'b0;
      rows_free_q       <= '0;
    end else begin
      read_valid_q      <= issue && !flush_i;
      rows_free_valid_q <= group_end && !flush_i;
      if (group_end) rows_free_q <= group_i.rows;
      if (issue) begin
        for (int j = 0; j < Replicas; j++) begin
          read_sel_q[j] <= source_lane[j][LaneSelWidth-1:0];
        end
        read_row_q        <= source_row;
        read_lane_valid_q <= lane_valid;
        read_line_q       <= half_base + spm_line_t'(group_offset_q) + spm_line_t'(line_q);
        read_half_q       <= half_q;
      end
    end
  end

  assign store_read_o      = read_valid_q;
  assign store_row_o       = read_row_q;
  assign rows_free_valid_o = rows_free_valid_q;
  assign rows_free_o       = rows_free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q      <= 1'b0;
      data_sel_q        <= '0;
      data_lane_valid_q <= '0;
      data_line_q       <= '0;
      data_half_q       <= 1'b0;
    end else begin
      data_valid_q <= read_valid_q && !flush_i;
      if (read_valid_q) begin
        data_sel_q        <= read_sel_q;
        data_lane_valid_q <= read_lane_valid_q;
        data_line_q       <= read_line_q;
        data_half_q       <= read_half_q;
      end
    end
  end

  out_entry_t line_entry;
  out_entry_t out_head;
  logic       out_valid;
  logic       out_open;

  always_comb begin
    line_entry           = '0;
    line_entry.half      = data_half_q;
    line_entry.req.write = 1'b1;
    line_entry.req.line  = data_line_q;
    line_entry.req.job   = job_i;
    for (int j = 0; j < Replicas; j++) begin
      if (data_lane_valid_q[j]) begin
        line_entry.req.wdata[j*LaneWidth+:LaneWidth] =
            store_data_i[j][data_sel_q[j]*LaneWidth+:LaneWidth];
      end
    end
  end

  logic out_in_ready;

  opw_fifo #(
      .T    (out_entry_t),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (line_entry),
      .in_valid_i (data_valid_q),
      .in_ready_o (out_in_ready),
      .out_data_o (out_head),
      .out_valid_o(out_valid),
      .out_ready_i(spm_req_ready_i && out_open),
      .count_o    (out_count)
  );

  // Area gate at the queue head
  assign out_open        = !held_q[out_head.half];
  assign spm_req_o       = out_head.req;
  assign spm_req_valid_o = out_valid && out_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
    end else if (flush_i || start_i) begin
      accepted_q <= '0;
    end else if (spm_req_valid_o && spm_req_ready_i) begin
      accepted_q <= accepted_q + 1'b1;
    end
  end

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

  // A half goes to merge0 only when none of its lines is still queued
  token_after_lines :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      token_send |-> !(out_valid && out_head.half == token_half_q));

  lanes_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) group_ready |-> lanes_q == lanes_per_record_i);

  group_has_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) group_ready |-> group_i.rows != '0);
`endif

endmodule
