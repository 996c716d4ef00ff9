// =============================================================================
// opw_hjoin_probe_issue.sv : Long-key ring, compare issue and confirm queue
// =============================================================================

module opw_hjoin_probe_issue
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_sync_ni,
    input  logic                                start_i,
    input  logic                                long_i,
    input  logic                                stop_i,
    input  logic           [             511:0] key_i,            // key bytes 8 to 71
    input  logic                                key_push_i,
    output logic                                key_room_o,
    // window head
    // Only lane 0 and the read sources of the window head are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  probe_group_t                        head_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  spm_rsp_t       [    ProbePorts-1:0] rsp_head_i,
    input  logic           [2*SlotsPerLine-1:0] match_i,          // lane 0
    input  logic           [               1:0] walk_i,           // lane 0
    input  link_t          [    ProbePorts-1:0] link_i,
    input  logic                                head_ready_i,
    input  logic                                head_ecc_i,
    output logic                                take_o,
    // confirm head, loaded for emission
    output probe_confirm_t                      confirm_o,
    output logic                                confirm_valid_o,
    input  logic                                confirm_pop_i,
    output logic           [             511:0] walk_key_o,
    // compare requests
    output logic           [             511:0] verify_key_o,
    output tuple_t                              verify_index_o,
    output logic                                verify_valid_o,
    input  logic                                verify_ready_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned KeyDepth = 32;  // long-key probes between unpack and confirm
  localparam int unsigned ConfirmDepth = 16;  // long-key probes and compares in flight
  localparam int unsigned KeyPtrWidth = $clog2(KeyDepth);

  /* verilator lint_off PINCONNECTEMPTY */

  // The rest of each long probe key waits in a ring, in probe order, until its
  // group reaches the window head. There every fingerprint match is sent to the
  // full-key compare with its own copy of the key, and the group moves on to
  // the confirm queue, so the compares of many probes overlap. A group is
  // loaded for emission once the results of all its compares are back.

  // ===========================================================================
  // Key ring
  // ===========================================================================

  logic [KeyPtrWidth-1:0] key_wr_q;
  logic [KeyPtrWidth-1:0] key_rd_q;
  logic [KeyPtrWidth-1:0] key_rd_next;
  logic [KeyPtrWidth:0] key_count_q;
  logic [511:0] head_key;
  logic key_pop;
  logic confirm_take;

  assign key_room_o  = 32'(key_count_q) < KeyDepth;
  assign key_rd_next = key_pop ? key_rd_q + 1'b1 : key_rd_q;
  assign key_pop     = long_i && key_count_q != '0 && (confirm_take || stop_i);

  // The read address runs one pop ahead, so the key of a new head is ready
  // in the cycle after the pop
  opw_ram_1r1w #(
      .Depth(KeyDepth),
      .Width(512)
  ) u_keys (
      .clk_i  (clk_i),
      .we_i   (key_push_i),
      .waddr_i(key_wr_q),
      .wdata_i(key_i),
      .re_i   (1'b1),
      .raddr_i(key_rd_next),
      .rdata_o(head_key)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_wr_q    <= '0;
      key_rd_q    <= '0;
      key_count_q <= '0;
    end else if (start_i) begin
      key_wr_q    <= '0;
      key_rd_q    <= '0;
      key_count_q <= '0;
    end else begin
      if (key_push_i) key_wr_q <= key_wr_q + 1'b1;
      key_rd_q    <= key_rd_next;
      key_count_q <= key_count_q + (KeyPtrWidth + 1)'(key_push_i) - (KeyPtrWidth + 1)'(key_pop);
    end
  end

  // ===========================================================================
  // Compare issue at the window head, lowest slot first
  // ===========================================================================

  logic [2*SlotsPerLine-1:0] issued_q;
  logic [2*SlotsPerLine-1:0] to_issue;
  logic [2*SlotsPerLine-1:0] issue_pick;
  logic [2:0] issue_slot;
  tuple_t issue_index;
  logic verify_valid;
  logic verify_issue;
  logic confirm_go;
  logic confirm_ready;
  logic walk_key_ready;
  logic walk_key_push;
  probe_confirm_t confirm_new;

  assign to_issue = (head_ecc_i || stop_i) ? '0 : match_i & ~issued_q;
  assign issue_pick = to_issue & (~to_issue + 1'b1);
  assign walk_key_push = head_i.need[0] && walk_i != '0 && !head_ecc_i && !stop_i;
  assign confirm_go = long_i && head_ready_i && confirm_ready && (walk_key_ready || !walk_key_push);
  assign verify_valid = confirm_go && to_issue != '0;
  assign verify_issue = verify_valid && verify_ready_i;
  assign confirm_take = confirm_go && (to_issue == '0 || (verify_issue && to_issue == issue_pick));
  assign take_o = confirm_take;

  always_comb begin
    issue_slot = '0;
    for (int s = 2 * SlotsPerLine - 1; s >= 0; s--) if (to_issue[s]) issue_slot = 3'(s);
    issue_index = tuple_t
        '(get_slot(rsp_head_i[head_i.src[issue_slot[2]]].rdata, 32'(issue_slot[1:0])) [127:64]);
  end

  always_comb begin
    confirm_new.valid    = head_i.valid[0];
    confirm_new.need     = head_i.need[0];
    confirm_new.rec      = head_i.rec[0];
    confirm_new.compared = issued_q | (verify_issue ? issue_pick : '0);
    confirm_new.walk     = walk_i;
    confirm_new.link[0]  = link_i[head_i.src[0]];
    confirm_new.link[1]  = link_i[head_i.src[1]];
    confirm_new.line[0]  = head_i.line[0];
    confirm_new.line[1]  = head_i.line[1];
    confirm_new.ecc      = head_ecc_i;
    confirm_new.walk_key = walk_key_push;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else if (start_i || confirm_take) begin
      issued_q <= '0;
    end else if (verify_issue) begin
      issued_q <= issued_q | issue_pick;
    end
  end

  assign verify_key_o   = head_key;
  assign verify_index_o = issue_index;
  assign verify_valid_o = verify_valid;

  // ===========================================================================
  // Confirm queue
  // ===========================================================================

  probe_confirm_t confirm_head;
  logic confirm_valid;

  opw_fifo #(
      .T    (probe_confirm_t),
      .Depth(ConfirmDepth)
  ) u_confirm (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (confirm_new),
      .in_valid_i (confirm_take),
      .in_ready_o (confirm_ready),
      .out_data_o (confirm_head),
      .out_valid_o(confirm_valid),
      .out_ready_i(confirm_pop_i),
      .count_o    ()
  );

  assign confirm_o       = confirm_head;
  assign confirm_valid_o = confirm_valid;

  logic [511:0] walk_key_head;
  logic walk_key_valid;

  opw_fifo #(
      .T    (logic [511:0]),
      .Depth(2)
  ) u_walk_key (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (head_key),
      .in_valid_i (confirm_take && walk_key_push),
      .in_ready_o (walk_key_ready),
      .out_data_o (walk_key_head),
      .out_valid_o(walk_key_valid),
      .out_ready_i(confirm_pop_i && confirm_head.walk_key),
      .count_o    ()
  );

  always_ff @(posedge clk_i) begin
    if (confirm_pop_i && confirm_head.walk_key) walk_key_o <= walk_key_head;
  end

  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  walk_key_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      confirm_pop_i && confirm_head.walk_key |-> walk_key_valid);

  compares_in_slot_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      confirm_take |-> !long_i || stop_i || head_ecc_i || confirm_new.compared == match_i);

  key_ring_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(key_count_q) <= KeyDepth);
`endif

endmodule
