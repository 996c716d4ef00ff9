// =============================================================================
// opw_hjoin_build_write.sv : Build line writes and pass control
// =============================================================================

module opw_hjoin_build_write
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_sync_ni,
    input  logic                              start_i,
    input  job_id_t                           job_i,
    input  pasid_t                            pasid_i,
    input  addr_t                             chain_base_i,
    input  spm_line_t                         area_base_i,
    // Only the bucket count, bitmap and meta line are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hj_layout_t                        layout_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              no_room_i,
    input  logic                              kill_i,
    input  logic                              in_done_i,
    output logic                              done_o,
    output status_e                           status_o,
    output logic                              run_o,
    output logic                              stop_o,
    output seq_t                              done_seq_o,
    input  logic                              read_idle_i,
    input  logic                              slot_busy_i,
    input  logic                              ecc_error_i,
    input  logic                              overflow_i,
    input  hj_build_write_t                   write_i,
    input  logic                              write_push_i,
    output logic [$clog2(BuildWriteDepth+1)-1:0] write_count_o,
    input  logic                              flush_left_i,
    input  ptr_t                              flush_line_i,
    input  line_t                             flush_data_i,
    output logic                              flush_go_o,
    input  ptr_t                              memory_used_i,
    input  logic [SpmLineWidth:0]             overflow_used_i,
    output spm_req_t                          spm_wr_req_o,
    output logic                              spm_wr_req_valid_o,
    input  logic                              spm_wr_req_ready_i,
    output wr_ctrl_req_t                      chain_wr_req_o,
    output logic                              chain_wr_req_valid_o,
    input  logic                              chain_wr_req_ready_i,
    input  logic                              chain_wr_rsp_valid_i,
    output logic                              chain_wr_rsp_ready_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned OwedWidth = $clog2(WrChainLines + 1);

  /* verilator lint_off PINCONNECTEMPTY */

  typedef enum logic [2:0] {
    PhaseIdle,
    PhaseInit,
    PhaseRun,
    PhaseFlush,
    PhaseMeta
  } phase_e;

  phase_e phase_q;
  logic stop_q;
  status_e status_q;
  seq_t done_seq_q;
  logic [SpmLineWidth:0] init_count_q;
  logic [SpmLineWidth:0] bucket_lines;

  assign bucket_lines = (SpmLineWidth + 1)'({layout_i.half_buckets, 1'b0});

  // ===========================================================================
  // Write queue
  // ===========================================================================

  hj_build_write_t write_head;
  logic write_valid;
  logic write_pop;
  logic bucket_sent_q;
  logic [OwedWidth-1:0] owed_q;
  logic bucket_go;
  logic chain_go;

  opw_fifo #(
      .T    (hj_build_write_t),
      .Depth(BuildWriteDepth)
  ) u_write (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (write_i),
      .in_valid_i (write_push_i),
      .in_ready_o (),
      .out_data_o (write_head),
      .out_valid_o(write_valid),
      .out_ready_i(write_pop),
      .count_o    (write_count_o)
  );

  // Bucket line first, then the chain line
  logic init_go;
  logic need_bucket;
  logic need_chain;

  assign need_bucket = write_valid && write_head.has_bucket && !bucket_sent_q;
  assign need_chain  = write_valid && write_head.has_chain;
  assign init_go     = phase_q == PhaseInit;

  always_comb begin
    ptr_t  chain_line;
    line_t chain_data;
    spm_wr_req_valid_o   = 1'b0;
    spm_wr_req_o         = '{write: 1'b1, line: '0, wdata: EmptyLine, job: job_i};
    chain_wr_req_valid_o = 1'b0;
    chain_line           = write_head.chain_link.line;
    chain_data           = write_head.chain_data;
    if (init_go) begin
      spm_wr_req_valid_o = 1'b1;
      spm_wr_req_o.line  = area_base_i + SpmLineWidth'(init_count_q);
      if (init_count_q >= bucket_lines) begin
        spm_wr_req_o.line  = layout_i.bitmap_base + SpmLineWidth'(init_count_q - bucket_lines);
        spm_wr_req_o.wdata = '0;
      end
    end else if (phase_q == PhaseMeta) begin
      spm_wr_req_valid_o = 1'b1;
      spm_wr_req_o.line  = layout_i.meta_line;
      spm_wr_req_o.wdata = LineWidth'({memory_used_i, ptr_t'(overflow_used_i)});
    end else if (phase_q == PhaseFlush) begin
      chain_wr_req_valid_o = !stop_q && flush_left_i;
      chain_line           = flush_line_i;
      chain_data           = flush_data_i;
    end else if (need_bucket) begin
      spm_wr_req_valid_o = 1'b1;
      spm_wr_req_o.line  = write_head.bucket_line;
      spm_wr_req_o.wdata = write_head.bucket_data;
    end else if (need_chain && !write_head.chain_link.memory) begin
      spm_wr_req_valid_o = 1'b1;
      spm_wr_req_o.line  = SpmLineWidth'(write_head.chain_link.line);
      spm_wr_req_o.wdata = write_head.chain_data;
    end else if (need_chain) begin
      chain_wr_req_valid_o = 1'b1;
    end
    chain_wr_req_o = '{
        addr: chain_base_i + {26'd0, chain_line, 6'd0},
        data: chain_data,
        strb: '1,
        pasid: pasid_i,
        job: job_i,
        job_write: 1'b1,
        tag: '0
    };
  end

  logic write_phase;

  assign write_phase = phase_q == PhaseRun;
  assign bucket_go = write_phase && need_bucket && spm_wr_req_ready_i;
  assign chain_go = write_phase && need_chain && !need_bucket &&
      (write_head.chain_link.memory ? chain_wr_req_ready_i : spm_wr_req_ready_i);
  assign write_pop = write_phase && write_valid && !(need_bucket && !bucket_go) &&
      (!write_head.has_chain || chain_go);
  assign chain_wr_rsp_ready_o = 1'b1;
  assign flush_go_o = phase_q == PhaseFlush && !stop_q && flush_left_i && chain_wr_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bucket_sent_q <= 1'b0;
      owed_q        <= '0;
    end else begin
      if (write_pop) bucket_sent_q <= 1'b0;
      else if (bucket_go) bucket_sent_q <= 1'b1;
      owed_q <= owed_q + OwedWidth'(chain_wr_req_valid_o && chain_wr_req_ready_i) -
          OwedWidth'(chain_wr_rsp_valid_i);
    end
  end

  // ===========================================================================
  // Pass control
  // ===========================================================================

  logic idle_inside;
  assign idle_inside = read_idle_i && !slot_busy_i && !write_valid && owed_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= PhaseIdle;
      stop_q       <= 1'b0;
      status_q     <= StatusOk;
      done_seq_q   <= '0;
      init_count_q <= '0;
      done_o       <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (start_i) begin
        phase_q      <= PhaseInit;
        stop_q       <= no_room_i;
        status_q     <= no_room_i ? StatusScratchOverflow : StatusOk;
        done_seq_q   <= '0;
        init_count_q <= '0;
      end else begin
        if (init_go && spm_wr_req_ready_i) begin
          init_count_q <= init_count_q + 1'b1;
          if (init_count_q + 1'b1 == bucket_lines + layout_i.bitmap_lines || stop_q) begin
            phase_q <= PhaseRun;
          end
        end
        if (write_pop) done_seq_q <= done_seq_q + 1'b1;
        if (!stop_q && ecc_error_i) begin
          stop_q   <= 1'b1;
          status_q <= StatusEccError;
        end else if (!stop_q && overflow_i) begin
          stop_q   <= 1'b1;
          status_q <= StatusScratchOverflow;
        end
        if (kill_i && phase_q != PhaseIdle) begin
          stop_q   <= 1'b1;
          status_q <= StatusAborted;
        end
        if (phase_q == PhaseRun && idle_inside &&
            (in_done_i || (stop_q && status_q == StatusAborted))) begin
          if (flush_left_i && !stop_q) begin
            phase_q <= PhaseFlush;
          end else if (layout_i.bitmap_lines != '0 && !stop_q) begin
            phase_q <= PhaseMeta;
          end else begin
            phase_q <= PhaseIdle;
            done_o  <= 1'b1;
          end
        end

        // The probe reads chain lines only after their B responses
        if (phase_q == PhaseFlush && (stop_q || !flush_left_i) && owed_q == '0) begin
          if (layout_i.bitmap_lines != '0 && !stop_q) begin
            phase_q <= PhaseMeta;
          end else begin
            phase_q <= PhaseIdle;
            done_o  <= 1'b1;
          end
        end
        if (phase_q == PhaseMeta && spm_wr_req_ready_i) begin
          phase_q <= PhaseIdle;
          done_o  <= 1'b1;
        end
      end
    end
  end

  assign status_o   = status_q;
  assign run_o      = phase_q == PhaseRun;
  assign stop_o     = stop_q;
  assign done_seq_o = done_seq_q;

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  write_fifo_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_push_i |-> 32'(write_count_o) < BuildWriteDepth);

  flush_after_input :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase_q == PhaseFlush |-> read_idle_i && !slot_busy_i && !write_valid);

  spm_write_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spm_wr_req_valid_o && !spm_wr_req_ready_i |=> spm_wr_req_valid_o && $stable(
      spm_wr_req_o
  ));

  chain_write_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chain_wr_req_valid_o && !chain_wr_req_ready_i |=> chain_wr_req_valid_o &&
      $stable(
      chain_wr_req_o
  ));

  chain_owed_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(owed_q == '0 && chain_wr_rsp_valid_i));
`endif

endmodule
