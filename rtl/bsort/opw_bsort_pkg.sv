// =============================================================================
// opw_bsort_pkg.sv : Run generator entry, group and pass types
// =============================================================================

package opw_bsort_pkg;

  localparam int unsigned NetWays = 16;
  localparam int unsigned NetStages = 10;  // four levels of 1 to 4 stages
  localparam int unsigned LoStages = 5;  // stages in opw_bsort_net_lo
  localparam int unsigned GroupRecords = 32;
  localparam int unsigned GroupsPerHalf = 32;
  localparam int unsigned PosWidth = 5;
  localparam int unsigned LabelWidth = 5;
  localparam int unsigned KeyWordWidth = 64;
  localparam int unsigned StoreRows = 128;
  localparam int unsigned StoreRowWidth = $clog2(StoreRows);
  localparam int unsigned Replicas = 4;
  localparam int unsigned LaneWidth = 128;
  localparam int unsigned SourceLaneWidth = 8;  // up to 160 lanes in a group
  localparam int unsigned PermDepth = 8;
  localparam int unsigned GroupFifoDepth = 16;

  // An entry compares as one unsigned number: padding sorts last, then the
  // segment label of the tie-break rounds, the key word and the input position
  typedef struct packed {
    logic                    pad;
    logic [LabelWidth-1:0]   label;
    logic [KeyWordWidth-1:0] word;
    logic [PosWidth-1:0]     pos;
  } entry_t;

  typedef entry_t [NetWays-1:0] net_row_t;
  typedef entry_t [GroupRecords-1:0] group_row_t;

  typedef enum logic [1:0] {
    PassLow  = 2'd0,  // positions 0 to 15
    PassHigh = 2'd1,  // positions 16 to 31
    PassEven = 2'd2,  // even ranks of both sorted halves
    PassOdd  = 2'd3   // odd ranks of both sorted halves
  } pass_e;

  // Passes of the tie-break rounds travel with their own flag, so that their
  // result goes back to the rounds and not to the queue of new groups
  typedef struct packed {
    logic  again;
    pass_e pass;
  } net_tag_t;

  typedef struct packed {
    logic [5:0]               records;    // 0 to 32, 0 only for the pass end marker
    logic                     run_last;
    logic                     pass_last;
    logic [StoreRowWidth-1:0] first_row;
    logic [StoreRowWidth:0]   rows;       // lane-store rows, up to 40
  } group_t;

  typedef logic [GroupRecords-1:0][PosWidth-1:0] perm_t;

  // A group that arrives while the tie-break rounds are busy keeps its order
  // and its padding only. Its first key words are read again from the store.
  typedef struct packed {
    perm_t                    perm;
    logic [GroupRecords-1:0]  pad;
    logic [StoreRowWidth-1:0] first_row;
  } held_group_t;

  function automatic logic [63:0] byte_swap(logic [63:0] value);
    logic [63:0] swapped;
    for (int i = 0; i < 8; i++) swapped[i*8+:8] = value[(7-i)*8+:8];
    return swapped;
  endfunction

  // Block size and partner distance of each network stage
  localparam int unsigned NetLevels = 4;

  function automatic int unsigned stage_block(int unsigned stage);
    int unsigned s = 0;
    for (int unsigned k = 1; k <= NetLevels; k++) begin
      for (int unsigned j = k; j >= 1; j--) begin
        if (s == stage) return 1 << k;
        s++;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned stage_distance(int unsigned stage);
    int unsigned s = 0;
    for (int unsigned k = 1; k <= NetLevels; k++) begin
      for (int unsigned j = k; j >= 1; j--) begin
        if (s == stage) return 1 << (j - 1);
        s++;
      end
    end
    return 0;
  endfunction

endpackage
