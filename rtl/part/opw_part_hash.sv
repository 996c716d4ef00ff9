// =============================================================================
// opw_part_hash.sv : Radix or hash partition of each record
// =============================================================================

module opw_part_hash
  import opw_pkg::*;
  import opw_part_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_sync_ni,
    input  logic              flush_i,
    input  logic        [7:0] key_bytes_i,
    input  lanes_t            lanes_i,
    input  logic              hash_i,
    input  logic        [3:0] bits_i,
    input  logic        [5:0] skip_i,
    input  group_t            group_i,
    input  logic              group_valid_i,
    output group_part_t       part_o,
    output logic              part_valid_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned WindowBytes = WindowLanes * LaneBytes;
  localparam int unsigned LongWords = 9;
  localparam int unsigned MidWords = 3;
  localparam int unsigned FoldRotate = 5;
  localparam int unsigned PreShift = 31;
  localparam int unsigned PostShift = 29;

  localparam logic [63:0] Multiplier = 64'h9E3779B97F4A7C15;

  // The multiplier is recoded in non-adjacent form, which leaves 21 rows
  // instead of 38. A negative digit at bit s adds (~x << s) and 1 << s.
  typedef struct packed {
    logic [63:0] pos;
    logic [63:0] neg;
  } naf_t;

  function automatic naf_t recode(logic [63:0] value);
    naf_t        naf;
    logic [64:0] rest;
    naf  = '0;
    rest = {1'b0, value};
    for (int b = 0; b < 64; b++) begin
      if (rest[0]) begin
        if (rest[1]) begin
          naf.neg[b] = 1'b1;
          rest = rest + 65'd1;
        end else begin
          naf.pos[b] = 1'b1;
          rest = rest - 65'd1;
        end
      end
      rest = rest >> 1;
    end
    return naf;
  endfunction

  localparam naf_t Digits = recode(Multiplier);
  localparam int unsigned NumDigits = $countones(Digits.pos | Digits.neg);
  localparam logic [63:0] DigitConstant = Digits.neg;

  // Row of the digit at bit b
  function automatic int unsigned digit_row(int unsigned b);
    return $countones((Digits.pos | Digits.neg) & ((64'd1 << b) - 64'd1));
  endfunction

  localparam int unsigned NumRows = NumDigits + 1;

  // Rows left after each carry-save level
  function automatic int unsigned rows_after(int unsigned levels);
    int unsigned n;
    n = NumRows;
    for (int l = 0; l < int'(levels); l++) n = 2 * (n / 3) + (n % 3);
    return n;
  endfunction

  function automatic int unsigned tree_levels();
    int unsigned l;
    l = 0;
    while (rows_after(l) > 2) l++;
    return l;
  endfunction

  localparam int unsigned TreeLevels = tree_levels();

  typedef logic [8*WindowBytes-1:0] window_t;

  // Big-endian word j of a key at byte base. The slot pads a key with zeros
  // up to a whole word, so only words past the key are masked.
  function automatic logic [63:0] key_word(window_t window, int unsigned base, int unsigned j,
                                           logic [3:0] words);
    logic [63:0] w;
    for (int t = 0; t < 8; t++) begin
      w[63-8*t-:8] = 8'h00;
      if (base + 8 * j + t < WindowBytes && 4'(j) < words) begin
        w[63-8*t-:8] = window[8*(base+8*j+t)+:8];
      end
    end
    return w;
  endfunction

  function automatic logic [63:0] rotl(logic [63:0] x, int unsigned n);
    return (n % 64 == 0) ? x : ((x << (n % 64)) | (x >> (64 - n % 64)));
  endfunction

  function automatic logic [15:0] radix16(window_t window, int unsigned base);
    return {window[8*base+:8], window[8*(base+1)+:8]};
  endfunction

  // ===========================================================================
  // Fold and radix
  // ===========================================================================

  // Folding with all words present and rotating back by the missing ones
  // gives rotl(x, 5) XOR word over the real words only, so the fold is a
  // fixed XOR tree and one rotate.

  window_t        window;
  logic    [ 3:0] words;
  logic    [63:0] long_fold;
  logic    [63:0] mid_fold;
  logic    [63:0] fold      [GroupRecords];
  logic    [15:0] radix     [GroupRecords];
  part_t          radix_part[GroupRecords];
  logic    [63:0] premix    [GroupRecords];

  assign window = window_t'(group_i.lane);
  assign words  = 4'((key_bytes_i + 8'd7) >> 3);

  always_comb begin
    long_fold = '0;
    for (int j = 0; j < LongWords; j++) begin
      long_fold ^= rotl(key_word(window, 0, j, words), FoldRotate * (LongWords - 1 - j));
    end
    fold[0] = long_fold;
    for (int m = 1; m <= LongWords; m++) begin
      if (words == 4'(m)) fold[0] = rotl(long_fold, 64 - FoldRotate * (LongWords - m));
    end

    mid_fold = '0;
    for (int j = 0; j < MidWords; j++) begin
      if (lanes_i == 3'd1) begin
        mid_fold ^= rotl(key_word(window, LaneBytes, j, words), FoldRotate * (MidWords - 1 - j));
      end else begin
        mid_fold ^=
            rotl(key_word(window, 2 * LaneBytes, j, words), FoldRotate * (MidWords - 1 - j));
      end
    end
    fold[1] = mid_fold;
    for (int m = 1; m <= MidWords; m++) begin
      if (words == 4'(m)) fold[1] = rotl(mid_fold, 64 - FoldRotate * (MidWords - m));
    end

    fold[2]  = key_word(window, 2 * LaneBytes, 0, words);
    fold[3]  = key_word(window, 3 * LaneBytes, 0, words);

    radix[0] = radix16(window, 0);
    radix[1] = (lanes_i == 3'd1) ? radix16(window, LaneBytes) : radix16(window, 2 * LaneBytes);
    radix[2] = radix16(window, 2 * LaneBytes);
    radix[3] = radix16(window, 3 * LaneBytes);

    for (int r = 0; r < GroupRecords; r++) begin
      premix[r]     = fold[r] ^ (fold[r] >> PreShift);
      radix_part[r] = part_t'(radix[r] >> (5'd16 - 5'(bits_i)));
    end
  end

  // ===========================================================================
  // Pipeline control
  // ===========================================================================

  typedef struct packed {
    logic       valid;
    logic [2:0] records;
    logic       eop;
  } ctrl_t;

  ctrl_t ctrl_q [  HashLatency];
  part_t radix_q[HashLatency-1] [GroupRecords];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < HashLatency; s++) ctrl_q[s] <= '0;
    end else if (flush_i) begin
      for (int s = 0; s < HashLatency; s++) ctrl_q[s] <= '0;
    end else begin
      ctrl_q[0] <= '{valid: group_valid_i, records: group_i.records, eop: group_i.eop};
      for (int s = 1; s < HashLatency; s++) ctrl_q[s] <= ctrl_q[s-1];
    end
  end

  always_ff @(posedge clk_i) begin
    radix_q[0] <= radix_part;
    for (int s = 1; s < HashLatency - 1; s++) radix_q[s] <= radix_q[s-1];
  end

  // ===========================================================================
  // Mix, one lane a record
  // ===========================================================================

  logic [63:0] hash[GroupRecords];

  for (genvar r = 0; r < HashLanes; r++) begin : g_mix
    logic [63:0] x_q;
    logic [63:0] sum_q;
    logic [63:0] carry_q;
    logic [31:0] low_q;
    logic        low_carry_q;
    logic [31:0] sum_high_q;
    logic [31:0] carry_high_q;
    logic [63:0] hash_q;
    logic [63:0] row          [NumRows];

    always_ff @(posedge clk_i) begin
      x_q <= premix[r];
    end

    // Multiply rows
    for (genvar b = 0; b < 64; b++) begin : g_row
      if (Digits.neg[b]) begin : g_neg
        assign row[digit_row(b)] = (~x_q) << b;
      end else if (Digits.pos[b]) begin : g_pos
        assign row[digit_row(b)] = x_q << b;
      end
    end
    assign row[NumDigits] = DigitConstant;

    // Carry-save tree
    for (genvar l = 0; l <= TreeLevels; l++) begin : g_level
      localparam int unsigned Rows = rows_after(l);
      logic [63:0] level_row[Rows];

      if (l == 0) begin : g_leaves
        for (genvar i = 0; i < Rows; i++) begin : g_leaf
          assign level_row[i] = row[i];
        end
      end else begin : g_csa
        localparam int unsigned Above = rows_after(l - 1);
        localparam int unsigned Triples = Above / 3;
        for (genvar t = 0; t < Triples; t++) begin : g_triple
          logic [63:0] a;
          logic [63:0] b;
          logic [63:0] c;
          assign a = g_level[l-1].level_row[3*t];
          assign b = g_level[l-1].level_row[3*t+1];
          assign c = g_level[l-1].level_row[3*t+2];
          assign level_row[2*t] = a ^ b ^ c;
          assign level_row[2*t+1] = ((a & b) | (a & c) | (b & c)) << 1;
        end
        for (genvar i = 3 * Triples; i < Above; i++) begin : g_pass
          assign level_row[2*Triples+i-3*Triples] = g_level[l-1].level_row[i];
        end
      end
    end

    // Final add in two 32-bit halves
    always_ff @(posedge clk_i) begin
      sum_q                <= g_level[TreeLevels].level_row[0];
      carry_q              <= g_level[TreeLevels].level_row[1];
      {low_carry_q, low_q} <= 33'(sum_q[31:0]) + 33'(carry_q[31:0]);
      sum_high_q           <= sum_q[63:32];
      carry_high_q         <= carry_q[63:32];
    end

    logic [63:0] product;
    assign product = {sum_high_q + carry_high_q + 32'(low_carry_q), low_q};

    always_ff @(posedge clk_i) begin
      hash_q <= product ^ (product >> PostShift);
    end

    assign hash[r] = hash_q;
  end

  // Records past the hash lanes are never sent in hash mode
  for (genvar r = HashLanes; r < GroupRecords; r++) begin : g_no_mix
    assign hash[r] = '0;
  end

  // ===========================================================================
  // Partition select
  // ===========================================================================

  part_t selected[GroupRecords];

  always_comb begin
    for (int r = 0; r < GroupRecords; r++) begin
      if (bits_i == 4'd0) selected[r] = '0;
      else if (hash_i) begin
        selected[r] = part_t'((hash[r] << skip_i) >> (64 - MaxPartBits)) >>
            (4'(MaxPartBits) - bits_i);
      end else selected[r] = radix_q[HashLatency-2][r];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < GroupRecords; r++) part_o.part[r] <= selected[r];
  end

  assign part_o.records = ctrl_q[HashLatency-1].records;
  assign part_o.eop     = ctrl_q[HashLatency-1].eop;
  assign part_valid_o   = ctrl_q[HashLatency-1].valid;

`ifndef SYNTHESIS
  records_fit_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_valid_i |-> group_i.records <= ((lanes_i == 3'd1) ? 3'd4 :
                                           (lanes_i == 3'd2) ? 3'd2 : 3'd1));
`endif

endmodule
