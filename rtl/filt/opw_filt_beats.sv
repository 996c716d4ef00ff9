// =============================================================================
// opw_filt_beats.sv : Evaluator beat queue read in place
// =============================================================================

module opw_filt_beats
  import opw_pkg::*;
  import opw_filt_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_sync_ni,
    input  logic         flush_i,
    input  eval_beat_t   beat_i,
    input  logic         beat_valid_i,
    output logic         beat_ready_o,
    output queued_beat_t head_o,
    output logic         head_valid_o,
    input  logic         head_pop_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned PtrWidth = $clog2(BeatDepth);
  localparam int unsigned CountWidth = $clog2(BeatDepth + 1);

  typedef struct packed {
    logic [6:0] count;
    logic       tile_last;
  } meta_t;

  typedef struct packed {
    lane_beat_t  lanes;
    logic [63:0] nulls;
  } payload_t;

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  logic                  push;
  logic                  pop;
  logic                  ready_q;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_d;
  logic [CountWidth-1:0] stored_q;
  logic [  PtrWidth-1:0] write_ptr_q;
  logic [  PtrWidth-1:0] read_ptr_q;
  logic                  head_valid_q;
  logic                  read;

  assign push = beat_valid_i && ready_q && !flush_i;
  assign pop  = head_valid_q && head_pop_i && !flush_i;

  // The head is the RAM output itself, so a beat is read only when the head
  // is free or leaves in this cycle, and the RAM holds its output otherwise
  assign read = (stored_q != '0) && (!head_valid_q || pop) && !flush_i;

  always_comb begin
    count_d = count_q;
    if (flush_i) count_d = '0;
    else if (push && !pop) count_d = count_q + CountWidth'(1);
    else if (pop && !push) count_d = count_q - CountWidth'(1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      count_q      <= '0;
      stored_q     <= '0;
      write_ptr_q  <= '0;
      read_ptr_q   <= '0;
      head_valid_q <= 1'b0;
    end else begin
      ready_q <= 32'(count_d) < BeatDepth;
      count_q <= count_d;
      if (flush_i) begin
        stored_q     <= '0;
        write_ptr_q  <= '0;
        read_ptr_q   <= '0;
        head_valid_q <= 1'b0;
      end else begin
        stored_q <= stored_q + CountWidth'(push) - CountWidth'(read);
        if (push) write_ptr_q <= write_ptr_q + PtrWidth'(1);
        if (read) read_ptr_q <= read_ptr_q + PtrWidth'(1);
        if (read) head_valid_q <= 1'b1;
        else if (pop) head_valid_q <= 1'b0;
      end
    end
  end

  assign beat_ready_o = ready_q;
  assign head_valid_o = head_valid_q;

  // ===========================================================================
  // Storage
  // ===========================================================================

  // Counts and tile ends stay in flops to keep the issue control off the
  // RAM output
  meta_t    meta_q [BeatDepth];
  meta_t    head_meta_q;
  payload_t payload;
  payload_t head_payload;

  assign payload = '{lanes: beat_i.lanes, nulls: beat_i.nulls};

  always_ff @(posedge clk_i) begin
    if (push) begin
      meta_q[write_ptr_q] <= '{
          count: beat_i.count,
          tile_last: beat_i.tile_last || beat_i.scan_last
      };
    end
    if (read) head_meta_q <= meta_q[read_ptr_q];
  end

  opw_ram_1r1w #(
      .Depth(BeatDepth),
      .Width($bits(payload_t))
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (push),
      .waddr_i(write_ptr_q),
      .wdata_i(payload),
      .re_i   (read),
      .raddr_i(read_ptr_q),
      .rdata_o(head_payload)
  );

  assign head_o = '{
          lanes: head_payload.lanes,
          nulls: head_payload.nulls,
          count: head_meta_q.count,
          tile_last: head_meta_q.tile_last
      };

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  depth_power_of_two :
  assert property (@(posedge clk_i) (BeatDepth & (BeatDepth - 1)) == 0);

  occupancy_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(count_q) == 32'(stored_q) + 32'(head_valid_q));

  no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> 32'(count_q) < BeatDepth);

  head_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_q && !head_pop_i && !flush_i |=> head_valid_q && $stable(head_o));
`endif

endmodule
