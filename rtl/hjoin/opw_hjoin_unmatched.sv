// =============================================================================
// opw_hjoin_unmatched.sv : Unmatched build tuples of a right outer join
// =============================================================================

module opw_hjoin_unmatched
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_sync_ni,
    input  logic                           start_i,
    input  job_id_t                        job_i,
    input  pasid_t                         pasid_i,
    input  addr_t                          chain_base_i,
    input  spm_line_t                      area_base_i,
    input  logic         [ SpmLineWidth:0] area_lines_i,
    input  logic         [BucketWidth-1:0] half_buckets_i,
    input  spm_line_t                      overflow_base_i,
    input  spm_line_t                      bitmap_base_i,
    input  spm_line_t                      meta_line_i,
    input  logic                           kill_i,
    output logic                           done_o,
    output status_e                        status_o,
    output addr_t                          error_addr_o,  // of a chain line in memory
    output slot_beat_t                     stream_o,
    output logic                           stream_valid_o,
    input  logic                           stream_ready_i,
    output spm_req_t     [            1:0] spm_rd_req_o,
    output logic         [            1:0] spm_rd_req_valid_o,
    input  logic         [            1:0] spm_rd_req_ready_i,
    input  spm_rsp_t     [            1:0] spm_rd_rsp_i,
    input  logic         [            1:0] spm_rd_rsp_valid_i,
    output rd_bulk_req_t                   chain_rd_req_o,
    output logic                           chain_rd_req_valid_o,
    input  logic                           chain_rd_req_ready_i,
    input  line_t                          chain_rd_data_i,
    input  logic                           chain_rd_error_i,
    input  logic                           chain_rd_rsp_valid_i,
    output logic                           chain_rd_rsp_ready_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned RspDepth = 8;
  localparam int unsigned BitWidth = $clog2(LineWidth);

  /* verilator lint_off PINCONNECTEMPTY */

  typedef enum logic [2:0] {
    ScanMeta,
    ScanMetaWait,
    ScanLines,
    ScanDrain,
    ScanEop,
    ScanLast,
    ScanDone
  } scan_e;

  scan_e state_q;
  status_e status_q;
  ptr_t chip_lines_q;  // bucket lines and chain lines used on chip
  ptr_t next_q;  // next table line to request, memory lines after the chip lines
  ptr_t total_q;

  // ===========================================================================
  // Requests: table line on port 0, its bitmap line on port 1
  // ===========================================================================

  logic [1:0] port_ready;
  logic [1:0] port_idle;
  logic issue;
  logic in_chip;
  logic [PosWidth-1:0] first_pos;
  spm_line_t table_line;
  spm_line_t bitmap_line;
  logic meta_issue;
  logic chain_ready;

  assign in_chip = next_q < chip_lines_q;
  assign table_line = (next_q < ptr_t'(half_buckets_i) * 2) ? area_base_i + SpmLineWidth'(next_q) :
      overflow_base_i + SpmLineWidth'(next_q - ptr_t'(half_buckets_i) * 2);
  assign first_pos = in_chip ? PosWidth'(table_line - area_base_i) << 2 :
      PosWidth'(32'(area_lines_i) + next_q - chip_lines_q) << 2;
  assign bitmap_line = bitmap_base_i + SpmLineWidth'(first_pos >> BitWidth);
  assign meta_issue = state_q == ScanMeta && port_ready[0];
  assign issue = state_q == ScanLines && next_q < total_q && (&port_ready) &&
      (in_chip || chain_ready);

  spm_line_t [1:0] req_line;
  logic [1:0] req_push;
  logic [1:0] rsp_pop;
  logic [1:0] rsp_valid;
  spm_rsp_t [1:0] rsp_head;
  logic line_pop;
  logic tag_chip;
  logic tag_valid;

  assign req_line[0] = meta_issue ? meta_line_i : table_line;
  assign req_line[1] = bitmap_line;
  assign req_push[0] = meta_issue || (issue && in_chip);
  assign req_push[1] = issue;
  assign rsp_pop[0]  = (line_pop && tag_chip) || (state_q == ScanMetaWait && rsp_valid[0]);
  assign rsp_pop[1]  = line_pop;

  for (genvar p = 0; p < 2; p++) begin : g_port
    opw_hjoin_rdport #(
        .RspDepth(RspDepth)
    ) u_port (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .job_i       (job_i),
        .line_i      (req_line[p]),
        .push_i      (req_push[p]),
        .ready_o     (port_ready[p]),
        .req_o       (spm_rd_req_o[p]),
        .req_valid_o (spm_rd_req_valid_o[p]),
        .req_pop_i   (spm_rd_req_valid_o[p] && spm_rd_req_ready_i[p]),
        .rsp_i       (spm_rd_rsp_i[p]),
        .rsp_push_i  (spm_rd_rsp_valid_i[p]),
        .head_o      (rsp_head[p]),
        .head_valid_o(rsp_valid[p]),
        .head_pop_i  (rsp_pop[p]),
        .idle_o      (port_idle[p])
    );
  end

  // Source of each table line in request order
  opw_fifo #(
      .T    (logic),
      .Depth(RspDepth)
  ) u_tag (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (in_chip),
      .in_valid_i (issue),
      .in_ready_o (),
      .out_data_o (tag_chip),
      .out_valid_o(tag_valid),
      .out_ready_i(line_pop),
      .count_o    ()
  );

  // Chain lines in memory are read one a request, in table order

  opw_fifo #(
      .T    (rd_bulk_req_t),
      .Depth(2)
  ) u_chain_req (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_data_i(
      '{
          addr: chain_base_i + {26'd0, ptr_t'(next_q - chip_lines_q), 6'd0},
          beats: 16'd1,
          pasid: pasid_i,
          job: job_i
      }
      ),
      .in_valid_i(issue && !in_chip),
      .in_ready_o(chain_ready),
      .out_data_o(chain_rd_req_o),
      .out_valid_o(chain_rd_req_valid_o),
      .out_ready_i(chain_rd_req_ready_i),
      .count_o()
  );

  // ===========================================================================
  // Unmatched slots of each line
  // ===========================================================================

  logic line_ready;
  line_t line_data;
  logic line_bad;
  logic out_free;
  slot_beat_t out_q;
  logic out_valid_q;
  logic [SlotsPerLine-1:0] unmatched;

  assign line_data = tag_chip ? rsp_head[0].rdata : chain_rd_data_i;
  assign line_ready = tag_valid && rsp_valid[1] && (tag_chip ? rsp_valid[0] : chain_rd_rsp_valid_i);
  assign line_bad = tag_chip ? rsp_head[0].uncorrectable || rsp_head[1].uncorrectable :
      rsp_head[1].uncorrectable || chain_rd_error_i;
  assign out_free = !out_valid_q || stream_ready_i;
  assign line_pop = line_ready && out_free;
  assign chain_rd_rsp_ready_o = line_pop && !tag_chip;

  logic [BitWidth-1:0] pos_fifo_head;

  opw_fifo #(
      .T    (logic [BitWidth-1:0]),
      .Depth(RspDepth)
  ) u_pos (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (first_pos[BitWidth-1:0]),
      .in_valid_i (issue),
      .in_ready_o (),
      .out_data_o (pos_fifo_head),
      .out_valid_o(),
      .out_ready_i(line_pop),
      .count_o    ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (start_i) begin
      out_valid_q <= 1'b0;
    end else begin
      if (stream_ready_i) out_valid_q <= 1'b0;
      if (line_pop && status_q == StatusOk && !line_bad && unmatched != '0) out_valid_q <= 1'b1;
      if (state_q == ScanEop && out_free) out_valid_q <= 1'b1;
    end
  end

  always_comb begin
    for (int s = 0; s < SlotsPerLine; s++) begin
      unmatched[s] = slot_is_data(get_slot(line_data, s)) &&
          !rsp_head[1].rdata[pos_fifo_head+BitWidth'(s)];
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free) begin
      logic [2:0] n;
      out_q <= '0;
      n = '0;
      if (line_pop) begin
        for (int s = 0; s < SlotsPerLine; s++) begin
          if (unmatched[s]) begin
            out_q.data[n*128+:128] <= {get_slot(line_data, s) [127:64], NoRow};
            n = n + 3'd1;
          end
        end
      end
      out_q.lanes <= n;
      out_q.eop   <= state_q == ScanEop;
    end
  end

  assign stream_o       = out_q;
  assign stream_valid_o = out_valid_q;

  // ===========================================================================
  // Error address
  // ===========================================================================

  // Memory lines are read in order on one read ID, so they arrive in order
  ptr_t memory_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      memory_taken_q <= '0;
      error_addr_o   <= '0;
    end else if (start_i) begin
      memory_taken_q <= '0;
      error_addr_o   <= '0;
    end else if (line_pop && !tag_chip) begin
      memory_taken_q <= memory_taken_q + 1'b1;
      if (line_bad && status_q == StatusOk && !rsp_head[1].uncorrectable) begin
        error_addr_o <= chain_base_i + addr_t'({memory_taken_q, 6'd0});
      end
    end
  end

  // ===========================================================================
  // Pass control
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ScanDone;
      status_q     <= StatusOk;
      chip_lines_q <= '0;
      total_q      <= '0;
      next_q       <= '0;
      done_o       <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (start_i) begin
        state_q  <= ScanMeta;
        status_q <= StatusOk;
        next_q   <= '0;
      end else begin
        if (line_pop && line_bad && status_q == StatusOk) begin
          status_q <= tag_chip || rsp_head[1].uncorrectable ? StatusEccError : StatusMemoryError;
        end
        if (kill_i && state_q != ScanDone) status_q <= StatusAborted;
        unique case (state_q)
          ScanMeta: if (meta_issue) state_q <= ScanMetaWait;
          ScanMetaWait: begin
            if (rsp_valid[0]) begin
              chip_lines_q <= ptr_t'(half_buckets_i) * 2 + rsp_head[0].rdata[31:0];
              total_q <= ptr_t'(half_buckets_i) * 2 + rsp_head[0].rdata[31:0] +
                  rsp_head[0].rdata[63:32];
              state_q <= ScanLines;
              if (rsp_head[0].uncorrectable) status_q <= StatusEccError;
            end
          end
          ScanLines: begin
            if (issue) next_q <= next_q + 1'b1;
            if ((next_q >= total_q && !issue) || status_q != StatusOk) begin
              state_q <= ScanDrain;
            end
          end
          ScanDrain: begin
            if ((&port_idle) && !tag_valid && !out_valid_q && !chain_rd_req_valid_o) begin
              state_q <= status_q == StatusAborted ? ScanDone : ScanEop;
              done_o  <= status_q == StatusAborted;
            end
          end
          ScanEop: begin
            if (out_free) state_q <= ScanLast;
          end
          // Done once the end-of-pass beat has been taken
          ScanLast: begin
            if (stream_ready_i) begin
              state_q <= ScanDone;
              done_o  <= 1'b1;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  assign status_o = status_q;

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  stream_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stream_valid_o && !stream_ready_i |=> stream_valid_o && $stable(
      stream_o
  ));

  line_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_pop |-> tag_valid);
`endif

endmodule
