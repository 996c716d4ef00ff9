// =============================================================================
// opw_hjoin_store.sv : Tuple-store line packer for long build keys
// =============================================================================

module opw_hjoin_store
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_sync_ni,
    input  logic            start_i,
    input  job_id_t         job_i,
    input  spm_line_t       base_i,
    input  logic      [2:0] slot_lanes_i,
    input  wide_t           rec_i,
    input  logic            push_i,
    output logic            ready_o,
    input  logic            flush_i,
    output logic            idle_o,
    output spm_req_t        wr_req_o,
    output logic            wr_valid_o,
    input  logic            wr_ready_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned BufLanes = 8;
  localparam int unsigned CountWidth = 4;
  localparam int unsigned LaneWidth = LaneBytes * 8;

  /* verilator lint_off PINCONNECTEMPTY */

  typedef logic [LaneWidth-1:0] lane_t;

  lane_t [BufLanes-1:0] buf_q;
  logic [CountWidth-1:0] count_q;
  logic [SpmLineWidth-1:0] written_q;
  logic line_ready;
  logic line_push;
  logic partial;
  logic [CountWidth-1:0] left;
  logic accept;
  logic [$clog2(3)-1:0] queued;

  // ===========================================================================
  // Lane buffer
  // ===========================================================================

  // A partial last line is written only once the input has ended, when no
  // record can arrive any more
  assign partial = flush_i && count_q != '0 && count_q < CountWidth'(LanesPerBeat);
  assign line_push = line_ready && (count_q >= CountWidth'(LanesPerBeat) || partial);
  assign left = line_push ? (partial ? '0 : count_q - CountWidth'(LanesPerBeat)) : count_q;
  assign ready_o = 32'(left) + 32'(slot_lanes_i) <= BufLanes;
  assign accept = push_i && ready_o;
  assign idle_o = count_q == '0 && queued == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      written_q <= '0;
    end else if (start_i) begin
      count_q   <= '0;
      written_q <= '0;
    end else begin
      count_q <= left + (accept ? CountWidth'(slot_lanes_i) : '0);
      if (line_push) written_q <= written_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    lane_t [BufLanes-1:0] next;
    next = buf_q;
    if (line_push) begin
      for (int l = 0; l < BufLanes; l++) begin
        next[l] = (l + LanesPerBeat < BufLanes) ? buf_q[l+LanesPerBeat] : '0;
      end
    end
    if (accept) begin
      for (int l = 0; l < 5; l++) begin
        if (32'(l) < 32'(slot_lanes_i)) next[32'(left)+l] = rec_i[l*LaneWidth+:LaneWidth];
      end
    end
    buf_q <= next;
  end

  // ===========================================================================
  // Line writes
  // ===========================================================================

  beat_t line_data;

  always_comb begin
    line_data = '0;
    for (int l = 0; l < LanesPerBeat; l++) begin
      if (!partial || CountWidth'(l) < count_q) line_data[l*LaneWidth+:LaneWidth] = buf_q[l];
    end
  end

  opw_fifo #(
      .T    (spm_req_t),
      .Depth(2)
  ) u_line (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  ('{write: 1'b1, line: base_i + written_q, wdata: line_data, job: job_i}),
      .in_valid_i (line_push),
      .in_ready_o (line_ready),
      .out_data_o (wr_req_o),
      .out_valid_o(wr_valid_o),
      .out_ready_i(wr_ready_i),
      .count_o    (queued)
  );

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  buffer_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(BufLanes));

  long_records_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i |-> slot_lanes_i >= 3'd2 && slot_lanes_i <= 3'd5);

  write_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
      wr_req_o
  ));
`endif

endmodule
