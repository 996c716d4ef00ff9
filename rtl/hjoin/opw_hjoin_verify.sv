// =============================================================================
// opw_hjoin_verify.sv : Full-key compare against the tuple store
// =============================================================================

module opw_hjoin_verify
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
#(
    parameter int unsigned Inflight = 8,
    parameter bit          Compare  = 1'b1  // keep a key with each request
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  job_id_t           job_i,
    input  spm_line_t         base_i,
    input  logic      [  2:0] slot_lanes_i,
    input  logic      [511:0] key_i,               // probe key bytes 8 to 71, taken at issue
    input  tuple_t            index_i,
    input  logic              valid_i,
    output logic              ready_o,
    output logic              equal_o,
    output logic      [ 63:0] row_o,
    output logic              bad_o,               // uncorrectable tuple line
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic              idle_o,
    output spm_req_t  [  1:0] spm_rd_req_o,
    output logic      [  1:0] spm_rd_req_valid_o,
    input  logic      [  1:0] spm_rd_req_ready_i,
    input  spm_rsp_t  [  1:0] spm_rd_rsp_i,
    input  logic      [  1:0] spm_rd_rsp_valid_i
);

  localparam int unsigned CreditWidth = $clog2(Inflight + 1);
  // The key queue is made at least 16 deep so that it maps onto register
  // files rather than flops. The credit still holds it to Inflight keys.
  localparam int unsigned KeyDepth = (Inflight < 16) ? 16 : Inflight;
  localparam int unsigned LaneWidth = LaneBytes * 8;

  /* verilator lint_off PINCONNECTEMPTY */

  typedef struct packed {
    logic [1:0] offset;  // first lane of the record in its line
    logic       spans;   // record continues in the next line
  } tag_t;

  typedef struct packed {
    logic        equal;
    logic [63:0] row;
    logic        bad;
  } result_t;

  // ===========================================================================
  // Line requests
  // ===========================================================================

  logic [TupleWidth+2:0] first_lane;
  tag_t tag_new;
  spm_line_t line;
  logic [1:0] port_ready;
  logic [CreditWidth-1:0] credit_q;
  logic issue;
  logic [1:0] head_valid;
  spm_rsp_t [1:0] head;
  logic [1:0] port_idle;
  tag_t tag_head;
  logic tag_valid;
  logic arrive;

  assign first_lane = (TupleWidth + 3)'(index_i) * (TupleWidth + 3)'(slot_lanes_i);
  assign tag_new = '{
          offset: first_lane[1:0],
          spans: 32'(first_lane[1:0]) + 32'(slot_lanes_i) > 4
      };
  assign line = base_i + SpmLineWidth'(first_lane >> 2);
  assign ready_o = credit_q != '0 && port_ready[0] && (port_ready[1] || !tag_new.spans);
  assign issue = valid_i && ready_o;

  for (genvar p = 0; p < 2; p++) begin : g_port
    opw_hjoin_rdport #(
        .RspDepth(Inflight)
    ) u_port (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .job_i       (job_i),
        .line_i      (line + SpmLineWidth'(p)),
        .push_i      (issue && (p == 0 || tag_new.spans)),
        .ready_o     (port_ready[p]),
        .req_o       (spm_rd_req_o[p]),
        .req_valid_o (spm_rd_req_valid_o[p]),
        .req_pop_i   (spm_rd_req_valid_o[p] && spm_rd_req_ready_i[p]),
        .rsp_i       (spm_rd_rsp_i[p]),
        .rsp_push_i  (spm_rd_rsp_valid_i[p]),
        .head_o      (head[p]),
        .head_valid_o(head_valid[p]),
        .head_pop_i  (arrive && (p == 0 || tag_head.spans)),
        .idle_o      (port_idle[p])
    );
  end

  opw_fifo #(
      .T    (tag_t),
      .Depth(Inflight)
  ) u_tag (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (tag_new),
      .in_valid_i (issue),
      .in_ready_o (),
      .out_data_o (tag_head),
      .out_valid_o(tag_valid),
      .out_ready_i(arrive),
      .count_o    ()
  );

  // Each compare keeps its own key, so requests of several probes can be in
  // flight at once
  logic [511:0] key_head;
  logic key_valid;

  if (Compare) begin : g_keys
    opw_fifo #(
        .T    (logic [511:0]),
        .Depth(KeyDepth)
    ) u_key (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_data_i  (key_i),
        .in_valid_i (issue),
        .in_ready_o (),
        .out_data_o (key_head),
        .out_valid_o(key_valid),
        .out_ready_i(arrive),
        .count_o    ()
    );
  end else begin : g_no_keys
    logic unused_key;
    assign unused_key = ^key_i;
    assign key_head   = '0;
    assign key_valid  = 1'b1;
  end

  // ===========================================================================
  // Record select, then compare
  // ===========================================================================

  // The slot matched on H, which is a bijection of the key fold, so equal
  // words 1 to 8 leave only one word 0 and it is not compared. Words past
  // the key area hold the row ID or the next record and are masked.
  logic [2*LineWidth-1:0] pair;
  wide_t record;
  wide_t record_q;
  logic [511:0] key_q;
  logic [2:0] lanes_q;
  logic [1:0] stage_q;
  logic [MaxKeyWords-1:1] word_equal_q;
  logic [63:0] row_q;
  logic bad_q;
  logic bad_d;
  logic compare_free;

  assign arrive = tag_valid && head_valid[0] && (head_valid[1] || !tag_head.spans) && compare_free;
  assign pair   = {head[1].rdata, head[0].rdata};
  assign record = wide_t'(pair >> (LaneWidth * tag_head.offset));
  assign bad_d  = head[0].uncorrectable || (tag_head.spans && head[1].uncorrectable);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      if (compare_free) stage_q <= {stage_q[0], arrive};
    end
  end

  always_ff @(posedge clk_i) begin
    if (compare_free) begin
      if (arrive) begin
        record_q <= record;
        key_q    <= key_head;
        lanes_q  <= slot_lanes_i;
        bad_q    <= bad_d;
      end
      for (int w = 1; w < MaxKeyWords; w++) begin
        word_equal_q[w] <= record_q[64*w+:64] == key_q[64*(w-1)+:64] ||
            32'(8 * w + 8) > 32'(16 * lanes_q - 8);
      end
      row_q <= record_q[(LaneWidth*lanes_q-64)+:64];
    end
  end

  // ===========================================================================
  // Results in request order
  // ===========================================================================

  logic result_ready;
  logic bad_late_q;
  result_t result;

  always_ff @(posedge clk_i) begin
    if (compare_free) bad_late_q <= bad_q;
  end

  assign result = '{equal: &word_equal_q && !bad_late_q, row: row_q, bad: bad_late_q};
  assign compare_free = result_ready || !stage_q[1];

  opw_fifo #(
      .T    (result_t),
      .Depth(Inflight)
  ) u_result (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (result),
      .in_valid_i (stage_q[1] && result_ready),
      .in_ready_o (result_ready),
      .out_data_o ({equal_o, row_o, bad_o}),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .count_o    ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditWidth'(Inflight);
    end else begin
      credit_q <= credit_q - CreditWidth'(issue) + CreditWidth'(out_valid_o && out_ready_i);
    end
  end

  assign idle_o = credit_q == CreditWidth'(Inflight) && &port_idle;

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CreditWidth'(Inflight));

  key_at_arrival :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arrive |-> key_valid);

  result_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_q[1] && compare_free |-> result_ready);
`endif

endmodule
