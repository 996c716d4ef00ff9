// =============================================================================
// opw_hjoin_probe.sv : Four-lane probe with in-order retirement
// =============================================================================

module opw_hjoin_probe
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_sync_ni,
    input  logic                          start_i,
    input  job_id_t                       job_i,
    input  pasid_t                        pasid_i,
    input  addr_t                         chain_base_i,
    input  spm_line_t                     area_base_i,
    input  logic         [SpmLineWidth:0] area_lines_i,
    input  spm_line_t                     bitmap_base_i,
    input  join_type_e                    join_type_i,
    input  logic                          long_i,                // keys over 8 bytes
    input  spm_line_t                     tuple_base_i,
    input  logic         [           2:0] slot_lanes_i,
    input  logic         [         511:0] key_i,                 // key bytes 8 to 71
    input  logic                          key_push_i,
    output logic                          key_room_o,
    input  logic                          kill_i,
    input  hj_key_t      [     Lanes-1:0] in_i,
    input  logic         [     Lanes-1:0] in_valid_i,
    input  logic         [     Lanes-1:0] in_bloom_i,
    output logic                          in_ready_o,
    input  logic                          in_done_i,
    output logic                          done_o,
    output status_e                       status_o,
    output addr_t                         error_addr_o,  // of a used chain line
    output slot_beat_t                    stream_o,
    output logic                          stream_valid_o,
    input  logic                          stream_ready_i,
    output spm_req_t     [   2*Lanes-1:0] spm_rd_req_o,
    output logic         [   2*Lanes-1:0] spm_rd_req_valid_o,
    input  logic         [   2*Lanes-1:0] spm_rd_req_ready_i,
    input  spm_rsp_t     [   2*Lanes-1:0] spm_rd_rsp_i,
    input  logic         [   2*Lanes-1:0] spm_rd_rsp_valid_i,
    output spm_req_t                      spm_wr_req_o,
    output logic                          spm_wr_req_valid_o,
    input  logic                          spm_wr_req_ready_i,
    output rd_bulk_req_t                  chain_rd_req_o,
    output logic                          chain_rd_req_valid_o,
    input  logic                          chain_rd_req_ready_i,
    input  line_t                         chain_rd_data_i,
    input  logic                          chain_rd_error_i,
    input  logic                          chain_rd_rsp_valid_i,
    output logic                          chain_rd_rsp_ready_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned WalkPort = ProbePorts - 1;
  localparam int unsigned WalkVerifyPort = 2;
  localparam int unsigned VerifyPort = 4;

  logic stop_q;
  status_e status_q;
  logic running_q;
  logic eop_q;

  // ===========================================================================
  // Dispatch, bucket reads and compare
  // ===========================================================================

  logic dispatch;
  probe_group_t head;
  logic head_valid;
  logic head_pop;
  spm_rsp_t [ProbePorts-1:0] rsp_head;
  logic [Lanes-1:0][2*SlotsPerLine-1:0] lane_match;
  link_t [ProbePorts-1:0] port_link;
  logic [Lanes-1:0][1:0] lane_walk;
  logic head_ready;
  logic head_ecc;
  logic read_idle;
  spm_line_t walk_line;
  logic walk_valid;
  logic walk_ready;
  logic walk_rsp_valid;
  spm_line_t mark_line;
  logic mark_valid;
  logic mark_ready;
  logic mark_rsp_valid;
  spm_req_t [3:0] verify_req;
  logic [3:0] verify_req_valid;
  spm_line_t [ProbePorts-1:0] port_line;
  logic [ProbePorts-1:0] port_push;
  logic [ProbePorts-1:0] port_ready;
  logic [ProbePorts-1:0] port_rsp_valid;
  logic [ProbePorts-1:0] port_pop;

  opw_hjoin_probe_read u_read (
      .clk_i           (clk_i),
      .rst_sync_ni     (rst_sync_ni),
      .go_i            (running_q && !stop_q),
      .in_i            (in_i),
      .in_valid_i      (in_valid_i),
      .in_bloom_i      (in_bloom_i),
      .dispatch_o      (dispatch),
      .head_o          (head),
      .head_valid_o    (head_valid),
      .head_pop_i      (head_pop),
      .lane_match_o    (lane_match),
      .port_link_o     (port_link),
      .lane_walk_o     (lane_walk),
      .head_ready_o    (head_ready),
      .head_ecc_o      (head_ecc),
      .port_line_o     (port_line),
      .port_push_o     (port_push),
      .port_ready_i    (port_ready),
      .port_rsp_i      (rsp_head),
      .port_rsp_valid_i(port_rsp_valid),
      .port_pop_o      (port_pop)
  );

  // The read ports are split into two halves, each a layout unit. The upper
  // half also holds the port that the walker and the match-bit reads share,
  // and the lower half drives its side outputs low.
  localparam int unsigned HalfPorts = ProbePorts / 2;

  logic [1:0] ports_idle;
  logic [1:0] walk_ready_half;
  logic [1:0] walk_rsp_valid_half;
  logic [1:0] mark_ready_half;
  logic [1:0] mark_rsp_valid_half;

  for (genvar h = 0; h < 2; h++) begin : g_ports
    opw_hjoin_probe_ports #(
        .First(h * HalfPorts)
    ) u_ports (
        .clk_i             (clk_i),
        .rst_sync_ni       (rst_sync_ni),
        .job_i             (job_i),
        .long_i            (long_i),
        .line_i            (port_line[h*HalfPorts+:HalfPorts]),
        .push_i            (port_push[h*HalfPorts+:HalfPorts]),
        .ready_o           (port_ready[h*HalfPorts+:HalfPorts]),
        .rsp_head_o        (rsp_head[h*HalfPorts+:HalfPorts]),
        .rsp_head_valid_o  (port_rsp_valid[h*HalfPorts+:HalfPorts]),
        .rsp_pop_i         (port_pop[h*HalfPorts+:HalfPorts]),
        .idle_o            (ports_idle[h]),
        .walk_line_i       (walk_line),
        .walk_valid_i      (walk_valid),
        .walk_ready_o      (walk_ready_half[h]),
        .walk_rsp_valid_o  (walk_rsp_valid_half[h]),
        .mark_line_i       (mark_line),
        .mark_valid_i      (mark_valid),
        .mark_ready_o      (mark_ready_half[h]),
        .mark_rsp_valid_o  (mark_rsp_valid_half[h]),
        .verify_req_i      (verify_req[2*h+:2]),
        .verify_req_valid_i(verify_req_valid[2*h+:2]),
        .spm_rd_req_o      (spm_rd_req_o[h*HalfPorts+:HalfPorts]),
        .spm_rd_req_valid_o(spm_rd_req_valid_o[h*HalfPorts+:HalfPorts]),
        .spm_rd_req_ready_i(spm_rd_req_ready_i[h*HalfPorts+:HalfPorts]),
        .spm_rd_rsp_i      (spm_rd_rsp_i[h*HalfPorts+:HalfPorts]),
        .spm_rd_rsp_valid_i(spm_rd_rsp_valid_i[h*HalfPorts+:HalfPorts])
    );
  end

  assign read_idle      = ports_idle == '1;
  assign walk_ready     = |walk_ready_half;
  assign walk_rsp_valid = |walk_rsp_valid_half;
  assign mark_ready     = |mark_ready_half;
  assign mark_rsp_valid = |mark_rsp_valid_half;

  assign in_ready_o     = dispatch || (stop_q && running_q);

  // ===========================================================================
  // Full-key compare of long keys
  // ===========================================================================

  logic confirm_take;
  probe_confirm_t confirm_head;
  logic confirm_valid;
  logic confirm_pop;
  logic confirm_complete;
  logic [2*SlotsPerLine-1:0] equal;
  logic [2*SlotsPerLine-1:0][63:0] equal_row;
  logic [511:0] walk_key;
  logic verify_bad;
  logic verify_idle;

  opw_hjoin_probe_confirm u_confirm (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_sync_ni),
      .start_i           (start_i),
      .job_i             (job_i),
      .long_i            (long_i),
      .stop_i            (stop_q),
      .tuple_base_i      (tuple_base_i),
      .slot_lanes_i      (slot_lanes_i),
      .key_i             (key_i),
      .key_push_i        (key_push_i),
      .key_room_o        (key_room_o),
      .head_i            (head),
      .rsp_head_i        (rsp_head),
      .match_i           (lane_match[0]),
      .walk_i            (lane_walk[0]),
      .link_i            (port_link),
      .head_ready_i      (head_ready),
      .head_ecc_i        (head_ecc),
      .take_o            (confirm_take),
      .confirm_o         (confirm_head),
      .confirm_valid_o   (confirm_valid),
      .confirm_pop_i     (confirm_pop),
      .complete_o        (confirm_complete),
      .equal_o           (equal),
      .equal_row_o       (equal_row),
      .walk_key_o        (walk_key),
      .bad_o             (verify_bad),
      .idle_o            (verify_idle),
      .spm_rd_req_o      (verify_req[3:2]),
      .spm_rd_req_valid_o(verify_req_valid[3:2]),
      .spm_rd_req_ready_i(spm_rd_req_ready_i[VerifyPort+:2]),
      .spm_rd_rsp_i      (spm_rd_rsp_i[VerifyPort+:2]),
      .spm_rd_rsp_valid_i(spm_rd_rsp_valid_i[VerifyPort+:2])
  );

  // ===========================================================================
  // Emission in probe order
  // ===========================================================================

  logic load;
  logic load_ecc;
  logic quiet;
  logic mark_idle;
  logic mark_flush;
  logic emit_ecc;
  logic walk_mem;
  ptr_t walk_error_line;
  logic walk_bad;
  logic walk_idle;
  logic out_free;

  opw_hjoin_probe_emit u_emit (
      .clk_i               (clk_i),
      .rst_sync_ni         (rst_sync_ni),
      .start_i             (start_i),
      .job_i               (job_i),
      .pasid_i             (pasid_i),
      .chain_base_i        (chain_base_i),
      .area_base_i         (area_base_i),
      .area_lines_i        (area_lines_i),
      .bitmap_base_i       (bitmap_base_i),
      .join_type_i         (join_type_i),
      .long_i              (long_i),
      .tuple_base_i        (tuple_base_i),
      .slot_lanes_i        (slot_lanes_i),
      .kill_i              (kill_i),
      .stop_i              (stop_q),
      .eop_i               (eop_q),
      .mark_flush_i        (mark_flush),
      .probes_done_i       (in_done_i && !head_valid),
      .head_i              (head),
      .rsp_head_i          (rsp_head),
      .lane_match_i        (lane_match),
      .port_link_i         (port_link),
      .lane_walk_i         (lane_walk),
      .head_ready_i        (head_ready),
      .head_ecc_i          (head_ecc),
      .confirm_i           (confirm_head),
      .complete_i          (confirm_complete),
      .equal_i             (equal),
      .equal_row_i         (equal_row),
      .walk_key_i          (walk_key),
      .load_o              (load),
      .load_ecc_o          (load_ecc),
      .quiet_o             (quiet),
      .mark_idle_o         (mark_idle),
      .ecc_error_o         (emit_ecc),
      .mem_error_o         (walk_mem),
      .mem_error_line_o    (walk_error_line),
      .bad_o               (walk_bad),
      .idle_o              (walk_idle),
      .out_free_o          (out_free),
      .stream_o            (stream_o),
      .stream_valid_o      (stream_valid_o),
      .stream_ready_i      (stream_ready_i),
      .walk_line_o         (walk_line),
      .walk_valid_o        (walk_valid),
      .walk_ready_i        (walk_ready),
      .walk_rsp_valid_i    (walk_rsp_valid),
      .mark_line_o         (mark_line),
      .mark_valid_o        (mark_valid),
      .mark_ready_i        (mark_ready),
      .mark_rsp_valid_i    (mark_rsp_valid),
      .side_rsp_i          (spm_rd_rsp_i[WalkPort]),
      .spm_wr_req_o        (spm_wr_req_o),
      .spm_wr_req_valid_o  (spm_wr_req_valid_o),
      .spm_wr_req_ready_i  (spm_wr_req_ready_i),
      .spm_rd_req_o        (verify_req[1:0]),
      .spm_rd_req_valid_o  (verify_req_valid[1:0]),
      .spm_rd_req_ready_i  (spm_rd_req_ready_i[WalkVerifyPort+:2]),
      .spm_rd_rsp_i        (spm_rd_rsp_i[WalkVerifyPort+:2]),
      .spm_rd_rsp_valid_i  (spm_rd_rsp_valid_i[WalkVerifyPort+:2]),
      .chain_rd_req_o      (chain_rd_req_o),
      .chain_rd_req_valid_o(chain_rd_req_valid_o),
      .chain_rd_req_ready_i(chain_rd_req_ready_i),
      .chain_rd_data_i     (chain_rd_data_i),
      .chain_rd_error_i    (chain_rd_error_i),
      .chain_rd_rsp_valid_i(chain_rd_rsp_valid_i),
      .chain_rd_rsp_ready_o(chain_rd_rsp_ready_o)
  );

  // Short keys leave the window when loaded, long keys when their compares
  // are issued
  assign confirm_pop = long_i && load;
  assign head_pop    = long_i ? confirm_take : load;

  // ===========================================================================
  // Pass control
  // ===========================================================================

  logic drained;
  logic eop_sent_q;

  always_comb begin
    mark_flush = running_q && !head_valid && !confirm_valid && quiet;
    drained = mark_flush && mark_idle && !stream_valid_o && !eop_q && read_idle;
    if (!verify_idle || !walk_idle) drained = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      stop_q    <= 1'b0;
      status_q  <= StatusOk;
      eop_q     <= 1'b0;
      done_o    <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (start_i) begin
        running_q <= 1'b1;
        stop_q    <= 1'b0;
        status_q  <= StatusOk;
        eop_q     <= 1'b0;
      end else if (running_q) begin
        if (!stop_q && load_ecc) begin
          stop_q   <= 1'b1;
          status_q <= StatusEccError;
        end
        if (!stop_q && emit_ecc) begin
          stop_q   <= 1'b1;
          status_q <= StatusEccError;
        end
        if (!stop_q && long_i && (verify_bad || walk_bad)) begin
          stop_q   <= 1'b1;
          status_q <= StatusEccError;
        end
        if (!stop_q && walk_mem) begin
          stop_q   <= 1'b1;
          status_q <= StatusMemoryError;
        end
        if (kill_i) begin
          stop_q   <= 1'b1;
          status_q <= StatusAborted;
        end
        if (eop_q && out_free) eop_q <= 1'b0;
        if (drained && (in_done_i || status_q == StatusAborted)) begin
          if (status_q == StatusAborted || eop_sent_q) begin
            running_q <= 1'b0;
            done_o    <= 1'b1;
          end else begin
            eop_q <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eop_sent_q <= 1'b0;
    end else if (start_i) begin
      eop_sent_q <= 1'b0;
    end else if (eop_q && out_free) begin
      eop_sent_q <= 1'b1;
    end
  end

  assign status_o = status_q;

  // Error address of the chain line whose error ends the probe
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_addr_o <= '0;
    end else if (start_i) begin
      error_addr_o <= '0;
    end else if (running_q && !stop_q && walk_mem) begin
      error_addr_o <= chain_base_i + addr_t'({walk_error_line, 6'd0});
    end
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> !running_q);

  stop_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_q && !start_i |=> stop_q);

  end_of_pass_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eop_q |-> !eop_sent_q);
`endif

endmodule
