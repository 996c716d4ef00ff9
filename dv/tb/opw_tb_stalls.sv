// =============================================================================
// opw_tb_stalls.sv : Stall counts of the streams between units
// =============================================================================

module opw_tb_stalls #(
    parameter int unsigned Links = 19
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [Links-1:0] valid_i,
    input logic [Links-1:0] ready_i
);

  // ===========================================================================
  // Link names
  // ===========================================================================

  // Stage of each link, in the order of the valid and ready vectors below
  localparam string Stage[Links] = '{
      "scan",
      "normalizer",
      "normalizer",
      "filter",
      "bitonic network",
      "scratchpad",
      "merge",
      "scratchpad",
      "scratchpad",
      "merge",
      "scratchpad",
      "merge",
      "merge",
      "merge",
      "merge",
      "read port",
      "read port",
      "writes",
      "writes"
  };

  localparam string Name[Links] = '{
      "scan columns to filter",
      "columns into normalizer",
      "normalizer records out",
      "filter records out",
      "records into bitonic network",
      "bitonic scratchpad writes",
      "group tokens into merge0",
      "merge0 scratchpad reads",
      "merge0 scratchpad writes",
      "block tokens into merge1",
      "merge1 scratchpad reads",
      "merge0 output stream",
      "merge1 output stream",
      "merge0 refill requests",
      "merge1 refill requests",
      "AXI AR",
      "AXI R",
      "AXI AW",
      "AXI W"
  };

  // ===========================================================================
  // Counts
  // ===========================================================================

  // Counts run from the first valid of a link to its last transfer, so idle
  // time before and after its pass is left out
  longint moved_q      [Links];
  longint blocked_q    [Links];
  longint starved_q    [Links];
  longint blocked_last [Links];
  longint starved_last [Links];
  bit     seen_q       [Links];
  bit     report;

  initial begin
    string name;
    report = $test$plusargs("stalls") ||
        ($value$plusargs("test=%s", name) && name.substr(0, 4) == "perf_");
    for (int i = 0; i < Links; i++) begin
      moved_q[i]      = 0;
      blocked_q[i]    = 0;
      starved_q[i]    = 0;
      blocked_last[i] = 0;
      starved_last[i] = 0;
      seen_q[i]       = 1'b0;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int i = 0; i < Links; i++) begin
        if (valid_i[i]) seen_q[i] = 1'b1;
        if (seen_q[i]) begin
          if (valid_i[i] && ready_i[i]) begin
            moved_q[i]++;
            blocked_last[i] = blocked_q[i];
            starved_last[i] = starved_q[i];
          end else if (valid_i[i]) begin
            blocked_q[i]++;
          end else begin
            starved_q[i]++;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Report
  // ===========================================================================

  final begin
    if (report) begin
      $display("stalls: cycles of each link from its first valid to its last transfer");
      $display("stalls: %-16s %-30s %12s %12s %12s", "stage", "link", "transfers",
               "not ready", "not valid");
      for (int i = 0; i < Links; i++) begin
        if (moved_q[i] != 0) begin
          $display("stalls: %-16s %-30s %12d %12d %12d", Stage[i], Name[i], moved_q[i],
                   blocked_last[i], starved_last[i]);
        end
      end
    end
  end

endmodule

// Monitor every sort-path stream of the design under test
bind opw_top opw_tb_stalls u_stalls (
    .clk_i  (clk_i),
    .rst_ni (rst_n),
    .valid_i({
      m_axi_wvalid,
      m_axi_awvalid,
      m_axi_rvalid,
      m_axi_arvalid,
      refill_req_valid[1],
      refill_req_valid[0],
      merge1_stream_valid,
      merge0_stream_valid,
      spm_req_valid[opw_pkg::SpmMerge1R],
      merge0_token_valid,
      spm_req_valid[opw_pkg::SpmMerge0W],
      spm_req_valid[opw_pkg::SpmMerge0R],
      half_valid,
      spm_req_valid[opw_pkg::SpmBsortW],
      engine_rec_valid[opw_pkg::RecToBsort],
      kept_valid,
      rec_valid,
      norm_col_valid,
      col_valid
    }),
    .ready_i({
      m_axi_wready,
      m_axi_awready,
      m_axi_rready,
      m_axi_arready,
      refill_req_ready[1],
      refill_req_ready[0],
      stream_ready[opw_pkg::StreamMerge1],
      stream_ready[opw_pkg::StreamMerge0],
      spm_req_ready[opw_pkg::SpmMerge1R],
      merge0_token_ready,
      spm_req_ready[opw_pkg::SpmMerge0W],
      spm_req_ready[opw_pkg::SpmMerge0R],
      half_ready,
      spm_req_ready[opw_pkg::SpmBsortW],
      engine_rec_ready[opw_pkg::RecToBsort],
      kept_ready,
      rec_ready,
      norm_col_ready,
      col_ready
    })
);
