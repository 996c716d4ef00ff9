// =============================================================================
// fv_wr_port.sv : Formal wrapper of the opw_wr_port release fence
// =============================================================================

module fv_wr_port
  import opw_pkg::*;
#(
    parameter int unsigned Outstanding = 2
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic            aw_ready_i,
    input logic            w_ready_i,
    input logic            b_valid_i,
    input logic      [1:0] b_resp_i,
    input wr_burst_t       burst_head_i,
    input logic            burst_accept_i,
    input job_id_t         burst_accept_job_i,
    input wr_beat_t        burst_beat_i,
    input logic            burst_beat_valid_i,
    input cmpl_req_t       cmpl_req_i,
    input logic            cmpl_req_valid_i,
    input logic            err_ready_i,
    input job_mask_t       job_kill_i
);

  // The port leaves reset through its own pipeline, so the model follows the
  // same release
  logic rst_unit_n;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_unit_n)
  );

  localparam opw_cfg_t Cfg = '{
      NumQueues: 2,
      NumJobs: 2,
      SpmBankLines: 256,
      RdOutstanding: 2,
      RdRobBeats: 16,
      RdFetchPool: 1,
      RdScanCap: 2,
      RdRefillCap: 2,
      WrOutstanding: Outstanding,
      ErrLogDepth: 2,
      MergeLeaves: 2,
      SignalPollCycles: 4,
      FetchBackoff: 4
  };

  // AXI IDs of the completion and burst sources
  localparam axi_id_t IdCmpl = axi_id_t'(NumStreams + WrCtrlClients);
  localparam axi_id_t IdBurst = axi_id_t'(NumStreams + WrCtrlClients + 1);

  // Deep enough for every accepted burst and every write on the port
  localparam int unsigned QueueDepth = 3;
  localparam int unsigned SlaveDepth = Outstanding;
  localparam int unsigned CountWidth = 3;

  axi_ax_t                    aw;
  logic                       aw_valid;
  logic                       b_ready;
  axi_b_t                     b;
  wr_burst_t                  burst_head;
  logic                       burst_head_valid;
  logic                       burst_pop;
  logic                       cmpl_req_ready;

  // Environment queues
  axi_id_t                    slave_id_q       [SlaveDepth];
  job_id_t                    slave_job_q      [SlaveDepth];
  logic      [CountWidth-1:0] slave_count_q;
  job_id_t                    burst_job_q      [QueueDepth];
  logic      [CountWidth-1:0] burst_count_q;
  job_id_t                    record_q         [         2];
  logic      [CountWidth-1:0] record_count_q;

  assign b = '{id: slave_id_q[0], resp: b_resp_i};

  opw_wr_port #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i               (clk_i),
      .rst_sync_ni         (rst_ni),
      .aw_o                (aw),
      .aw_valid_o          (aw_valid),
      .aw_ready_i          (aw_ready_i),
      .w_o                 (),
      .w_valid_o           (),
      .w_ready_i           (w_ready_i),
      .b_i                 (b),
      .b_valid_i           (b_valid_i),
      .b_ready_o           (b_ready),
      .stream_addr_i       ('0),
      .stream_beats_i      ('0),
      .stream_burst_valid_i('0),
      .stream_burst_take_o (),
      .stream_wdata_i      ('0),
      .stream_wstrb_i      ('0),
      .stream_wvalid_i     ('0),
      .stream_wtake_o      (),
      .stream_b_done_o     (),
      .b_error_o           (),
      .stream_job_i        ('0),
      .stream_pasid_i      ('0),
      .stream_busy_i       ('0),
      .stream_load_job_i   ('0),
      .stream_load_wait_i  ('0),
      .ctrl_head_i         ('0),
      .ctrl_head_valid_i   ('0),
      .ctrl_pop_o          (),
      .ctrl_meta_ready_i   ('1),
      .ctrl_meta_i         ('0),
      .ctrl_b_pop_o        (),
      .ctrl_counted_i      ('0),
      .ctrl_accept_job_i   ('0),
      .chain_beats_i       (5'd1),
      .chain_b_beats_i     (5'd1),
      .chain_beat_i        ('0),
      .chain_beat_strb_i   ('0),
      .chain_beat_valid_i  (1'b0),
      .chain_beat_pop_o    (),
      .burst_head_i        (burst_head),
      .burst_head_valid_i  (burst_head_valid),
      .burst_pop_o         (burst_pop),
      .burst_accept_i      (burst_accept_i),
      .burst_accept_job_i  (burst_accept_job_i),
      .burst_beat_i        (burst_beat_i),
      .burst_beat_valid_i  (burst_beat_valid_i),
      .burst_beat_pop_o    (),
      .cmpl_req_i          (cmpl_req_i),
      .cmpl_req_valid_i    (cmpl_req_valid_i),
      .cmpl_req_ready_o    (cmpl_req_ready),
      .cmpl_rsp_o          (),
      .cmpl_rsp_valid_o    (),
      .signal_note_o       (),
      .signal_note_valid_o (),
      .job_busy_o          (),
      .err_o               (),
      .err_valid_o         (),
      .err_ready_i         (err_ready_i),
      .job_kill_next_i     (job_kill_i),
      .beat_o              ()
  );

  // ===========================================================================
  // Burst client queue
  // ===========================================================================

  job_id_t                  client_q       [QueueDepth];
  logic    [CountWidth-1:0] client_count_q;

  assign burst_head_valid = client_count_q != '0;

  always_comb begin
    burst_head     = burst_head_i;
    burst_head.job = client_q[0];
  end

  always_ff @(posedge clk_i or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      client_count_q <= '0;
    end else begin
      client_count_q <= client_count_q + CountWidth'(burst_accept_i) - CountWidth'(burst_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < QueueDepth; i++) begin
      if (burst_pop) client_q[i] <= (i + 1 < QueueDepth) ? client_q[i+1] : client_q[i];
    end
    if (burst_accept_i) begin
      client_q[32'(client_count_q)-32'(burst_pop)] <= burst_accept_job_i;
    end
  end

  // ===========================================================================
  // Write slave
  // ===========================================================================

  // B responses return in AW order, which is legal for every ID
  logic    aw_take;
  logic    b_take;
  job_id_t aw_job;

  assign aw_take = aw_valid && aw_ready_i;
  assign b_take  = b_valid_i && b_ready;
  assign aw_job  = (aw.id == IdCmpl) ? record_q[0] : burst_job_q[0];

  always_ff @(posedge clk_i or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      slave_count_q <= '0;
    end else begin
      slave_count_q <= slave_count_q + CountWidth'(aw_take) - CountWidth'(b_take);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SlaveDepth; i++) begin
      if (b_take) begin
        slave_id_q[i]  <= (i + 1 < SlaveDepth) ? slave_id_q[i+1] : slave_id_q[i];
        slave_job_q[i] <= (i + 1 < SlaveDepth) ? slave_job_q[i+1] : slave_job_q[i];
      end
    end
    if (aw_take) begin
      slave_id_q[32'(slave_count_q)-32'(b_take)]  <= aw.id;
      slave_job_q[32'(slave_count_q)-32'(b_take)] <= aw_job;
    end
  end

  // ===========================================================================
  // Bursts granted and records requested, in order
  // ===========================================================================

  logic burst_aw;
  logic record_aw;
  logic record_in;

  assign burst_aw  = aw_take && aw.id == IdBurst;
  assign record_aw = aw_take && aw.id == IdCmpl;
  assign record_in = cmpl_req_valid_i && cmpl_req_ready;

  always_ff @(posedge clk_i or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      burst_count_q  <= '0;
      record_count_q <= '0;
    end else begin
      burst_count_q  <= burst_count_q + CountWidth'(burst_pop) - CountWidth'(burst_aw);
      record_count_q <= record_count_q + CountWidth'(record_in) - CountWidth'(record_aw);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < QueueDepth; i++) begin
      if (burst_aw) burst_job_q[i] <= (i + 1 < QueueDepth) ? burst_job_q[i+1] : burst_job_q[i];
    end
    if (burst_pop) burst_job_q[32'(burst_count_q)-32'(burst_aw)] <= client_q[0];
    if (record_aw) record_q[0] <= record_q[1];
    if (record_in) record_q[32'(record_count_q)-32'(record_aw)] <= cmpl_req_i.job;
  end

  // ===========================================================================
  // Reference count of unanswered burst writes a job
  // ===========================================================================

  logic [Cfg.NumJobs-1:0][CountWidth-1:0] pending_q;
  logic                                   burst_b;

  assign burst_b = b_take && slave_id_q[0] == IdBurst;

  always_ff @(posedge clk_i or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      pending_q <= '0;
    end else begin
      for (int j = 0; j < Cfg.NumJobs; j++) begin
        pending_q[j] <= pending_q[j]
            + CountWidth'(burst_accept_i && burst_accept_job_i == job_id_t'(j))
            - CountWidth'(burst_b && slave_job_q[0] == job_id_t'(j));
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic record_held;
  logic accept_ok;

  // A job accepts no further write once its record is requested
  assign record_held = record_count_q != '0;
  assign accept_ok = !burst_accept_i
      || !(record_held && burst_accept_job_i == record_q[0])
      && !(record_count_q == CountWidth'(2) && burst_accept_job_i == record_q[1])
      && !(record_in && burst_accept_job_i == cmpl_req_i.job);

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

`ifdef FORMAL
  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  always_comb begin
    if (rst_unit_n && !first_q) begin
      assume (!burst_accept_i || 32'(client_count_q) < QueueDepth - 1);
      assume (!b_valid_i || slave_count_q != '0);
      assume (burst_head_i.beats != '0 && burst_head_i.beats <= 5'd16);
      assume (accept_ok);

      // Job IDs are held to the two of the configuration to keep the proof
      // short. Two jobs still show that one job's writes do not hold back
      // another job's record.
      assume (32'(burst_accept_job_i) < Cfg.NumJobs && 32'(cmpl_req_i.job) < Cfg.NumJobs);
    end
  end

  always_comb begin
    if (rst_unit_n && !first_q) begin
      record_fenced : assert (!(aw_valid && aw.id == IdCmpl) || pending_q[record_q[0]] == '0);
      record_known : assert (!(aw_valid && aw.id == IdCmpl) || record_held);
    end
  end
`else
  record_fenced :
  assert property (@(posedge clk_i) disable iff (!rst_unit_n)
      !(aw_valid && aw.id == IdCmpl) || pending_q[record_q[0]] == '0);
  record_known :
  assert property (@(posedge clk_i) disable iff (!rst_unit_n)
      !(aw_valid && aw.id == IdCmpl) || record_held);
`endif

endmodule
