// =============================================================================
// opw_hjoin_hash.sv : Key hash and candidate bucket lines
// =============================================================================

module opw_hjoin_hash
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_sync_ni,
    input  logic                        advance_i,
    input  logic                        flush_i,
    input  logic      [BucketWidth-1:0] half_buckets_i,
    input  logic                        long_i,
    input  spm_line_t                   area_base_i,
    input  hj_rec_t                     in_i,
    input  logic      [           63:0] word_i,
    input  logic                        in_valid_i,
    output hj_key_t                     out_o,
    output logic      [ BloomWidth-1:0] bloom_o,
    output logic                        out_valid_o,
    output logic                        busy_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam logic [63:0] Golden = 64'h9E3779B97F4A7C15;
  localparam int unsigned Stages = 7;
  localparam int unsigned Chunks = 8;

  logic [Stages-1:0] valid_q;
  logic [63:0] hash_q;

  assign busy_o = valid_q != '0;
  hj_rec_t [Stages-1:0] rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else if (advance_i) begin
      valid_q <= {valid_q[Stages-2:0], in_valid_i};
    end
  end

  // A key over 8 bytes leaves the stage after the hash with H in place of
  // its first key word, so slots and chain tags carry the fingerprint
  localparam int unsigned PrintStage = 5;

  hj_rec_t [Stages-1:0] rec_d;

  always_comb begin
    rec_d = {rec_q[Stages-2:0], in_i};
    if (long_i) rec_d[PrintStage].key = hash_q;
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) rec_q <= rec_d;
  end

  // ===========================================================================
  // Fold and first shift
  // ===========================================================================

  logic [63:0] shifted_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) shifted_q <= word_i ^ (word_i >> 31);
  end

  // ===========================================================================
  // Multiply by the golden constant
  // ===========================================================================

  // The 64-bit product is built from eight byte-wide partial products and
  // summed over three stages, because one 64 by 64 multiply does not fit a cycle.
  logic [Chunks-1:0][63:0] part_q;
  logic [3:0][63:0] pair_q;
  logic [1:0][63:0] quad_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int c = 0; c < Chunks; c++) begin
        part_q[c] <= (64'(shifted_q[8*c+:8]) * Golden) << (8 * c);
      end
      for (int p = 0; p < 4; p++) pair_q[p] <= part_q[2*p] + part_q[2*p+1];
      for (int q = 0; q < 2; q++) quad_q[q] <= pair_q[2*q] + pair_q[2*q+1];
      hash_q <= (quad_q[0] + quad_q[1]) ^ ((quad_q[0] + quad_q[1]) >> 29);
    end
  end

  // ===========================================================================
  // Candidate buckets
  // ===========================================================================

  // Buckets are taken from the low 44 bits of H. The partitioner uses the top
  // bits, which are equal for every key of a partition.
  logic [BucketWidth-1:0] bucket1_q;
  logic [BucketWidth-1:0] bucket2_q;
  logic [BloomWidth-1:0] bloom_out_q;
  logic [BloomWidth-1:0] bloom_mid_q;
  logic [BucketWidth-1:0] scaled1;
  logic [BucketWidth-1:0] scaled2;
  spm_line_t line1_q;
  spm_line_t line2_q;

  assign scaled1 = BucketWidth'(((HashBits + BucketWidth)'(hash_q[HashBits-1:0]) *
                                 (HashBits + BucketWidth)'(half_buckets_i)) >> HashBits);
  assign scaled2 = BucketWidth'(((HashBits + BucketWidth)'(hash_q[2*HashBits-1:HashBits]) *
                                 (HashBits + BucketWidth)'(half_buckets_i)) >> HashBits);

  function automatic spm_line_t bucket_line(spm_line_t base, logic [BucketWidth-1:0] bucket,
                                            logic half);
    logic [SpmLineWidth-1:0] offset;
    offset = SpmLineWidth'({bucket[BucketWidth-1:3], half, bucket[2:0]});
    return base + offset;
  endfunction

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      bucket1_q   <= scaled1;
      bucket2_q   <= scaled2;
      bloom_mid_q <= hash_q[BloomWidth-1:0] ^ hash_q[HashBits+:BloomWidth];
      line1_q    <= bucket_line(area_base_i, bucket1_q, 1'b0);
      line2_q    <= bucket_line(area_base_i, bucket2_q, 1'b1);
      bloom_out_q <= bloom_mid_q;
    end
  end

  assign out_o = '{rec: rec_q[Stages-1], line1: line1_q, line2: line2_q};
  assign bloom_o = bloom_out_q;
  assign out_valid_o = valid_q[Stages-1];

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  lines_in_halves :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> !out_o.line1[3] && out_o.line2[3]);
`endif

endmodule
