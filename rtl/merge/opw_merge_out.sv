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
    input  logic               clk_i,
    input  logic               rst_sync_ni,
    input  logic               flush_next_i,
    input  logic               to_spm_i,
    input  slot_lanes_t        slot_lanes_i,
    input  job_id_t            job_i,
    input  spm_line_t          out_base_i,
    input  logic        [15:0] out_lines_i,
    input  out_beat_t          beat_i,
    input  logic               beat_valid_i,
    output logic               beat_ready_o,
    // record stream to opw_wr
    output slot_beat_t         stream_o,
    output logic               stream_valid_o,
    input  logic               stream_ready_i,
    // blocks into the consumer's input area
    output spm_req_t           spm_req_o,
    output logic               spm_req_valid_o,
    input  logic               spm_req_ready_i,
    output set_token_t         token_o,
    output logic               token_valid_o,
    input  logic               token_ready_i,
    input  logic               free_i,
    output logic               pass_done_o,
    output logic               busy_o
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

  assign stream_o = beat_i.beat;
  assign stream_valid_o = !to_spm_i && beat_valid_i && !(empty_beat && !beat_i.beat.eop);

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
      beat_ready_o = (empty_beat && !beat_i.beat.eop) || stream_ready_i;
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

  assign pass_done_o = to_spm_i ? (token_valid_q && token_ready_i && token_pass_last_q) :
      (stream_valid_o && stream_ready_i && beat_i.beat.eop);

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
`endif

endmodule
