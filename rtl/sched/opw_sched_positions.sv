// =============================================================================
// opw_sched_positions.sv : Run positions read from continuations
// =============================================================================

module opw_sched_positions
  import opw_pkg::*;
  import opw_sched_pkg::*;
#(
    localparam int unsigned PositionsPerWord = 8
) (
    input  logic                               clk_i,
    input  logic                               rst_sync_ni,
    // continuation beats as the fetch receives them
    input  logic                               beat_valid_i,
    input  job_id_t                            beat_job_i,
    input  logic        [                 2:0] beat_index_i,
    input  beat_t                              beat_i,
    // per job: leaf_count, and whether the positions add up to emitted
    output merge_ways_t [         MaxJobs-1:0] count_o,
    output job_mask_t                          sum_ok_o,
    // one word of eight positions for a leaf generator
    input  logic        [        NumTrees-1:0] read_i,
    input  job_id_t     [        NumTrees-1:0] read_job_i,
    input  pos_word_t   [        NumTrees-1:0] read_word_i,
    output logic        [        NumTrees-1:0] grant_o,
    output logic        [        NumTrees-1:0] data_valid_o,
    output leaf_pos_t   [PositionsPerWord-1:0] data_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned PositionWords = MaxMergeWays / PositionsPerWord;
  localparam int unsigned SumWidth = $bits(leaf_pos_t) + 5;

  typedef logic [SumWidth-1:0] sum_t;

  // A position that does not fit 40 bits is past the end of every run, so it
  // is kept as all ones
  function automatic leaf_pos_t saturate(logic [63:0] value);
    return (value[63:$bits(leaf_pos_t)] != '0) ? '1 : value[$bits(leaf_pos_t)-1:0];
  endfunction

  // ===========================================================================
  // Position RAM, one word a continuation beat
  // ===========================================================================

  logic                                          write;
  logic      [$clog2(MaxJobs*PositionWords)-1:0] write_addr;
  leaf_pos_t [             PositionsPerWord-1:0] write_data;
  logic                                          read;
  logic      [$clog2(MaxJobs*PositionWords)-1:0] read_addr;

  assign write = beat_valid_i && (beat_index_i >= 3'd1) && (beat_index_i <= 3'(PositionWords));
  assign write_addr = {beat_job_i, 2'(beat_index_i - 3'd1)};

  always_comb begin
    for (int k = 0; k < PositionsPerWord; k++) write_data[k] = saturate(beat_i[64*k+:64]);
  end

  // Tree 0 goes first, and a refused generator holds its request
  always_comb begin
    grant_o = '0;
    if (read_i[0]) grant_o[0] = 1'b1;
    else if (read_i[1]) grant_o[1] = 1'b1;
    read = |read_i;
    read_addr = grant_o[0] ? {read_job_i[0], read_word_i[0]} : {read_job_i[1], read_word_i[1]};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) data_valid_o <= '0;
    else data_valid_o <= grant_o;
  end

  opw_ram_1r1w #(
      .Depth(MaxJobs * PositionWords),
      .Width(PositionsPerWord * $bits(leaf_pos_t))
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (write),
      .waddr_i(write_addr),
      .wdata_i(write_data),
      .re_i   (read),
      .raddr_i(read_addr),
      .rdata_o(data_o)
  );

  // ===========================================================================
  // Sum of the positions below leaf_count
  // ===========================================================================

  // Three adder stages take the eight positions of a beat, and the fourth
  // adds them to the running sum, so no stage holds more than one adder
  logic                               first_q;
  merge_ways_t                        count_q;
  logic        [                63:0] emitted_q;
  logic        [                 3:0] stage_valid_q;
  logic        [                 3:0] stage_last_q;
  job_id_t     [                 3:0] stage_job_q;
  sum_t        [PositionsPerWord-1:0] part_a_q;
  sum_t        [                 3:0] part_b_q;
  sum_t        [                 1:0] part_c_q;
  sum_t                               part_d_q;
  sum_t                               total_q;
  merge_ways_t [         MaxJobs-1:0] count_table_q;
  job_mask_t                          sum_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      count_table_q <= '0;
      sum_ok_q      <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[2:0], write};
      if (beat_valid_i && beat_index_i == '0) begin
        count_table_q[beat_job_i] <= (beat_i[415:384] > 32'(MaxMergeWays)) ? '1 :
            merge_ways_t'(beat_i[415:384]);
        sum_ok_q[beat_job_i] <= 1'b0;
      end
      if (stage_valid_q[3] && stage_last_q[3]) begin
        sum_ok_q[stage_job_q[3]] <= (64'(total_q + part_d_q) == emitted_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i && beat_index_i == '0) begin
      count_q   <= (beat_i[415:384] > 32'(MaxMergeWays)) ? '1 : merge_ways_t'(beat_i[415:384]);
      emitted_q <= beat_i[191:128];
    end
    stage_last_q <= {stage_last_q[2:0], write && beat_index_i == 3'(PositionWords)};
    stage_job_q  <= {stage_job_q[2:0], beat_job_i};

    // Stage A: positions at and above leaf_count count as 0
    for (int k = 0; k < PositionsPerWord; k++) begin
      part_a_q[k] <= (32'(beat_index_i - 3'd1) * PositionsPerWord + k < 32'(count_q)) ?
          sum_t'(write_data[k]) : '0;
    end
    for (int k = 0; k < 4; k++) part_b_q[k] <= part_a_q[2*k] + part_a_q[2*k+1];
    for (int k = 0; k < 2; k++) part_c_q[k] <= part_b_q[2*k] + part_b_q[2*k+1];
    part_d_q <= part_c_q[0] + part_c_q[1];

    // Running sum, cleared by the first word of a continuation
    if (stage_valid_q[3]) total_q <= first_q ? part_d_q : total_q + part_d_q;
  end

  // The first word of a continuation reaches stage D three cycles after it arrives
  logic [3:0] stage_first_q;

  always_ff @(posedge clk_i) begin
    stage_first_q <= {stage_first_q[2:0], write && beat_index_i == 3'd1};
  end

  assign first_q  = stage_first_q[3];
  assign count_o  = count_table_q;
  assign sum_ok_o = sum_ok_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));
`endif

endmodule
