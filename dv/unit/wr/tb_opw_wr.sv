// =============================================================================
// tb_opw_wr.sv : Self-checking unit testbench of opw_wr
// =============================================================================

module tb_opw_wr;
  import opw_pkg::*;

  localparam int unsigned Seed = 32'h0dba_0002;
  localparam longint unsigned Watchdog = 64'd2_000_000;

  int unsigned seed;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  axi_ax_t                         aw;
  logic                            aw_valid;
  logic                            aw_ready;
  axi_w_t                          w;
  logic                            w_valid;
  logic                            w_ready;
  axi_b_t                          b;
  logic                            b_valid;
  logic                            b_ready;
  stream_cfg_t    [NumStreams-1:0] scfg;
  logic           [NumStreams-1:0] scfg_valid;
  slot_beat_t     [NumStreams-1:0] sbeat;
  logic           [NumStreams-1:0] sbeat_valid;
  logic           [NumStreams-1:0] sbeat_ready;
  stream_status_t [NumStreams-1:0] sstatus;
  wr_ctrl_req_t                    creq           [3];
  logic           [           2:0] creq_valid;
  logic           [           2:0] creq_ready;
  wr_ctrl_rsp_t                    crsp           [3];
  logic           [           2:0] crsp_valid;
  logic           [           2:0] crsp_ready;
  cmpl_req_t                       cmpl_req;
  logic                            cmpl_req_valid;
  logic                            cmpl_req_ready;
  cmpl_rsp_t                       cmpl_rsp;
  logic                            cmpl_rsp_valid;
  addr_t                           note;
  logic                            note_valid;
  job_mask_t                       job_busy;
  job_err_t                        err;
  logic                            err_valid;
  logic                            err_ready;
  job_mask_t                       job_kill;
  logic                            beat;
  wr_burst_t                       part_aw;
  logic                            part_aw_valid;
  logic                            part_aw_ready;
  wr_beat_t                        part_w;
  logic                            part_w_valid;
  logic                            part_w_ready;

  opw_wr #(
      .Cfg(OpwDefaultCfg)
  ) dut (
      .clk_i              (clk),
      .rst_sync_ni        (rst_n),
      .aw_o               (aw),
      .aw_valid_o         (aw_valid),
      .aw_ready_i         (aw_ready),
      .w_o                (w),
      .w_valid_o          (w_valid),
      .w_ready_i          (w_ready),
      .b_i                (b),
      .b_valid_i          (b_valid),
      .b_ready_o          (b_ready),
      .stream_cfg_i       (scfg),
      .stream_cfg_valid_i (scfg_valid),
      .stream_i           (sbeat),
      .stream_valid_i     (sbeat_valid),
      .stream_ready_o     (sbeat_ready),
      .stream_status_o    (sstatus),
      .cmdq_req_i         (creq[0]),
      .cmdq_req_valid_i   (creq_valid[0]),
      .cmdq_req_ready_o   (creq_ready[0]),
      .cmdq_rsp_o         (crsp[0]),
      .cmdq_rsp_valid_o   (crsp_valid[0]),
      .cmdq_rsp_ready_i   (crsp_ready[0]),
      .sched_req_i        (creq[1]),
      .sched_req_valid_i  (creq_valid[1]),
      .sched_req_ready_o  (creq_ready[1]),
      .sched_rsp_o        (crsp[1]),
      .sched_rsp_valid_o  (crsp_valid[1]),
      .sched_rsp_ready_i  (crsp_ready[1]),
      .chain_req_i        (creq[2]),
      .chain_req_valid_i  (creq_valid[2]),
      .chain_req_ready_o  (creq_ready[2]),
      .chain_rsp_o        (crsp[2]),
      .chain_rsp_valid_o  (crsp_valid[2]),
      .chain_rsp_ready_i  (crsp_ready[2]),
      .part_aw_i          (part_aw),
      .part_aw_valid_i    (part_aw_valid),
      .part_aw_ready_o    (part_aw_ready),
      .part_w_i           (part_w),
      .part_w_valid_i     (part_w_valid),
      .part_w_ready_o     (part_w_ready),
      .cmpl_req_i         (cmpl_req),
      .cmpl_req_valid_i   (cmpl_req_valid),
      .cmpl_req_ready_o   (cmpl_req_ready),
      .cmpl_rsp_o         (cmpl_rsp),
      .cmpl_rsp_valid_o   (cmpl_rsp_valid),
      .signal_note_o      (note),
      .signal_note_valid_o(note_valid),
      .job_busy_o         (job_busy),
      .err_o              (err),
      .err_valid_o        (err_valid),
      .err_ready_i        (err_ready),
      .job_kill_next_i    (job_kill),
      .beat_o             (beat)
  );

  // ===========================================================================
  // Results
  // ===========================================================================

  int passed = 0;
  int failed = 0;
  int errors = 0;
  string current = "";

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("[%0d] %s: %s", cycle, current, msg);
  endfunction

  task automatic finish_test();
    if (errors == 0) begin
      passed++;
      $display("PASS %s", current);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", current, errors);
    end
    errors = 0;
  endtask

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  // ===========================================================================
  // Memory image
  // ===========================================================================

  byte unsigned mem[longint unsigned];

  function automatic byte unsigned background(longint unsigned a);
    longint unsigned h;
    h = (a ^ (a >> 11)) * 64'hD6E8_FEB8_6659_FD93;
    return byte'(h >> 56);
  endfunction

  function automatic byte unsigned mem_byte(longint unsigned a);
    return mem.exists(a) ? mem[a] : background(a);
  endfunction

  // Writes in [err_lo, err_hi) get SLVERR and still land
  longint unsigned err_lo = 0;
  longint unsigned err_hi = 0;

  // ===========================================================================
  // AXI4 write slave
  // ===========================================================================

  int unsigned latency = 20;
  int unsigned jitter = 30;
  int unsigned stall_pct = 10;

  typedef struct {
    axi_ax_t ax;
    int      got;
    bit      bad;
    int      job;
  } wburst_t;

  typedef struct {
    axi_id_t         id;
    bit              bad;
    longint unsigned due;
    addr_t           addr;
  } bresp_t;

  wburst_t aw_queue[$];
  axi_w_t w_queue[$];
  bresp_t b_pending[$];
  int outstanding = 0;
  int max_outstanding = 0;
  longint unsigned w_beats = 0;

  // Job each write ID is currently working for, as the testbench issued it
  int stream_job_now[NumStreams];
  int ctrl_job_q[3][$];
  int open_by_job[16];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ready <= 1'b0;
      w_ready  <= 1'b0;
      b_valid  <= 1'b0;
      aw_queue.delete();
      w_queue.delete();
      b_pending.delete();
      outstanding = 0;
      foreach (open_by_job[j]) open_by_job[j] = 0;
    end else begin
      if (aw_valid && aw_ready) begin
        wburst_t n;
        if (aw.len > 8'd15) fail("AWLEN over 15");
        if (aw.size != AxiSize64B || aw.burst != AxiBurstIncr) fail("AW size or burst");
        if (aw.addr[5:0] != 0) fail("AW not beat aligned");
        if ((aw.addr[11:0] + ((aw.len + 1) * 64)) > 4096) fail("AW crosses 4 KiB");
        if (aw.user != aw.addr[59:40]) fail("AWUSER is not the PASID of the request");
        n.ax  = aw;
        n.got = 0;
        n.bad = 0;
        n.job = -1;
        if (aw.id < NumStreams) begin
          n.job = stream_job_now[aw.id];
          open_by_job[n.job]++;
        end else if (aw.id < 7) begin
          n.job = ctrl_job_q[aw.id-4].pop_front();
          if (aw.id != 6 && aw.len != 0) fail("control write of more than one beat");
          for (int x = 0; x < int'(aw.len); x++) begin
            if (ctrl_job_q[aw.id-4].pop_front() != n.job) fail("chain burst of two jobs");
          end
          if (aw.id == 6) begin
            chain_aws++;
            chain_aw_addr.push_back(aw.addr);
          end
        end else if (aw.id == 8) begin
          n.job = burst_job_q.pop_front();
          if (aw.addr != burst_addr_q.pop_front()) fail("burst client AW out of order");
        end else if (aw.id != 7) begin
          fail($sformatf("unknown AWID %0d", aw.id));
        end
        b_job_by_id[aw.id].push_back(n.job);
        // Control writes are counted a line each, every other write a burst each
        b_lines_by_id[aw.id].push_back((aw.id >= NumStreams && aw.id < 7) ? int'(aw.len) + 1 : 1);
        if (aw.id == 7) begin
          if (open_by_job[cmpl_job_now] > late_by_job[cmpl_job_now]) begin
            fail($sformatf(
                 "completion of job %0d issued with %0d writes unacknowledged",
                 cmpl_job_now,
                 open_by_job[cmpl_job_now]
                 ));
          end
          for (int k = 0; k < NumStreams; k++) begin
            if (stream_job_now[k] == cmpl_job_now && stream_todo[k].size() != 0) begin
              fail($sformatf("completion of job %0d before its stream ended", cmpl_job_now));
            end
          end
        end
        aw_queue.push_back(n);
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if (outstanding > 32) fail("more than 32 writes outstanding");
      end
      if (w_valid && w_ready) begin
        w_queue.push_back(w);
        w_beats++;
      end

      // Apply W beats to bursts in AW order
      while (w_queue.size() != 0) begin
        int k;
        axi_w_t d;
        longint unsigned a;
        k = -1;
        foreach (aw_queue[i]) if (k < 0 && aw_queue[i].got <= int'(aw_queue[i].ax.len)) k = i;
        if (k < 0) break;
        d = w_queue.pop_front();
        a = aw_queue[k].ax.addr + longint'(aw_queue[k].got) * 64;
        for (int x = 0; x < 64; x++) if (d.strb[x]) mem[a+longint'(x)] = d.data[8*x+:8];
        if (a >= err_lo && a < err_hi) aw_queue[k].bad = 1;
        if (d.last != (aw_queue[k].got == int'(aw_queue[k].ax.len))) fail("WLAST misplaced");
        aw_queue[k].got++;
        if (aw_queue[k].got > int'(aw_queue[k].ax.len)) begin
          if (aw_queue[k].ax.id == 6) begin
            repeat (int'(aw_queue[k].ax.len) + 1) chain_bad_q.push_back(aw_queue[k].bad);
          end
          b_pending.push_back('{aw_queue[k].ax.id, aw_queue[k].bad,
                              cycle + latency + $urandom_range(jitter), aw_queue[k].ax.addr});
        end
      end
      while (aw_queue.size() != 0 && aw_queue[0].got > int'(aw_queue[0].ax.len)) begin
        void'(aw_queue.pop_front());
      end

      if (b_valid && b_ready) begin
        b_valid <= 1'b0;
        outstanding--;
      end
      if (!(b_valid && !b_ready) && !chance(stall_pct)) begin
        automatic int cands[$];
        for (int i = 0; i < b_pending.size(); i++) begin
          automatic bit oldest = 1;
          for (int k = 0; k < i; k++) if (b_pending[k].id == b_pending[i].id) oldest = 0;
          if (oldest && b_pending[i].due <= cycle) cands.push_back(i);
        end
        if (cands.size() != 0) begin
          int i;
          i = cands[$urandom_range(cands.size()-1)];
          b.id <= b_pending[i].id;
          b.resp <= b_pending[i].bad ? AxiRespSlverr : AxiRespOkay;
          b_valid <= 1'b1;
          b_job_out(b_pending[i].id, b_pending[i].bad, b_pending[i].addr);
          b_pending.delete(i);
        end
      end
      aw_ready <= !chance(stall_pct);
      w_ready  <= !chance(stall_pct);
    end
  end

  // B responses return per ID in order; the job of each is kept the same way
  int b_job_by_id[16][$];
  int b_lines_by_id[16][$];

  // Chain writer bursts, and the error of each line's burst in line order
  int chain_aws = 0;
  addr_t chain_aw_addr[$];
  bit chain_bad_q[$];
  int cmpl_job_now = 0;
  bit cmpl_pending = 0;

  // Writes of a job accepted after its completion request are not fenced by it
  int late_by_job[16];

  // AxADDR of the first error response of each job, which err_o must report
  addr_t first_bad_addr[16];
  bit first_bad_seen[16];

  function automatic void b_job_out(axi_id_t id, bit bad, addr_t a);
    if (b_job_by_id[id].size() != 0) begin
      int j;
      int lines;
      j = b_job_by_id[id].pop_front();
      lines = b_lines_by_id[id].pop_front();
      if (j >= 0) open_by_job[j] -= lines;
      if (j >= 0 && bad && !first_bad_seen[j]) begin
        first_bad_seen[j] = 1'b1;
        first_bad_addr[j] = a;
      end
    end
  endfunction

  // ===========================================================================
  // Record streams
  // ===========================================================================

  slot_beat_t stream_todo[NumStreams][$];
  int stream_ready_pct = 95;

  for (genvar k = 0; k < NumStreams; k++) begin : g_stream
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sbeat_valid[k] <= 1'b0;
      end else begin
        if (sbeat_valid[k] && sbeat_ready[k]) void'(stream_todo[k].pop_front());
        if (stream_todo[k].size() != 0 && (chance(stream_ready_pct) || sbeat_valid[k])) begin
          sbeat[k] <= stream_todo[k][0];
          sbeat_valid[k] <= 1'b1;
        end else begin
          sbeat_valid[k] <= 1'b0;
        end
      end
    end
  end

  typedef struct {
    stream_cfg_t     cfg;
    longint unsigned rows;
    longint unsigned bytes;
    bit              full;
  } pass_t;

  // Builds the records of one pass, queues its beats and writes the expected image
  byte unsigned exp_img[NumStreams][longint unsigned];
  bit full_beats = 1'b0;

  function automatic pass_t make_pass(int k, stream_cfg_t c, int records);
    pass_t p;
    byte unsigned lanes[$];
    int slot;
    int ob;
    longint unsigned at;
    slot = int'(c.shape.slot_bytes);
    ob   = c.compact ? int'(c.out_bytes) : slot;
    exp_img[k].delete();
    for (longint unsigned a = c.base - 64; a < c.base + longint'(records * slot) + 64; a++) begin
      if (mem.exists(a)) mem.delete(a);
    end
    p.cfg = c;
    p.rows = 0;
    p.bytes = 0;
    p.full = 0;
    at = c.base;
    for (int r = 0; r < records; r++) begin
      byte unsigned rec[];
      rec = new[slot];
      for (int x = 0; x < slot; x++) rec[x] = byte'($urandom);
      for (int x = int'(c.shape.key_bytes); x < slot - 8; x++) rec[x] = 8'h00;
      foreach (rec[x]) lanes.push_back(rec[x]);
      if (r < int'(c.skip_records)) continue;
      if (p.full || (p.bytes + longint'(ob) > c.limit_bytes)) begin
        p.full = 1;
        continue;
      end
      for (int x = 0; x < slot; x++) begin
        if (!c.compact || x < int'(c.shape.key_bytes) || x >= slot - 8) begin
          exp_img[k][at] = rec[x];
          at++;
        end
      end
      p.rows++;
      p.bytes += longint'(ob);
    end
    while (lanes.size() != 0) begin
      slot_beat_t s;
      int n;
      s = '0;
      n = full_beats ? 4 : $urandom_range(4, 1);
      if (n * 16 > lanes.size()) n = lanes.size() / 16;
      for (int x = 0; x < n * 16; x++) s.data[8*x+:8] = lanes.pop_front();
      s.lanes = 3'(n);
      s.eop   = (lanes.size() == 0);
      stream_todo[k].push_back(s);
    end
    if (records == 0 || chance(30)) begin
      slot_beat_t s;
      if (stream_todo[k].size() != 0) stream_todo[k][$].eop = 1'b0;
      s = '0;
      s.eop = 1'b1;
      stream_todo[k].push_back(s);
    end
    return p;
  endfunction

  function automatic stream_cfg_t random_cfg(int k, int job);
    stream_cfg_t c;
    int slot;
    int key;
    c = '0;
    slot = 16 * $urandom_range(5, 1);
    key = $urandom_range(slot - 8 - ((slot == 16) ? 4 : 0), (slot == 16) ? 4 : slot - 8 - 15 + 8);
    if (key > slot - 8) key = slot - 8;
    if (((key + 7) / 8) * 8 + 8 > slot || ((((key + 7) / 8) * 8 + 8 + 15) / 16) * 16 != slot) begin
      key = slot - 8;
    end
    c.job = job_id_t'(job);
    c.pasid = pasid_t'($urandom);
    c.base = 64'h1_0000_0000 * (k + 1) + longint'($urandom_range(1 << 20));
    c.base[59:40] = c.pasid;
    c.limit_bytes = chance(30) ? longint'($urandom_range(4000)) : 64'hffff_ffff;
    c.compact = chance(50);
    c.shape.key_bytes = 8'(key);
    c.shape.slot_bytes = 8'(slot);
    c.out_bytes = 8'(key + 8);
    c.skip_records = chance(30) ? longint'($urandom_range(20)) : 0;
    return c;
  endfunction

  task automatic load_stream(int k, stream_cfg_t c);
    @(negedge clk);
    scfg[k] = c;
    scfg_valid[k] = 1'b1;
    stream_job_now[k] = int'(c.job);
    @(negedge clk);
    scfg_valid[k] = 1'b0;
  endtask

  task automatic check_region(int k, pass_t p);
    longint unsigned lo;
    longint unsigned hi;
    int bad;
    lo  = p.cfg.base;
    hi  = p.cfg.base + p.bytes;
    bad = 0;
    for (longint unsigned a = lo - 64; a < hi + 64; a++) begin
      byte unsigned e;
      e = (a >= lo && a < hi) ? exp_img[k][a] : background(a);
      if (mem_byte(a) != e) begin
        if (bad == 0)
          $display(
              "  first bad at %0d from base, region %0d bytes, got %h exp %h",
              longint'(a - lo),
              hi - lo,
              mem_byte(
                  a
              ),
              e
          );
        bad++;
      end
    end
    if (bad != 0)
      fail($sformatf(
           "%0d bytes differ around %h (compact %0d slot %0d key %0d skip %0d)",
           bad,
           lo,
           p.cfg.compact,
           p.cfg.shape.slot_bytes,
           p.cfg.shape.key_bytes,
           p.cfg.skip_records
           ));
  endtask

  task automatic wait_stream_done(int k, int limit);
    automatic int n = 0;
    while (!sstatus[k].done && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (n == limit) fail($sformatf("stream %0d not done", k));
  endtask

  task automatic check_status(int k, pass_t p);
    if (sstatus[k].rows != p.rows)
      fail($sformatf("rows %0d, expected %0d", sstatus[k].rows, p.rows));
    if (sstatus[k].bytes != p.bytes)
      fail($sformatf("bytes %0d, expected %0d", sstatus[k].bytes, p.bytes));
    if (sstatus[k].full != p.full)
      fail($sformatf("full %0d, expected %0d", sstatus[k].full, p.full));
  endtask

  // ===========================================================================
  // Control clients and completions
  // ===========================================================================

  wr_ctrl_req_t ctrl_todo[3][$];
  wr_ctrl_rsp_t ctrl_rsp_exp[3][$];
  int ctrl_done[3];

  for (genvar c = 0; c < 3; c++) begin : g_ctrl
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        creq_valid[c] <= 1'b0;
        crsp_ready[c] <= 1'b0;
      end else begin
        if (creq_valid[c] && creq_ready[c]) begin
          wr_ctrl_req_t q;
          q = ctrl_todo[c].pop_front();
          ctrl_rsp_exp[c].push_back('{tag: q.tag, error: (q.addr >= err_lo && q.addr < err_hi)});
          ctrl_job_q[c].push_back(q.job_write ? int'(q.job) : -1);
          if (q.job_write) open_by_job[q.job]++;
          if (q.job_write && cmpl_pending && int'(q.job) == cmpl_job_now) late_by_job[q.job]++;
        end
        if (ctrl_todo[c].size() != 0) begin
          creq[c] <= ctrl_todo[c][0];
          creq_valid[c] <= 1'b1;
        end else begin
          creq_valid[c] <= 1'b0;
        end
        if (crsp_valid[c] && crsp_ready[c]) begin
          if (ctrl_rsp_exp[c].size() == 0) begin
            fail("control response without request");
          end else begin
            wr_ctrl_rsp_t e;
            e = ctrl_rsp_exp[c].pop_front();
            // A chain line answers with the error of the burst that carried it
            if (c == 2) begin
              if (chain_bad_q.size() == 0) fail("chain response before its burst's B");
              else e.error = chain_bad_q.pop_front();
            end
            if (crsp[c] != e) fail($sformatf("control %0d response", c));
          end
          ctrl_done[c]++;
        end
        crsp_ready[c] <= chance(80);
      end
    end
  end

  byte unsigned ctrl_exp[longint unsigned];

  function automatic wr_ctrl_req_t random_ctrl(int c, int job);
    wr_ctrl_req_t q;
    q = '0;
    q.addr = 64'h20_0000_0000 * (c + 1) + (longint'($urandom_range(255)) << 6);
    for (int x = 0; x < 16; x++) q.data[32*x+:32] = $urandom;
    q.strb = {$urandom, $urandom};
    q.pasid = pasid_t'($urandom);
    q.addr[59:40] = q.pasid;
    q.job = job_id_t'(job);
    q.job_write = chance(60);
    q.tag = 6'($urandom);
    for (int x = 0; x < 64; x++) if (q.strb[x]) ctrl_exp[q.addr+longint'(x)] = q.data[8*x+:8];
    return q;
  endfunction

  // ===========================================================================
  // Burst client
  // ===========================================================================

  wr_burst_t burst_todo[$];
  wr_beat_t burst_beat_todo[$];
  int burst_job_q[$];
  addr_t burst_addr_q[$];
  byte unsigned burst_exp[longint unsigned];
  int burst_aw_pct = 70;
  int burst_w_pct = 80;
  bit burst_full_strb = 1'b0;
  bit check_busy = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_aw_valid <= 1'b0;
      part_w_valid  <= 1'b0;
    end else begin
      if (part_aw_valid && part_aw_ready) begin
        wr_burst_t q;
        q = burst_todo.pop_front();
        burst_job_q.push_back(int'(q.job));
        burst_addr_q.push_back(q.addr);
        open_by_job[q.job]++;
        if (cmpl_pending && int'(q.job) == cmpl_job_now) late_by_job[q.job]++;
      end
      if (part_w_valid && part_w_ready) void'(burst_beat_todo.pop_front());

      if (part_aw_valid && !part_aw_ready) begin
        part_aw_valid <= 1'b1;
      end else if (burst_todo.size() != 0 && chance(burst_aw_pct)) begin
        part_aw <= burst_todo[0];
        part_aw_valid <= 1'b1;
      end else begin
        part_aw_valid <= 1'b0;
      end

      if (part_w_valid && !part_w_ready) begin
        part_w_valid <= 1'b1;
      end else if (burst_beat_todo.size() != 0 && chance(burst_w_pct)) begin
        part_w <= burst_beat_todo[0];
        part_w_valid <= 1'b1;
      end else begin
        part_w_valid <= 1'b0;
      end
    end
  end

  function automatic void queue_burst(int job, addr_t a, int beats);
    wr_burst_t q;
    q = '0;
    q.addr = a;
    q.beats = 5'(beats);
    q.pasid = a[59:40];
    q.job = job_id_t'(job);
    burst_todo.push_back(q);
    for (int i = 0; i < beats; i++) begin
      wr_beat_t d;
      for (int x = 0; x < 16; x++) d.data[32*x+:32] = $urandom;
      d.strb = burst_full_strb ? '1 : {$urandom, $urandom};
      d.last = (i == beats - 1);
      for (int x = 0; x < 64; x++) begin
        if (d.strb[x]) burst_exp[a+longint'(i*64+x)] = d.data[8*x+:8];
      end
      burst_beat_todo.push_back(d);
    end
  endfunction

  // A burst of 1 to 16 beats that stays inside its 4 KiB page
  function automatic void random_burst(int job);
    addr_t a;
    int first;
    int beats;
    first = $urandom_range(63);
    beats = $urandom_range((64 - first < 16) ? 64 - first : 16, 1);
    a = 64'h90_0000_0000 + (longint'(job) << 24) + (longint'($urandom_range(255)) << 12) +
        longint'(first * 64);
    queue_burst(job, a, beats);
  endfunction

  task automatic wait_bursts_done(int limit);
    automatic int n = 0;
    while ((burst_todo.size() != 0 || burst_beat_todo.size() != 0 || burst_job_q.size() != 0 ||
            b_pending.size() != 0 || outstanding != 0) && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (n == limit) fail("burst client writes not finished");
  endtask

  task automatic check_bursts();
    int bad;
    bad = 0;
    foreach (burst_exp[a]) begin
      if (mem_byte(a) != burst_exp[a]) begin
        if (bad == 0) $display("  first bad burst byte at %h", a);
        bad++;
      end
    end
    if (bad != 0) fail($sformatf("%0d burst client bytes differ", bad));
  endtask

  // A job with a write the testbench saw accepted must show busy
  always @(negedge clk) begin
    if (rst_n && check_busy) begin
      for (int j = 0; j < 16; j++) begin
        if (open_by_job[j] > 0 && !job_busy[j]) begin
          fail($sformatf("job %0d not busy with %0d writes open", j, open_by_job[j]));
        end
      end
    end
  end

  int cmpl_rsp_seen = 0;
  int note_seen = 0;
  cmpl_rsp_t last_cmpl_rsp;
  addr_t last_note;
  job_err_t err_seen[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_ready <= 1'b0;
    end else begin
      if (cmpl_rsp_valid) begin
        cmpl_rsp_seen++;
        last_cmpl_rsp = cmpl_rsp;
      end
      if (note_valid) begin
        note_seen++;
        last_note = note;
      end
      if (err_valid && err_ready) err_seen.push_back(err);
      err_ready <= chance(70);
    end
  end

  task automatic complete(int job, addr_t a);
    completion_t rec;
    int prior;
    rec = '0;
    rec.signal = 64'd0;
    rec.status = StatusOk;
    rec.rows_written = 64'(job * 3 + 1);
    rec.bytes_written = 64'h1234_5678;
    prior = cmpl_rsp_seen;
    @(negedge clk);
    a[59:40] = 20'h77;
    cmpl_req = '{job: job_id_t'(job), pasid: 20'h77, addr: a, record: rec};
    cmpl_req_valid = 1'b1;
    cmpl_job_now = job;
    do @(posedge clk); while (!cmpl_req_ready);
    cmpl_pending = 1'b1;
    foreach (late_by_job[j]) late_by_job[j] = 0;
    @(negedge clk);
    cmpl_req_valid = 1'b0;
    while (cmpl_rsp_seen == prior) @(posedge clk);
    cmpl_pending = 1'b0;
    @(posedge clk);
    if (last_cmpl_rsp.job != job_id_t'(job)) fail("completion response job");
    if (last_note != a) fail("signal note address");
    for (int x = 0; x < 64; x++) begin
      if (mem_byte(a + longint'(x)) != rec[8*x+:8]) begin
        fail("completion record content");
        break;
      end
    end
  endtask

  // No port takes or offers a transfer while reset is asserted. Sampling at the
  // falling clock edge keeps the check clear of the reset edge itself.
  always @(negedge clk) begin
    if (!rst_n && cycle > 0 && (aw_valid || w_valid || b_ready || sbeat_ready != 0 || creq_ready != 0 ||
                   part_aw_ready || part_w_ready ||
                   crsp_valid != 0 || cmpl_req_ready || cmpl_rsp_valid || note_valid ||
                   err_valid)) begin
      fail("ready or valid output high in reset");
    end
  end

  // ===========================================================================
  // Sequences
  // ===========================================================================

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    scfg_valid = '0;
    cmpl_req_valid = 1'b0;
    job_kill = '0;
    wait_cycles(5);
    foreach (stream_todo[k]) stream_todo[k].delete();
    foreach (ctrl_todo[c]) begin
      ctrl_todo[c].delete();
      ctrl_rsp_exp[c].delete();
      ctrl_job_q[c].delete();
      ctrl_done[c] = 0;
    end
    foreach (b_job_by_id[i]) b_job_by_id[i].delete();
    foreach (b_lines_by_id[i]) b_lines_by_id[i].delete();
    chain_aw_addr.delete();
    chain_bad_q.delete();
    chain_aws = 0;
    ctrl_exp.delete();
    foreach (first_bad_seen[j]) first_bad_seen[j] = 1'b0;
    burst_todo.delete();
    burst_beat_todo.delete();
    burst_job_q.delete();
    burst_addr_q.delete();
    err_seen.delete();
    @(negedge clk);
    rst_n = 1'b1;
    // The units leave reset through their reset pipelines
    repeat (opw_pkg::RstPipeStages) @(negedge clk);
  endtask

  task automatic run_passes(int count, int max_records);
    for (int i = 0; i < count; i++) begin
      pass_t p[NumStreams];
      int records;
      for (int k = 0; k < NumStreams; k++) begin
        stream_cfg_t c;
        c = random_cfg(k, 4 * (i % 4) + k);
        records = $urandom_range(max_records);
        load_stream(k, c);
        p[k] = make_pass(k, c, records);
      end
      for (int k = 0; k < NumStreams; k++) begin
        wait_stream_done(k, 200000);
        check_status(k, p[k]);
        check_region(k, p[k]);
        if (open_by_job[p[k].cfg.job] == 0 && job_busy[p[k].cfg.job]) begin
          fail("job busy after its stream is done");
        end
      end
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_streams();
    current = "test_wr_streams_random";
    do_reset();
    run_passes(12, 300);
    finish_test();
  endtask

  task automatic test_ctrl_and_fence();
    current = "test_wr_ctrl_and_fence";
    do_reset();
    for (int i = 0; i < 40; i++) begin
      for (int c = 0; c < 3; c++) ctrl_todo[c].push_back(random_ctrl(c, i % 16));
    end
    fork
      run_passes(2, 200);
    join_none
    for (int i = 0; i < 8; i++) complete(i, 64'h30_0000_0000 + longint'(i) * 64);
    wait fork;
    while (ctrl_todo[0].size() + ctrl_todo[1].size() + ctrl_todo[2].size() +
           ctrl_rsp_exp[0].size() + ctrl_rsp_exp[1].size() + ctrl_rsp_exp[2].size() != 0) begin
      @(posedge clk);
    end
    wait_cycles(50);
    foreach (ctrl_exp[a]) if (mem_byte(a) != ctrl_exp[a]) fail($sformatf("control byte at %h", a));
    if (job_busy != '0) fail("jobs still busy after every write returned");
    finish_test();
  endtask

  task automatic test_error();
    stream_cfg_t c;
    pass_t p;
    int seen;
    current = "test_wr_error_response";
    do_reset();
    c = random_cfg(0, 5);
    c.limit_bytes = 64'hffff_ffff;
    c.skip_records = 0;
    err_lo = (c.base + 256) & ~64'h3f;
    err_hi = err_lo + 256;
    load_stream(0, c);
    p = make_pass(0, c, 100);
    wait_stream_done(0, 100000);
    if (!sstatus[0].error) fail("stream error not set");
    wait_cycles(20);
    seen = 0;
    foreach (err_seen[i]) begin
      if (err_seen[i].job == 4'd5 && err_seen[i].code == StatusMemoryError) begin
        seen++;
        if (err_seen[i].addr != first_bad_addr[5]) begin
          fail($sformatf(
               "error address %h, first failed burst at %h", err_seen[i].addr, first_bad_addr[5]));
        end
      end
    end
    if (seen != 1) fail($sformatf("%0d error reports for job 5", seen));
    ctrl_todo[1].push_back(random_ctrl(1, 6));
    ctrl_todo[1][0].addr  = err_lo;
    ctrl_todo[1][0].pasid = err_lo[59:40];
    while (ctrl_rsp_exp[1].size() != 0 || ctrl_todo[1].size() != 0) @(posedge clk);
    err_lo = 0;
    err_hi = 0;
    finish_test();
  endtask

  // Errors on each control client reach err_o only for writes counted as job writes
  task automatic test_ctrl_error_routing();
    stream_cfg_t c;
    addr_t failed_addr[3];
    int seen;
    current = "test_wr_ctrl_error_routing";
    do_reset();

    // An idle stream of job 2 on every stream ID, so a misrouted B has a job to report
    for (int k = 0; k < NumStreams; k++) begin
      c = random_cfg(k, 2);
      load_stream(k, c);
    end
    err_lo = 64'h20_0000_0000;
    err_hi = 64'h80_0000_0000;
    for (int k = 0; k < 3; k++) begin
      wr_ctrl_req_t q;
      q = random_ctrl(k, 12 + k);
      q.job_write = 1'b0;
      q.pasid = '0;
      q.addr[59:40] = '0;
      ctrl_todo[k].push_back(q);
      q = random_ctrl(k, 8 + k);
      q.job_write = 1'b1;
      q.pasid = '0;
      q.addr[59:40] = '0;
      ctrl_todo[k].push_back(q);
      failed_addr[k] = q.addr;
    end
    ctrl_exp.delete();
    while (ctrl_todo[0].size() + ctrl_todo[1].size() + ctrl_todo[2].size() +
           ctrl_rsp_exp[0].size() + ctrl_rsp_exp[1].size() + ctrl_rsp_exp[2].size() != 0) begin
      @(posedge clk);
    end
    wait_cycles(30);
    foreach (err_seen[i]) begin
      if (err_seen[i].job < 4'd8 || err_seen[i].job > 4'd10) begin
        fail($sformatf("error reported for job %0d, which had no failed job write", err_seen[i].job
             ));
      end
    end
    for (int k = 0; k < 3; k++) begin
      seen = 0;
      foreach (err_seen[i]) begin
        if (err_seen[i].job == job_id_t'(8 + k) && err_seen[i].code == StatusMemoryError &&
            err_seen[i].addr == failed_addr[k]) begin
          seen++;
        end
      end
      if (seen != 1) fail($sformatf("%0d error reports for control client %0d", seen, k));
    end
    err_lo = 0;
    err_hi = 0;
    foreach (stream_todo[k]) begin
      slot_beat_t e;
      e = '0;
      e.eop = 1'b1;
      stream_todo[k].push_back(e);
    end
    for (int k = 0; k < NumStreams; k++) wait_stream_done(k, 10000);
    finish_test();
  endtask

  task automatic test_burst_client();
    current = "test_wr_burst_client";
    do_reset();
    burst_exp.delete();
    check_busy = 1'b1;
    for (int i = 0; i < 400; i++) random_burst(i % 16);
    for (int i = 0; i < 30; i++) begin
      for (int c = 0; c < 3; c++) ctrl_todo[c].push_back(random_ctrl(c, i % 16));
    end
    fork
      run_passes(2, 200);
    join_none
    for (int i = 0; i < 8; i++) complete(i, 64'h30_0000_0000 + longint'(i) * 64);
    wait fork;
    wait_bursts_done(200000);
    while (ctrl_rsp_exp[0].size() + ctrl_rsp_exp[1].size() + ctrl_rsp_exp[2].size() != 0) begin
      @(posedge clk);
    end
    wait_cycles(50);
    check_bursts();
    foreach (ctrl_exp[a]) if (mem_byte(a) != ctrl_exp[a]) fail($sformatf("control byte at %h", a));
    if (job_busy != '0) fail("jobs still busy after every write returned");
    if (err_seen.size() != 0) fail("error reported without an error response");
    check_busy = 1'b0;
    finish_test();
  endtask

  // A burst completion waits for the B of every burst of its job
  task automatic test_burst_fence();
    addr_t a;
    current = "test_wr_burst_fence";
    latency = 200;
    jitter  = 0;
    do_reset();
    burst_exp.delete();
    check_busy = 1'b1;
    for (int i = 0; i < 6; i++) queue_burst(3, 64'h91_0000_0000 + longint'(i) * 4096, 16);
    while (burst_todo.size() != 0) @(posedge clk);
    if (!job_busy[3]) fail("job 3 not busy with bursts accepted");
    complete(3, 64'h30_0000_0100);
    wait_bursts_done(20000);
    check_bursts();
    check_busy = 1'b0;
    latency = 20;
    jitter = 30;
    finish_test();
  endtask

  // Chain lines at consecutive addresses leave as bursts that stop at each
  // 4 KiB page, and an error response answers every line of its burst
  function automatic wr_ctrl_req_t chain_line(addr_t a, int job);
    wr_ctrl_req_t q;
    q = '0;
    q.addr = a;
    for (int x = 0; x < 16; x++) q.data[32*x+:32] = $urandom;
    q.strb = '1;
    q.pasid = a[59:40];
    q.job = job_id_t'(job);
    q.job_write = 1'b1;
    for (int x = 0; x < 64; x++) ctrl_exp[q.addr+longint'(x)] = q.data[8*x+:8];
    return q;
  endfunction

  task automatic test_chain_bursts();
    addr_t base;
    addr_t bad;
    addr_t bad_burst;
    int lines;
    int seen;
    longint unsigned start;
    current = "test_wr_chain_bursts";
    latency = 300;
    jitter = 0;
    stall_pct = 5;
    do_reset();
    lines = 1000;
    base = 64'h0070_0000_0000 + 40 * 64;
    for (int i = 0; i < lines; i++) ctrl_todo[2].push_back(chain_line(base + longint'(i) * 64, 3));
    start = cycle;
    while (ctrl_todo[2].size() + ctrl_rsp_exp[2].size() != 0) @(posedge clk);
    $display("chain write rate: %0.3f lines/cycle (%0d lines in %0d bursts, %0d cycles, B latency %0d)",
             real'(lines) / real'(cycle - start), lines, chain_aws, cycle - start, latency);
    if (chain_aws * 4 > lines) fail($sformatf("%0d bursts for %0d consecutive lines", chain_aws, lines));
    foreach (chain_aw_addr[i]) begin
      if (chain_aw_addr[i] < base || chain_aw_addr[i] >= base + longint'(lines) * 64) begin
        fail($sformatf("chain burst at %h outside the lines written", chain_aw_addr[i]));
      end
    end
    complete(3, 64'h30_0000_0000);
    latency = 20;
    jitter = 30;
    stall_pct = 10;

    // One failed line in the middle of a run
    chain_aw_addr.delete();
    bad = base + 64'd70 * 64;
    err_lo = bad;
    err_hi = bad + 64;
    for (int i = 0; i < 140; i++) ctrl_todo[2].push_back(chain_line(base + longint'(i) * 64, 4));
    while (ctrl_todo[2].size() + ctrl_rsp_exp[2].size() != 0) @(posedge clk);
    wait_cycles(30);
    bad_burst = '0;
    foreach (chain_aw_addr[i]) if (chain_aw_addr[i] <= bad) bad_burst = chain_aw_addr[i];
    seen = 0;
    foreach (err_seen[i]) begin
      if (err_seen[i].job == 4'd4 && err_seen[i].code == StatusMemoryError &&
          err_seen[i].addr == bad_burst) begin
        seen++;
      end else begin
        fail($sformatf("unexpected error report for job %0d at %h", err_seen[i].job, err_seen[i].addr));
      end
    end
    if (seen != 1) fail($sformatf("%0d error reports for the failed chain burst", seen));
    err_lo = 0;
    err_hi = 0;
    foreach (ctrl_exp[a]) if (mem_byte(a) != ctrl_exp[a]) fail($sformatf("chain byte at %h", a));
    ctrl_exp.delete();
    if (job_busy != '0) fail("jobs still busy after every chain line returned");
    finish_test();
  endtask

  // Reports of one job's failed burst, failing on any other report
  function automatic int reports_of(int job, addr_t bad);
    int seen = 0;
    foreach (err_seen[i]) begin
      if (err_seen[i].job == 4'(job) && err_seen[i].code == StatusMemoryError &&
          err_seen[i].addr == bad) begin
        seen++;
      end else begin
        fail($sformatf(
             "unexpected error report for job %0d at %h", err_seen[i].job, err_seen[i].addr));
      end
    end
    return seen;
  endfunction

  task automatic test_burst_error();
    addr_t bad;
    int seen;
    current = "test_wr_burst_error";
    do_reset();
    burst_exp.delete();
    for (int i = 0; i < 8; i++) queue_burst(11, 64'h92_0000_0000 + longint'(i) * 4096 + 128, 8);
    for (int i = 0; i < 8; i++) queue_burst(12, 64'h93_0000_0000 + longint'(i) * 4096, 4);
    bad = 64'h92_0000_0000 + 3 * 4096 + 128;
    err_lo = bad + 192;
    err_hi = bad + 256;
    wait_bursts_done(50000);
    wait_cycles(30);
    seen = reports_of(11, bad);
    if (seen != 1) fail($sformatf("%0d error reports for the failed burst", seen));
    check_bursts();
    err_lo = 0;
    err_hi = 0;
    finish_test();
  endtask

  // Job 13 gets an error response in each of two rounds, and no kill follows
  // either. Its record is written after each round, so the second round runs
  // as a new job on the same entry and must report its own error. The job
  // stays busy until the scheduler has taken its report.
  task automatic test_error_each_job();
    addr_t base;
    addr_t bad;
    int seen;
    current = "test_wr_error_each_job";
    do_reset();
    burst_exp.delete();
    for (int round = 0; round < 2; round++) begin
      base = 64'h94_0000_0000 + longint'(round) * 64'h10_0000;
      bad  = base + 2 * 4096;
      err_lo = bad;
      err_hi = bad + 256;
      for (int i = 0; i < 4; i++) queue_burst(13, base + longint'(i) * 4096, 4);
      while (burst_todo.size() != 0 || burst_beat_todo.size() != 0) @(negedge clk);
      do @(negedge clk); while (job_busy[13]);
      seen = reports_of(13, bad);
      if (seen != 1) fail($sformatf("round %0d: %0d error reports when job 13 left busy", round, seen));
      wait_cycles(30);
      seen = 0;
      foreach (err_seen[i]) if (err_seen[i].job == 4'd13) seen++;
      if (seen != 1) fail($sformatf("round %0d: %0d error reports in all", round, seen));
      complete(13, 64'h30_0000_0200 + longint'(round) * 64);
      err_seen.delete();
    end
    wait_bursts_done(20000);
    check_bursts();
    err_lo = 0;
    err_hi = 0;
    finish_test();
  endtask

  task automatic test_kill();
    stream_cfg_t c;
    pass_t p;
    current = "test_wr_kill_mid_stream";
    do_reset();
    c = random_cfg(2, 9);
    c.limit_bytes = 64'hffff_ffff;
    load_stream(2, c);
    p = make_pass(2, c, 3000);
    wait_cycles(300);
    job_kill[9] = 1'b1;
    wait_stream_done(2, 20000);
    wait_cycles(20);
    if (job_busy[9]) fail("killed job still busy");
    if (aw_queue.size() != 0) fail("issued burst without all its W beats");
    job_kill[9] = 1'b0;
    stream_todo[2].delete();
    wait_cycles(20);
    run_passes(2, 100);
    finish_test();
  endtask

  // A killed stream loaded again for another job while the old job's bursts
  // still wait for B keeps the old job busy and sends every owed W beat
  task automatic test_kill_reload();
    stream_cfg_t c;
    pass_t p;
    int reload_open;
    current = "test_wr_kill_reload_draining";
    latency = 300;
    jitter = 0;
    do_reset();
    c = random_cfg(2, 9);
    c.limit_bytes = 64'hffff_ffff;
    c.skip_records = 0;
    load_stream(2, c);
    p = make_pass(2, c, 3000);
    wait_cycles(500);
    job_kill[9] = 1'b1;
    wait_cycles(3);
    stream_todo[2].delete();
    wait_cycles(3);
    c = random_cfg(2, 10);
    c.limit_bytes = 64'hffff_ffff;
    load_stream(2, c);
    reload_open = open_by_job[9];
    if (reload_open == 0) fail("no write of the killed job outstanding at the reload");
    p = make_pass(2, c, 200);
    while (open_by_job[9] != 0) begin
      if (!job_busy[9]) fail("killed job not busy with writes outstanding");
      @(posedge clk);
    end
    wait_cycles(2);
    if (job_busy[9]) fail("killed job busy after its writes returned");
    job_kill[9] = 1'b0;
    complete(9, 64'h30_0000_0200);
    wait_stream_done(2, 50000);
    check_status(2, p);
    check_region(2, p);
    if (aw_queue.size() != 0) fail("issued burst without all its W beats");
    latency = 20;
    jitter = 30;
    finish_test();
  endtask

  task automatic test_reset_mid_traffic();
    current = "test_wr_reset_mid_traffic";
    do_reset();
    fork
      run_passes(1, 3000);
    join_none
    wait_cycles(400);
    disable fork;
    do_reset();

    // A write presented in the first cycle after reset
    ctrl_todo[0].push_back(random_ctrl(0, 1));
    run_passes(3, 200);
    while (ctrl_rsp_exp[0].size() != 0 || ctrl_todo[0].size() != 0) @(posedge clk);
    if (ctrl_done[0] != 1) fail("first write after reset lost");
    finish_test();
  endtask

  task automatic test_burst_rate();
    longint unsigned start;
    longint unsigned beats0;
    current = "perf_wr_burst_rate";
    latency = 300;
    jitter = 0;
    stall_pct = 5;
    burst_aw_pct = 100;
    burst_w_pct = 100;
    burst_full_strb = 1'b1;
    do_reset();
    burst_exp.delete();
    for (int i = 0; i < 1024; i++) queue_burst(i % 4, 64'h94_0000_0000 + longint'(i) * 1024, 16);
    wait_cycles(2);
    start  = cycle;
    beats0 = w_beats;
    wait_bursts_done(200000);
    check_bursts();
    $display(
        "burst client rate: %0.3f beats/cycle (%0d beats, %0d cycles, B latency %0d, stalls %0d%%)",
        real'(w_beats - beats0) / real'(cycle - start), w_beats - beats0, cycle - start, latency,
        stall_pct);
    if (real'(w_beats - beats0) / real'(cycle - start) < 0.85)
      fail("burst client below 0.85 beats/cycle");
    latency = 20;
    jitter = 30;
    stall_pct = 10;
    burst_aw_pct = 70;
    burst_w_pct = 80;
    burst_full_strb = 1'b0;
    finish_test();
  endtask

  task automatic test_rate();
    stream_cfg_t c;
    pass_t p;
    longint unsigned start;
    longint unsigned beats0;
    current = "perf_wr_stream_rate";
    latency = 300;
    jitter = 0;
    stall_pct = 5;
    stream_ready_pct = 100;
    full_beats = 1'b1;
    do_reset();
    for (int mode = 0; mode < 2; mode++) begin
      c = '0;
      c.job = 4'd1;
      c.base = 64'h5_0000_0000;
      c.pasid = 20'h3;
      c.base[59:40] = c.pasid;
      c.limit_bytes = 64'hffff_ffff;
      c.compact = (mode == 1);
      c.shape.key_bytes = (mode == 1) ? 8'd4 : 8'd8;
      c.shape.slot_bytes = 8'd16;
      c.out_bytes = c.shape.key_bytes + 8'd8;
      load_stream(0, c);
      p = make_pass(0, c, 32768);
      start = cycle;
      beats0 = w_beats;
      wait_stream_done(0, 200000);
      check_region(0, p);
      $display(
          "write rate %s: %0.3f beats/cycle (%0d beats, %0d cycles, B latency %0d, stalls %0d%%)",
          (mode == 1) ? "compact 12-byte records" : "slot 16-byte records",
          real'(w_beats - beats0) / real'(cycle - start), w_beats - beats0, cycle - start, latency,
          stall_pct);
    end
    latency = 20;
    jitter = 30;
    stall_pct = 10;
    stream_ready_pct = 95;
    full_beats = 1'b0;
    finish_test();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = Seed;
    void'($urandom(seed));
    scfg = '0;
    scfg_valid = '0;
    sbeat = '0;
    cmpl_req = '0;
    cmpl_req_valid = 1'b0;
    job_kill = '0;
    foreach (creq[c]) creq[c] = '0;
    part_aw = '0;
    part_w  = '0;

    test_streams();
    test_ctrl_and_fence();
    test_error();
    test_ctrl_error_routing();
    test_burst_client();
    test_burst_fence();
    test_burst_error();
    test_error_each_job();
    test_kill();
    test_kill_reload();
    test_reset_mid_traffic();
    test_rate();
    test_burst_rate();
    test_chain_bursts();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "opw_wr unit tests failed");
    $finish;
  end

  initial begin
    wait (cycle == Watchdog);
    $display("watchdog expired in %s", current);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
