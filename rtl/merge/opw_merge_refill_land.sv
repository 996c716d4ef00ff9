// =============================================================================
// opw_merge_refill_land.sv : Refill bursts in flight and staged keys
// =============================================================================

module opw_merge_refill_land
  import opw_pkg::*;
  import opw_merge_pkg::*;
#(
    // Every unit module takes the configuration, whether or not it reads a field
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t    Cfg           = OpwDefaultCfg,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned Chunks        = 128,
    parameter int unsigned InflightDepth = 64,
    parameter int unsigned BeatDepth     = 4,
    localparam int unsigned ChunkWidth = $clog2(Chunks)
) (
    input  logic                                clk_i,
    input  logic                                rst_sync_ni,
    input  logic                                flush_next_i,
    input  job_id_t                             job_i,
    input  spm_line_t                           pool_base_i,
    input  slot_lanes_t                         slot_lanes_i,
    // issued burst
    input  logic                                issue_i,
    input  leaf_t                               issue_leaf_i,
    input  logic         [ChunkWidth-1:0]       issue_chunk_i,
    input  logic         [           4:0]       issue_beats_i,
    input  logic                                issue_first_i,
    input  logic         [           1:0]       issue_first_lane_i,
    output logic                                inflight_room_o,
    output logic                                inflight_valid_o,
    // opw_rd bulk responses
    input  rd_bulk_rsp_t                        refill_rsp_i,
    input  logic                                refill_rsp_valid_i,
    output logic                                refill_rsp_ready_o,
    // pool writes
    output spm_req_t                            spm_req_o,
    output logic                                spm_req_valid_o,
    input  logic                                spm_req_ready_i,
    output logic                                land_o,
    output logic         [ChunkWidth-1:0]       land_chunk_o,
    // staged keys and the favored leaf
    input  logic         [      Leaves-1:0]     wants_i,
    input  logic         [      Leaves-1:0]     key_clear_i,
    output logic                                favored_load_o,
    output leaf_t                               favored_next_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  logic flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flush_i <= 1'b0;
    else flush_i <= flush_next_i;
  end

  typedef logic [ChunkWidth-1:0] chunk_t;

  typedef struct packed {
    leaf_t      leaf;
    chunk_t     chunk;
    logic [4:0] beats;
    logic       run_first;
    logic [1:0] first_lane;
  } inflight_t;

  // ===========================================================================
  // State
  // ===========================================================================

  logic      [Leaves-1:0][2:0]               rsp_phase_q;
  code_t     [Leaves-1:0]                    last_key_q;

  inflight_t                                 inflight_in;
  inflight_t                                 inflight_head;
  logic                                      inflight_valid;
  logic                                      inflight_ready;
  logic                                      inflight_pop;
  logic      [$clog2(InflightDepth+1)-1:0]   inflight_count;
  logic      [                        3:0]   beat_q;

  logic                                      rsp_ours;
  logic                                      rsp_write;
  logic                                      rsp_last_beat;

  // ===========================================================================
  // Requests in flight and responses
  // ===========================================================================

  always_comb begin
    inflight_in            = '0;
    inflight_in.leaf       = issue_leaf_i;
    inflight_in.chunk      = issue_chunk_i;
    inflight_in.beats      = issue_beats_i;
    inflight_in.run_first  = issue_first_i;
    inflight_in.first_lane = issue_first_lane_i;
  end

  opw_fifo #(
      .T    (inflight_t),
      .Depth(InflightDepth)
  ) u_inflight (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (inflight_in),
      .in_valid_i (issue_i),
      .in_ready_o (inflight_ready),
      .out_data_o (inflight_head),
      .out_valid_o(inflight_valid),
      .out_ready_i(inflight_pop),
      .count_o    (inflight_count)
  );

  assign inflight_room_o  = inflight_ready && (32'(inflight_count) < InflightDepth - 1);
  assign inflight_valid_o = inflight_valid;

  // Data of another job is left over from a killed pass and is dropped. Beats
  // wait in a short buffer, so a stalled pool write does not stall opw_rd.
  beat_t beat_head;
  logic  beat_valid;
  logic  beat_ready;

  assign rsp_ours = inflight_valid && (refill_rsp_i.job == job_i) && !flush_i;

  // The inflight list bounds the beats, so the buffer count is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  opw_fifo #(
      .T    (beat_t),
      .Depth(BeatDepth)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (refill_rsp_i.data),
      .in_valid_i (refill_rsp_valid_i && rsp_ours),
      .in_ready_o (beat_ready),
      .out_data_o (beat_head),
      .out_valid_o(beat_valid),
      .out_ready_i(spm_req_ready_i),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign rsp_write          = beat_valid;
  assign rsp_last_beat      = (5'(beat_q) == inflight_head.beats - 5'd1);
  assign inflight_pop       = rsp_write && spm_req_ready_i && rsp_last_beat;

  assign refill_rsp_ready_o = rsp_ours ? beat_ready : 1'b1;
  assign spm_req_valid_o    = rsp_write;

  assign land_o             = !flush_i && inflight_pop;
  assign land_chunk_o       = inflight_head.chunk;

  always_comb begin
    spm_req_o       = '0;
    spm_req_o.write = 1'b1;
    spm_req_o.line  = pool_base_i + spm_line_t'({inflight_head.chunk, beat_q});
    spm_req_o.wdata = beat_head;
    spm_req_o.job   = job_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (flush_i) begin
      beat_q <= '0;
    end else if (rsp_write && spm_req_ready_i) begin
      beat_q <= rsp_last_beat ? 4'd0 : beat_q + 4'd1;
    end
  end

  // ===========================================================================
  // Staged keys
  // ===========================================================================

  // Last staged key of the leaf: code of the last record start in the beat
  logic [2:0] beat_phase;
  logic [2:0] next_phase;
  logic       beat_has_start;
  logic [1:0] beat_last_start;

  always_comb begin
    logic [2:0] rest;
    rest = '0;
    beat_phase = (inflight_head.run_first && beat_q == '0) ?
        {1'b0, inflight_head.first_lane} : rsp_phase_q[inflight_head.leaf];
    beat_has_start = 1'b0;
    beat_last_start = '0;
    for (int j = 0; j < LanesPerBeat; j++) begin
      if (4'(j) >= {1'b0, beat_phase} && small_mod(
              4'(j) - {1'b0, beat_phase}, slot_lanes_i
          ) == 3'd0) begin
        beat_has_start  = 1'b1;
        beat_last_start = 2'(j);
      end
    end
    if (beat_phase >= 3'd4) begin
      next_phase = beat_phase - 3'd4;
    end else begin
      rest       = small_mod({1'b0, 3'd4 - beat_phase}, slot_lanes_i);
      next_phase = (rest == 3'd0) ? 3'd0 : slot_lanes_i - rest;
    end
  end

  // A landing beat writes after the clear of a new run, so its key stands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_phase_q <= '0;
      last_key_q  <= '0;
    end else if (!flush_i) begin
      for (int l = 0; l < Leaves; l++) begin
        if (key_clear_i[l]) last_key_q[l] <= '0;
      end
      if (rsp_write && spm_req_ready_i) begin
        rsp_phase_q[inflight_head.leaf] <= next_phase;
        if (beat_has_start) begin
          last_key_q[inflight_head.leaf] <=
              lane_code(beat_head[32'(beat_last_start)*LaneWidth+:LaneWidth]);
        end
      end
    end
  end

  // ===========================================================================
  // Favored leaf
  // ===========================================================================

  // Favored leaf: the smallest last staged key, found by a scan of one leaf a
  // cycle. Leaves are scanned in rank order and a later leaf must be strictly
  // smaller, so equal keys favor the leaf that the tree empties first.
  leaf_t scan_leaf_q;
  leaf_t scan_best_q;
  code_t scan_key_q;
  logic  scan_found_q;
  logic  better;

  assign better = wants_i[scan_leaf_q] && (!scan_found_q || last_key_q[scan_leaf_q] < scan_key_q);
  assign favored_load_o = scan_leaf_q == leaf_t'(Leaves - 1);
  assign favored_next_o = better ? scan_leaf_q : scan_best_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_leaf_q  <= '0;
      scan_best_q  <= '0;
      scan_key_q   <= '0;
      scan_found_q <= 1'b0;
    end else begin
      scan_leaf_q <= rank_of(rank_of(scan_leaf_q) + leaf_t'(1));
      if (favored_load_o) begin
        scan_found_q <= 1'b0;
      end else if (better) begin
        scan_best_q  <= scan_leaf_q;
        scan_key_q   <= last_key_q[scan_leaf_q];
        scan_found_q <= 1'b1;
      end
    end
  end

  // Read errors are reported to the scheduler by opw_rd, and beats are counted here
  logic unused_rsp;
  assign unused_rsp = refill_rsp_i.last ^ refill_rsp_i.error;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  beat_has_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid |-> inflight_valid);

  beat_within_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inflight_valid |-> 5'(beat_q) < inflight_head.beats);

  no_issue_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> inflight_ready);
`endif

endmodule
