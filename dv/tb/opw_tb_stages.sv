// =============================================================================
// opw_tb_stages.sv : Idle cycles of the run generation stages
// =============================================================================

// =============================================================================
// Bitonic network input
// =============================================================================

module opw_tb_stages_bsort (
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,
    input logic finish_i,
    input logic long_i,
    input logic net_valid_i,
    input logic stage_issue_i,
    input logic stage_valid_i,
    input logic stage_high_i,
    input logic credits_empty_i,
    input logic sorting_i,
    input logic rec_valid_i,
    input logic rec_ready_i,
    input logic store_full_i,
    input logic queue_full_i,
    input logic stage_blocked_i,
    input logic write_valid_i,
    input logic write_ready_i,
    input logic write_held_i
);

  typedef enum int {
    NetBusy,
    NetGroup,
    NetTieBreak,
    NetBackBank,
    NetBackHalf,
    NetBackOrder,
    NetDrain,
    NetCauses
  } net_cause_e;

  typedef enum int {
    RefuseStage,
    RefuseStore,
    RefuseQueue,
    RefuseOther,
    RefuseCauses
  } refuse_cause_e;

  localparam string NetName[NetCauses] = '{
      "busy (any pass)",
      "waiting for a group",
      "tie-break rounds",
      "back-pressure, bank conflict",
      "back-pressure, drain between halves",
      "back-pressure, order queue",
      "drain or start of a pass"
  };

  localparam string RefuseName[RefuseCauses] = '{
      "staging half busy",
      "lane store full",
      "group queue full",
      "other"
  };

  longint net_q    [   NetCauses];
  longint refuse_q [RefuseCauses];
  longint halves_q;
  longint write_q  [           3];
  bit     report;

  initial begin
    report = $test$plusargs("stage_counts");
    for (int i = 0; i < NetCauses; i++) net_q[i] = 0;
    for (int i = 0; i < RefuseCauses; i++) refuse_q[i] = 0;
    for (int i = 0; i < 3; i++) write_q[i] = 0;
    halves_q = 0;
  end

  // Network input
  always @(posedge clk_i) begin
    if (rst_ni && active_i) begin
      net_cause_e cause;
      if (net_valid_i) cause = NetBusy;
      else if (finish_i) cause = NetDrain;
      else if (!stage_valid_i) cause = NetGroup;
      else if (!credits_empty_i) cause = long_i ? NetTieBreak : NetDrain;
      else if (long_i && sorting_i) cause = NetTieBreak;
      else if (write_held_i) cause = NetBackHalf;
      else if (write_valid_i && !write_ready_i) cause = NetBackBank;
      else cause = NetBackOrder;
      net_q[cause]++;
      if (stage_issue_i) halves_q++;
    end
  end

  // Input refusals and writes
  always @(posedge clk_i) begin
    if (rst_ni && active_i && !finish_i) begin
      if (rec_valid_i && !rec_ready_i) begin
        if (store_full_i) refuse_q[RefuseStore]++;
        else if (queue_full_i) refuse_q[RefuseQueue]++;
        else if (stage_blocked_i) refuse_q[RefuseStage]++;
        else refuse_q[RefuseOther]++;
      end
    end
    if (rst_ni && active_i) begin
      if (write_held_i) write_q[2]++;
      else if (write_valid_i && write_ready_i) write_q[0]++;
      else if (write_valid_i) write_q[1]++;
    end
  end

  final begin
    if (report) begin
      $display("stage_counts: bitonic network input, cycles of active passes");
      for (int i = 0; i < NetCauses; i++) begin
        $display("stage_counts:   %-40s %12d", NetName[i], net_q[i]);
      end
      $display("stage_counts:   %-40s %12d", "staged halves issued", halves_q);
      $display("stage_counts: bitonic input refusals");
      for (int i = 0; i < RefuseCauses; i++) begin
        $display("stage_counts:   %-40s %12d", RefuseName[i], refuse_q[i]);
      end
      $display("stage_counts: bitonic scratchpad writes");
      $display("stage_counts:   %-40s %12d", "lines written", write_q[0]);
      $display("stage_counts:   %-40s %12d", "bank conflict", write_q[1]);
      $display("stage_counts:   %-40s %12d", "line held for a half", write_q[2]);
    end
  end

endmodule

// =============================================================================
// Merge tree root
// =============================================================================

module opw_tb_stages_merge #(
    parameter int unsigned RootWidth = 4
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 running_i,
    input logic                 from_memory_i,
    input logic                 root_valid_i,
    input logic                 root_ready_i,
    input logic [RootWidth-1:0] root_mask_i,
    input logic                 build_wait_i,
    input logic                 token_valid_i,
    input logic                 read_valid_i,
    input logic                 read_ready_i
);

  typedef enum int {
    RootBusy,
    RootBack,
    RootGroup,
    RootSet,
    RootBank,
    RootOther,
    RootCauses
  } root_cause_e;

  localparam string RootName[RootCauses] = '{
      "busy",
      "output back-pressure",
      "waiting for a group",
      "drain or start between sets",
      "bank conflict on leaf reads",
      "leaves waiting for data"
  };

  longint root_q    [RootCauses];
  longint records_q;
  bit     report;
  bit     merge0;

  // Only the first tree is reported, found by its instance name
  initial begin
    string path;
    path   = $sformatf("%m");
    merge0 = 1'b0;
    for (int i = 0; i + 8 <= path.len(); i++) begin
      if (path.substr(i, i + 7) == "u_merge0") merge0 = 1'b1;
    end
    report = $test$plusargs("stage_counts") && merge0;
    for (int i = 0; i < RootCauses; i++) root_q[i] = 0;
    records_q = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni && running_i && !from_memory_i) begin
      root_cause_e cause;
      if (root_valid_i && root_ready_i) cause = RootBusy;
      else if (root_valid_i) cause = RootBack;
      else if (build_wait_i && !token_valid_i) cause = RootGroup;
      else if (!build_wait_i) cause = RootSet;
      else if (read_valid_i && !read_ready_i) cause = RootBank;
      else cause = RootOther;
      root_q[cause]++;
      if (root_valid_i && root_ready_i) records_q += longint'($countones(root_mask_i));
    end
  end

  final begin
    if (report) begin
      $display("stage_counts: merge0 root output, cycles of run generation");
      for (int i = 0; i < RootCauses; i++) begin
        $display("stage_counts:   %-40s %12d", RootName[i], root_q[i]);
      end
      $display("stage_counts:   %-40s %12d", "records out", records_q);
    end
  end

endmodule

// =============================================================================
// Binds
// =============================================================================

bind opw_bsort opw_tb_stages_bsort u_stages (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .active_i       (u_in.phase_q == 2'd1 || u_in.phase_q == 2'd2),
    .finish_i       (u_in.phase_q == 2'd2),
    .long_i         (long_keys),
    .net_valid_i    (net_in_valid),
    .stage_issue_i  (stage_issue),
    .stage_valid_i  (stage_valid),
    .stage_high_i   (stage_high),
    .credits_empty_i(u_issue.credits_q == '0),
    .sorting_i      (u_refine.state_q != '0),
    .rec_valid_i    (rec_valid_i),
    .rec_ready_i    (rec_ready_o),
    .store_full_i   (u_in.store_used_q >= opw_bsort_pkg::StoreRows),
    .queue_full_i   (!u_in.group_in_ready),
    .stage_blocked_i(!u_in.input_space),
    .write_valid_i  (u_out.out_valid),
    .write_ready_i  (spm_req_ready_i && u_out.out_open),
    .write_held_i   (u_out.out_valid && !u_out.out_open)
);

bind opw_merge opw_tb_stages_merge #(
    .RootWidth(opw_merge_pkg::RootWidth)
) u_stages (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .running_i    (running),
    .from_memory_i(from_memory),
    .root_valid_i (u_tree.root_valid_o),
    .root_ready_i (u_tree.root_ready_i),
    .root_mask_i  (u_tree.root_mask_o),
    .build_wait_i (build_q == 3'd0),
    .token_valid_i(in_token_valid_i),
    .read_valid_i (spm_rd_req_valid_o),
    .read_ready_i (spm_rd_req_ready_i)
);
