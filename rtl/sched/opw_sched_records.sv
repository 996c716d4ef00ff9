// =============================================================================
// opw_sched_records.sv : Record scan lanes into dense record beats
// =============================================================================

module opw_sched_records
  import opw_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_sync_ni,
    // Lanes carry no nulls or row numbers of their own
    /* verilator lint_off UNUSEDSIGNAL */
    input  col_beat_t  col_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       col_valid_i,
    output logic       col_ready_o,
    output slot_beat_t rec_o,
    output logic       rec_valid_o,
    input  logic       rec_ready_i,
    input  job_mask_t  job_kill_next_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  job_mask_t job_kill_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) job_kill_i <= '0;
    else job_kill_i <= job_kill_next_i;
  end

  localparam int unsigned LaneWidth = LaneBytes * 8;
  localparam int unsigned HeldLanes = 2 * LanesPerBeat - 1;

  typedef logic [LaneWidth-1:0] lane_t;

  // ===========================================================================
  // Lane buffer
  // ===========================================================================

  // A record scan delivers its lanes as 16-byte values of column 0. Lanes
  // left over from a partial beat wait for the next one, so that only the
  // last beat of the pass is partial.
  lane_t   [HeldLanes-1:0] held_q;
  logic    [          2:0] count_q;
  logic                    tail_q;  // the scan ended with lanes still held
  job_id_t                 job_q;
  logic                    ready_q;
  logic                    kill;

  lane_t   [HeldLanes-1:0] merged;
  logic    [          3:0] merged_count;
  logic    [          2:0] in_count;
  logic                    take;

  assign kill = job_kill_i[job_q];
  assign in_count = (col_i.count > 7'(LanesPerBeat)) ? 3'(LanesPerBeat) : col_i.count[2:0];

  always_comb begin
    merged = held_q;
    for (int i = 0; i < LanesPerBeat; i++) begin
      if (3'(i) < in_count) merged[4'(count_q)+4'(i)] = col_i.data[i*LaneWidth+:LaneWidth];
    end
    merged_count = 4'(count_q) + 4'(in_count);
  end

  // A beat is taken only with room in the output queue, so the consumer's
  // ready reaches no port of this unit
  slot_beat_t out_data;
  logic       out_push;
  logic       out_space;
  logic       tail_emit;

  assign col_ready_o = ready_q && !tail_q && out_space;
  assign take = col_valid_i && col_ready_o && !job_kill_i[col_i.job];
  assign tail_emit = !kill && tail_q && out_space;
  assign out_push = tail_emit || (take && (merged_count >= 4'(LanesPerBeat) || col_i.scan_last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      count_q <= '0;
      tail_q  <= 1'b0;
      job_q   <= '0;
    end else begin
      ready_q <= 1'b1;
      if (kill) begin
        count_q <= '0;
        tail_q  <= 1'b0;
      end else if (tail_emit) begin
        count_q <= '0;
        tail_q  <= 1'b0;
      end else if (take) begin
        job_q <= col_i.job;
        if (merged_count >= 4'(LanesPerBeat)) begin
          count_q <= 3'(merged_count - 4'(LanesPerBeat));
          tail_q  <= col_i.scan_last && (merged_count != 4'(LanesPerBeat));
        end else begin
          count_q <= col_i.scan_last ? '0 : 3'(merged_count);
        end
      end
    end
  end

  // Output beat and the lanes kept back
  always_comb begin
    out_data = '0;
    if (tail_emit) begin
      out_data.data  = beat_t'(held_q[LanesPerBeat-1:0]);
      out_data.lanes = count_q;
      out_data.eop   = 1'b1;
    end else begin
      out_data.data  = beat_t'(merged[LanesPerBeat-1:0]);
      out_data.lanes = (merged_count >= 4'(LanesPerBeat)) ? 3'(LanesPerBeat) : 3'(merged_count);
      out_data.eop   = col_i.scan_last && (merged_count <= 4'(LanesPerBeat));
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      for (int i = 0; i < HeldLanes; i++) begin
        held_q[i] <= (merged_count >= 4'(LanesPerBeat)) ?
            ((i + LanesPerBeat < HeldLanes) ? merged[i+LanesPerBeat] : '0) : merged[i];
      end
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  opw_fifo #(
      .T    (slot_beat_t),
      .Depth(2)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (kill),
      .in_data_i  (out_data),
      .in_valid_i (out_push),
      .in_ready_o (out_space),
      .out_data_o (rec_o),
      .out_valid_o(rec_valid_o),
      .out_ready_i(rec_ready_i),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  record_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_o && !rec_ready_i && !kill |=> rec_valid_o && $stable(
      rec_o
  ));

  lanes_in_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      col_valid_i && !job_kill_i[col_i.job] |-> col_i.count <= 7'(LanesPerBeat));

  partial_only_at_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_o && rec_o.lanes != 3'(LanesPerBeat) |-> rec_o.eop);
`endif

endmodule
