// =============================================================================
// opw_merge_lcode.sv : Offset-value codes of long-key leaf lines
// =============================================================================

module opw_merge_lcode
  import opw_pkg::*;
  import opw_merge_pkg::*;
#(
    // Every unit module takes the configuration, whether or not it reads a field
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t Cfg = OpwDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                            clk_i,
    input  logic                            rst_sync_ni,
    input  logic                            flush_next_i,
    input  slot_lanes_t                     slot_lanes_i,
    input  logic                            narrow_i,
    // storage writes from the fetch
    input  logic                            store_we_i,
    input  leaf_t                           store_leaf_i,
    input  store_line_t                     store_line_i,
    input  beat_t                           store_data_i,
    input  logic        [ LanesPerBeat-1:0] store_start_mask_i,
    input  logic                            store_spill_i,
    input  logic                            store_run_first_i,
    // line before, read from storage copy 3 two cycles after the request
    output logic                            line_read_o,
    output logic        [StoreRowWidth-1:0] line_even_o,
    output logic        [StoreRowWidth-1:0] line_odd_o,
    input  beat_t                           line_even_data_i,
    input  beat_t                           line_odd_data_i,
    // codes of the line, two cycles after its write
    output code_t       [ LanesPerBeat-1:0] line_codes_o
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

  localparam int unsigned WindowLanes = 2 * LanesPerBeat;
  localparam int unsigned CodeWindowBits = WindowLanes * LaneWidth + KeyBytes * 8;
  localparam int unsigned StartWindowBits = LanesPerBeat * LaneWidth + KeyBytes * 8;

  logic        line_read;
  store_line_t line_before;
  beat_t       line_data;
  slot_lanes_t slot_lanes_q;

  // The slot size is taken from a register, because it is fixed for a whole
  // pass and its path through the code stage ran from port to port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) slot_lanes_q <= slot_lanes_t'(1);
    else slot_lanes_q <= slot_lanes_i;
  end

  // ===========================================================================
  // Leaf codes
  // ===========================================================================

  // Records left open at the end of a line, and runs with no record complete
  // yet. The first record of a run is coded against no key, even when it
  // completes only in the second line.
  logic [Leaves-1:0]      open_q;
  logic [Leaves-1:0][1:0] open_lane_q;
  logic [Leaves-1:0]      fresh_q;
  logic [       1:0]      last_start;
  logic                   line_fresh;
  logic                   line_completes;

  always_comb begin
    last_start     = '0;
    line_completes = open_q[store_leaf_i] && !store_run_first_i;
    for (int j = 0; j < LanesPerBeat; j++) begin
      if (store_start_mask_i[j]) last_start = 2'(j);
      if (store_start_mask_i[j] && j + 32'(slot_lanes_q) <= LanesPerBeat) line_completes = 1'b1;
    end
    line_fresh = store_run_first_i || fresh_q[store_leaf_i];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= '0;
      open_lane_q <= '0;
      fresh_q     <= '0;
    end else if (flush_i) begin
      open_q  <= '0;
      fresh_q <= '0;
    end else if (store_we_i) begin
      open_q[store_leaf_i]      <= store_spill_i;
      open_lane_q[store_leaf_i] <= last_start;
      fresh_q[store_leaf_i]     <= line_fresh && !line_completes;
    end
  end

  // ===========================================================================
  // Leaf code stage
  // ===========================================================================

  logic                     pre_valid_q;
  leaf_t                    pre_leaf_q;
  beat_t                    pre_data_q;
  logic  [LanesPerBeat-1:0] pre_start_mask_q;
  logic                     pre_first_q;
  logic                     pre_open_q;
  logic  [             1:0] pre_open_lane_q;
  logic                     pre_line_odd_q;

  logic                     code_valid_q;
  leaf_t                    code_leaf_q;
  logic                     line_odd_q;
  beat_t                    code_data_q;
  logic  [LanesPerBeat-1:0] code_start_mask_q;
  logic                     code_first_q;
  logic                     code_open_q;
  logic  [             1:0] code_open_lane_q;

  key_t                     last_key_ram;
  logic                     last_key_we;
  key_t                     last_key_next;
  logic                     forward_valid_q;
  leaf_t                    forward_leaf_q;
  key_t                     forward_key_q;

  assign line_read = store_we_i && narrow_i && open_q[store_leaf_i];
  assign line_before = store_line_i - store_line_t'(1);

  assign line_read_o = line_read;
  assign {line_even_o, line_odd_o} = rows_of(store_leaf_i, line_before);

  // The line before comes back from storage two cycles after the line is
  // stored, so the line waits in two stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_valid_q  <= 1'b0;
      code_valid_q <= 1'b0;
    end else if (flush_i) begin
      pre_valid_q  <= 1'b0;
      code_valid_q <= 1'b0;
    end else begin
      pre_valid_q  <= store_we_i && narrow_i;
      code_valid_q <= pre_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_we_i && narrow_i) begin
      pre_leaf_q       <= store_leaf_i;
      pre_data_q       <= store_data_i;
      pre_start_mask_q <= store_start_mask_i;
      pre_first_q      <= line_fresh;
      pre_open_q       <= open_q[store_leaf_i] && !store_run_first_i;
      pre_open_lane_q  <= open_lane_q[store_leaf_i];
      pre_line_odd_q   <= line_before[0];
    end
    if (pre_valid_q) begin
      code_leaf_q       <= pre_leaf_q;
      code_data_q       <= pre_data_q;
      code_start_mask_q <= pre_start_mask_q;
      code_first_q      <= pre_first_q;
      code_open_q       <= pre_open_q;
      code_open_lane_q  <= pre_open_lane_q;
      line_odd_q        <= pre_line_odd_q;
    end
  end

  // Last key of every leaf run
  opw_ram_1r1w #(
      .Depth(Leaves),
      .Width(KeyBytes * 8)
  ) u_last_key (
      .clk_i  (clk_i),
      .we_i   (last_key_we),
      .waddr_i(code_leaf_q),
      .wdata_i(last_key_next),
      .re_i   (pre_valid_q),
      .raddr_i(pre_leaf_q),
      .rdata_o(last_key_ram)
  );

  // Records completed in this line, in order: the one left open, then those
  // that start and end here. Keys over 8 bytes take two lanes or more, so at
  // most two complete in a line. The keys that start here come from
  // registered data only, and just the open key waits for the line before.
  logic  [   LanesPerBeat-1:0] complete;
  logic                        start_first_valid;
  logic                        start_second_valid;
  logic  [                1:0] start_first_lane;
  logic  [                1:0] start_second_lane;
  logic  [StartWindowBits-1:0] start_window;
  logic  [ CodeWindowBits-1:0] open_window;
  key_t                        start_first_key;
  key_t                        start_second_key;
  key_t                        open_key;
  key_t                        base_key;
  logic                        first_valid;
  logic                        second_valid;
  logic  [                1:0] second_lane;
  key_t                        first_key;
  key_t                        second_key;
  code_t                       first_code;
  code_t                       second_code;

  always_comb begin
    start_first_valid  = 1'b0;
    start_second_valid = 1'b0;
    start_first_lane   = '0;
    start_second_lane  = '0;
    for (int j = 0; j < LanesPerBeat; j++) begin
      complete[j] = code_start_mask_q[j] && (j + 32'(slot_lanes_q) <= LanesPerBeat);
      if (complete[j]) begin
        if (!start_first_valid) begin
          start_first_valid = 1'b1;
          start_first_lane  = 2'(j);
        end else if (!start_second_valid) begin
          start_second_valid = 1'b1;
          start_second_lane  = 2'(j);
        end
      end
    end
  end

  // Zeros above a record only fill the slice of a record near the top
  assign start_window = {(KeyBytes * 8)'(0), code_data_q};
  assign open_window = {(KeyBytes * 8)'(0), code_data_q, line_data};
  assign start_first_key = record_key(
      start_window[32'(start_first_lane)*LaneWidth+:KeyBytes*8], slot_lanes_q
  );
  assign start_second_key = record_key(
      start_window[32'(start_second_lane)*LaneWidth+:KeyBytes*8], slot_lanes_q
  );
  assign open_key = record_key(
      open_window[32'(code_open_lane_q)*LaneWidth+:KeyBytes*8], slot_lanes_q
  );

  assign first_valid = code_open_q || start_first_valid;
  assign second_valid = code_open_q ? start_first_valid : start_second_valid;
  assign second_lane = code_open_q ? start_first_lane : start_second_lane;
  assign first_key = code_open_q ? open_key : start_first_key;
  assign second_key = code_open_q ? start_first_key : start_second_key;

  assign base_key = (forward_valid_q && forward_leaf_q == code_leaf_q) ? forward_key_q : last_key_ram;
  assign first_code = offset_code(base_key, first_key, code_first_q);
  assign second_code = offset_code(first_key, second_key, 1'b0);

  assign last_key_we = code_valid_q && narrow_i && first_valid;
  assign last_key_next = second_valid ? second_key : first_key;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_valid_q <= 1'b0;
    end else if (flush_i) begin
      forward_valid_q <= 1'b0;
    end else begin
      forward_valid_q <= last_key_we;
    end
  end

  always_ff @(posedge clk_i) begin
    if (last_key_we) begin
      forward_leaf_q <= code_leaf_q;
      forward_key_q  <= last_key_next;
    end
  end

  // The code of the record left open goes in lane 0, which that record
  // covers, so it is never a start
  always_comb begin
    line_codes_o = '0;
    for (int j = 0; j < LanesPerBeat; j++) begin
      if (!code_open_q && start_first_valid && start_first_lane == 2'(j)) begin
        line_codes_o[j] = first_code;
      end else if (second_valid && second_lane == 2'(j)) begin
        line_codes_o[j] = second_code;
      end
    end
    if (code_open_q) line_codes_o[0] = first_code;
  end

  assign line_data = line_odd_q ? line_odd_data_i : line_even_data_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  spill_only_long :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_we_i && store_spill_i |-> narrow_i);

  slot_size_fixed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_we_i || pre_valid_q || code_valid_q |-> slot_lanes_i == slot_lanes_q);

  no_open_at_run_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_we_i && store_run_first_i && narrow_i |-> !open_q[store_leaf_i]);
`endif

endmodule
