// =============================================================================
// opw_merge_out.sv : Merge output to the write stream or scratchpad
// =============================================================================

module opw_merge_out
  import opw_pkg::*;
  import opw_merge_pkg::*;
#(
    // Every unit module takes the configuration, whether or not it reads a field
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t Cfg = OpwDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    input  logic                        to_spm_i,
    input  slot_lanes_t                 slot_lanes_i,
    input  job_id_t                     job_i,
    input  spm_line_t                   out_base_i,
    input  logic        [         15:0] out_lines_i,
    input  out_beat_t                   beat_i,
    input  logic                        beat_valid_i,
    output logic                        beat_ready_o,
    // record stream to opw_wr
    output slot_beat_t                  stream_o,
    output logic                        stream_valid_o,
    input  logic                        stream_ready_i,
    // blocks into the consumer's input area
    output spm_req_t                    spm_req_o,
    output logic                        spm_req_valid_o,
    input  logic                        spm_req_ready_i,
    output set_token_t                  token_o,
    output logic                        token_valid_o,
    input  logic                        token_ready_i,
    input  logic                        free_i,
    output logic                        pass_done_o,
    output logic                        busy_o,
    // output region cut and leaf positions
    input  logic                        cut_valid_i,
    input  logic        [         63:0] cut_bytes_i,
    input  logic        [          7:0] cut_record_bytes_i,
    input  logic                        leaf_take_i,
    // Only the leaf index and the resume position are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  merge_leaf_t                 leaf_i,
    input  elem_t       [RootWidth-1:0] root_elem_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [RootWidth-1:0] root_mask_i,
    input  logic                        root_end_i,
    input  logic                        root_take_i,
    input  logic        [          1:0] position_select_i,
    output beat_t                       position_o
);

  localparam int unsigned PositionWidth = 48;
  localparam int unsigned DivStepsPerCycle = 4;
  localparam int unsigned DivCycles = 64 / DivStepsPerCycle;
  localparam int unsigned GroupLeaves = 8;  // positions a continuation beat

  typedef logic [PositionWidth-1:0] position_t;

  logic             half_q;
  logic             half_held_q;
  logic       [1:0] credits_q;
  logic       [5:0] block_q;
  spm_line_t        line_q;
  spm_line_t        block_base;
  set_token_t       token_q;
  logic             token_valid_q;
  logic             token_pass_last_q;
  logic             empty_beat;
  logic             need_half;
  logic             can_spm;
  logic             spm_take;

  // ===========================================================================
  // Stream
  // ===========================================================================

  // An empty beat only ends the pass, so a mid-pass empty set sends nothing
  assign empty_beat = (beat_i.beat.lanes == '0);

  // A half never exceeds the scratchpad, so the top bit of its size is not used
  logic unused_lines;
  assign unused_lines = out_lines_i[15];

  // ===========================================================================
  // Output region cut
  // ===========================================================================

  // The records that fit the region are counted here with the same division
  // as opw_wr, so that the beat holding the first record past the region
  // carries the eop. The tree then stalls until the pass is killed, and the
  // leaf positions stay at the last record that was written.
  logic                 cut_q;
  logic [          7:0] record_bytes_q;
  logic [         63:0] dividend_q;
  logic [          7:0] remainder_q;
  logic [         63:0] quotient_q;
  logic [          4:0] div_count_q;
  logic                 budget_ready_q;
  logic [         63:0] beat_left_q;
  logic [         63:0] root_left_q;
  logic [          2:0] lane_phase_q;
  logic                 cut_done_q;

  logic [          7:0] div_remainder;
  logic [         63:0] div_dividend;
  logic [         63:0] div_quotient;

  logic [RootWidth-1:0] root_counted;
  logic [          2:0] root_count_total;

  always_comb begin
    div_remainder = remainder_q;
    div_dividend  = dividend_q;
    div_quotient  = quotient_q;
    for (int i = 0; i < int'(DivStepsPerCycle); i++) begin
      logic [8:0] trial;
      trial        = {div_remainder, div_dividend[63]};
      div_dividend = {div_dividend[62:0], 1'b0};
      if (trial >= {1'b0, record_bytes_q}) begin
        div_remainder = 8'(trial - {1'b0, record_bytes_q});
        div_quotient  = {div_quotient[62:0], 1'b1};
      end else begin
        div_remainder = trial[7:0];
        div_quotient  = {div_quotient[62:0], 1'b0};
      end
    end
  end

  // Record starts in the beat on offer
  logic [2:0] beat_starts;
  logic [2:0] beat_phase;
  logic       crossing;

  always_comb begin
    beat_starts = '0;
    beat_phase  = lane_phase_q;
    for (int j = 0; j < int'(LanesPerBeat); j++) begin
      if (3'(j) < beat_i.beat.lanes) begin
        if (beat_phase == '0) beat_starts = beat_starts + 3'd1;
        beat_phase = (beat_phase == slot_lanes_i - 3'd1) ? '0 : beat_phase + 3'd1;
      end
    end
    crossing = cut_q && ((beat_left_q[63:3] == '0) && (beat_left_q[2:0] < beat_starts));
  end

  logic stream_take;

  always_comb begin
    stream_o = beat_i.beat;
    if (crossing) stream_o.eop = 1'b1;
  end

  assign stream_valid_o = !to_spm_i && beat_valid_i && !cut_done_q &&
      !(empty_beat && !beat_i.beat.eop);
  assign stream_take = stream_valid_o && stream_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_q          <= 1'b0;
      div_count_q    <= '0;
      budget_ready_q <= 1'b1;
      beat_left_q    <= '1;
      root_left_q    <= '1;
      lane_phase_q   <= '0;
      cut_done_q     <= 1'b0;
    end else if (flush_i) begin
      cut_q          <= cut_valid_i;
      div_count_q    <= '0;
      budget_ready_q <= !cut_valid_i;
      beat_left_q    <= '1;
      root_left_q    <= '1;
      lane_phase_q   <= '0;
      cut_done_q     <= 1'b0;
    end else begin
      if (!budget_ready_q) begin
        div_count_q <= div_count_q + 5'd1;
        if (div_count_q == 5'(DivCycles - 1)) begin
          budget_ready_q <= 1'b1;
          beat_left_q    <= div_quotient;
          root_left_q    <= div_quotient;
        end
      end
      if (stream_take) begin
        lane_phase_q <= beat_phase;
        if (crossing) cut_done_q <= 1'b1;
        else if (cut_q) beat_left_q <= beat_left_q - 64'(beat_starts);
      end
      if (root_count_total != '0) root_left_q <= root_left_q - 64'(root_count_total);
    end
  end

  always_ff @(posedge clk_i) begin
    if (flush_i) begin
      record_bytes_q <= cut_record_bytes_i;
      dividend_q     <= cut_bytes_i;
      remainder_q    <= '0;
      quotient_q     <= '0;
    end else if (!budget_ready_q) begin
      dividend_q  <= div_dividend;
      remainder_q <= div_remainder;
      quotient_q  <= div_quotient;
    end
  end

  // ===========================================================================
  // Leaf positions
  // ===========================================================================

  // Elements of a root round that still fall inside the region
  always_comb begin
    logic [2:0] counted;
    counted      = '0;
    root_counted = '0;
    for (int c = 0; c < int'(RootWidth); c++) begin
      if (root_take_i && !root_end_i && root_mask_i[c]) begin
        if ((root_left_q[63:3] != '0) || (root_left_q[2:0] > counted)) begin
          root_counted[c] = 1'b1;
          counted         = counted + 3'd1;
        end
      end
    end
    root_count_total = counted;
  end

  // Records taken from each leaf run that fall inside the region, counted at
  // the root in output order from the leaf's resume position. The first leaf
  // of a pass clears the others. A kill flush keeps them, because a cut pass
  // is killed before its continuation is written.
  position_t [Leaves-1:0] position_q;
  logic                   leaves_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q    <= '0;
      leaves_seen_q <= 1'b0;
    end else if (flush_i) begin
      leaves_seen_q <= 1'b0;
    end else begin
      if (leaf_take_i) leaves_seen_q <= 1'b1;
      for (int l = 0; l < int'(Leaves); l++) begin
        logic [2:0] step;
        step = '0;
        for (int c = 0; c < int'(RootWidth); c++) begin
          if (root_counted[c] && rank_of(root_elem_i[c].leaf) == leaf_t'(l)) step = step + 3'd1;
        end
        if (leaf_take_i && leaf_i.leaf == 5'(l)) begin
          position_q[l] <= (leaf_i.skip[63:PositionWidth] != '0) ? '1 :
              leaf_i.skip[PositionWidth-1:0];
        end else if (leaf_take_i && !leaves_seen_q) begin
          position_q[l] <= '0;
        end else if (step != '0) begin
          position_q[l] <= position_q[l] + PositionWidth'(step);
        end
      end
    end
  end

  always_comb begin
    position_o = '0;
    for (int k = 0; k < int'(GroupLeaves); k++) begin
      position_o[64*k+:64] = 64'(position_q[{position_select_i, 3'(k)}]);
    end
  end

  // ===========================================================================
  // Scratchpad blocks
  // ===========================================================================

  // Block b of a half starts 1024 records in, that is b * 16 * S lines
  assign block_base = out_base_i + (half_q ? spm_line_t'(out_lines_i) : '0) +
      spm_line_t'(times_lanes(
      64'(block_q), slot_lanes_i
  ) << (4 + 4));

  assign need_half = !half_held_q && (credits_q == '0);
  assign can_spm = to_spm_i && beat_valid_i && !need_half && !(beat_i.beat.eos && token_valid_q);

  always_comb begin
    spm_req_o       = '0;
    spm_req_o.write = 1'b1;
    spm_req_o.line  = block_base + line_q;
    spm_req_o.wdata = beat_i.beat.data;
    spm_req_o.job   = job_i;
  end

  assign spm_req_valid_o = can_spm && !empty_beat;
  assign spm_take        = can_spm && (empty_beat || spm_req_ready_i);

  always_comb begin
    if (to_spm_i) begin
      beat_ready_o = spm_take;
    end else begin
      beat_ready_o = !cut_done_q && ((empty_beat && !beat_i.beat.eop) || stream_ready_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q            <= 1'b0;
      half_held_q       <= 1'b0;
      credits_q         <= 2'd2;
      block_q           <= '0;
      line_q            <= '0;
      token_valid_q     <= 1'b0;
      token_pass_last_q <= 1'b0;
    end else if (flush_i) begin
      half_q      <= 1'b0;
      half_held_q <= 1'b0;
      credits_q   <= 2'd2;
      block_q     <= '0;
      line_q      <= '0;
    end else begin
      logic [1:0] credits;
      credits = credits_q;
      if (free_i) credits = credits + 2'd1;
      if (token_valid_q && token_ready_i) token_valid_q <= 1'b0;
      if (spm_take) begin
        if (!half_held_q) begin
          credits = credits - 2'd1;
          half_held_q <= 1'b1;
        end
        line_q <= line_q + spm_line_t'(!empty_beat);
        if (beat_i.beat.eos) begin
          token_valid_q     <= 1'b1;
          token_q.records   <= beat_i.set_end.records;
          token_q.run_last  <= beat_i.set_end.run_last;
          token_q.pass_last <= beat_i.set_end.pass_last;
          token_pass_last_q <= beat_i.set_end.pass_last;
          line_q            <= '0;
          if (beat_i.set_end.run_last || beat_i.set_end.pass_last) begin
            half_held_q <= 1'b0;
            half_q      <= !half_q;
            block_q     <= '0;
          end else begin
            block_q <= block_q + 6'd1;
          end
        end
      end
      credits_q <= credits;
    end
  end

  assign token_o = token_q;
  assign token_valid_o = token_valid_q;

  // ===========================================================================
  // Pass end
  // ===========================================================================

  // A cut eop is no pass end, the pass is killed instead
  assign pass_done_o = to_spm_i ? (token_valid_q && token_ready_i && token_pass_last_q) :
      (stream_take && beat_i.beat.eop);

  assign busy_o = token_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  token_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_valid_o && !token_ready_i |=> token_valid_o && $stable(
      token_o
  ));

  block_in_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spm_req_valid_o |-> 32'(block_q) < Leaves);

  credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credits_q <= 2'd2);

  budget_before_records :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      root_take_i && !root_end_i && root_mask_i != '0 |-> budget_ready_q);

  cut_only_to_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_q |-> !to_spm_i);
`endif

endmodule
