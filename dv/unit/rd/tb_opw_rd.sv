// =============================================================================
// tb_opw_rd.sv : Self-checking unit testbench of opw_rd
// =============================================================================


module tb_opw_rd;
  import opw_pkg::*;

  localparam int unsigned Seed = 32'h0dba_0001;
  localparam longint unsigned Watchdog = 64'd6_000_000;

  int unsigned seed;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  axi_ax_t            ar;
  logic               ar_valid;
  logic               ar_ready;
  axi_r_t             r;
  logic               r_valid;
  logic               r_ready;
  rd_ctrl_req_t       ctrl_req        [3];
  logic         [2:0] ctrl_req_valid;
  logic         [2:0] ctrl_req_ready;
  rd_ctrl_rsp_t       ctrl_rsp        [3];
  logic         [2:0] ctrl_rsp_valid;
  logic         [2:0] ctrl_rsp_ready;
  scan_cmd_t          scan_cmd;
  logic               scan_cmd_valid;
  logic               scan_cmd_ready;
  col_beat_t          col;
  logic               col_valid;
  logic               col_ready;
  engine_done_t       scan_done;
  logic               scan_done_valid;
  rd_bulk_req_t [2:0] bulk_req;
  logic         [2:0] bulk_req_valid;
  logic         [2:0] bulk_req_ready;
  rd_bulk_rsp_t [2:0] bulk_rsp;
  logic         [2:0] bulk_rsp_valid;
  logic         [2:0] bulk_rsp_ready;
  job_err_t           err;
  logic               err_valid;
  logic               err_ready;
  job_mask_t          job_kill;
  job_mask_t          job_kill_q;

  // The block registers a kill at its input, so a beat may still leave in the
  // cycle in which the kill is first seen
  always @(posedge clk) job_kill_q <= job_kill;
  job_mask_t          job_busy;
  logic               beat;

  opw_rd #(
      .Cfg(OpwDefaultCfg)
  ) dut (
      .clk_i             (clk),
      .rst_sync_ni       (rst_n),
      .ar_o              (ar),
      .ar_valid_o        (ar_valid),
      .ar_ready_i        (ar_ready),
      .r_i               (r),
      .r_valid_i         (r_valid),
      .r_ready_o         (r_ready),
      .fetch_req_i       (ctrl_req[0]),
      .fetch_req_valid_i (ctrl_req_valid[0]),
      .fetch_req_ready_o (ctrl_req_ready[0]),
      .fetch_rsp_o       (ctrl_rsp[0]),
      .fetch_rsp_valid_o (ctrl_rsp_valid[0]),
      .fetch_rsp_ready_i (ctrl_rsp_ready[0]),
      .signal_req_i      (ctrl_req[1]),
      .signal_req_valid_i(ctrl_req_valid[1]),
      .signal_req_ready_o(ctrl_req_ready[1]),
      .signal_rsp_o      (ctrl_rsp[1]),
      .signal_rsp_valid_o(ctrl_rsp_valid[1]),
      .signal_rsp_ready_i(ctrl_rsp_ready[1]),
      .sched_req_i       (ctrl_req[2]),
      .sched_req_valid_i (ctrl_req_valid[2]),
      .sched_req_ready_o (ctrl_req_ready[2]),
      .sched_rsp_o       (ctrl_rsp[2]),
      .sched_rsp_valid_o (ctrl_rsp_valid[2]),
      .sched_rsp_ready_i (ctrl_rsp_ready[2]),
      .scan_cmd_i        (scan_cmd),
      .scan_cmd_valid_i  (scan_cmd_valid),
      .scan_cmd_ready_o  (scan_cmd_ready),
      .col_o             (col),
      .col_valid_o       (col_valid),
      .col_ready_i       (col_ready),
      .scan_done_o       (scan_done),
      .scan_done_valid_o (scan_done_valid),
      .refill_req_i      (bulk_req[1:0]),
      .refill_req_valid_i(bulk_req_valid[1:0]),
      .refill_req_ready_o(bulk_req_ready[1:0]),
      .refill_rsp_o      (bulk_rsp[1:0]),
      .refill_rsp_valid_o(bulk_rsp_valid[1:0]),
      .refill_rsp_ready_i(bulk_rsp_ready[1:0]),
      .chain_req_i       (bulk_req[2]),
      .chain_req_valid_i (bulk_req_valid[2]),
      .chain_req_ready_o (bulk_req_ready[2]),
      .chain_rsp_o       (bulk_rsp[2]),
      .chain_rsp_valid_o (bulk_rsp_valid[2]),
      .chain_rsp_ready_i (bulk_rsp_ready[2]),
      .err_o             (err),
      .err_valid_o       (err_valid),
      .err_ready_i       (err_ready),
      .job_kill_next_i   (job_kill),
      .job_busy_o        (job_busy),
      .beat_o            (beat)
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

  // ===========================================================================
  // Memory image: a hash of the address unless written by a test
  // ===========================================================================

  byte unsigned overlay[longint unsigned];

  function automatic byte unsigned mem_byte(longint unsigned a);
    longint unsigned h;
    if (overlay.exists(a)) return overlay[a];
    h = (a ^ (a >> 13)) * 64'h9E37_79B9_7F4A_7C15;
    return byte'(h >> 56);
  endfunction

  function automatic beat_t mem_beat(longint unsigned a);
    beat_t b;
    for (int i = 0; i < 64; i++) b[8*i+:8] = mem_byte(a + longint'(i));
    return b;
  endfunction

  function automatic void write_u64(longint unsigned a, longint unsigned v);
    for (int i = 0; i < 8; i++) overlay[a+longint'(i)] = byte'(v >> (8 * i));
  endfunction

  // Reads in [err_lo, err_hi) return SLVERR
  longint unsigned err_lo = 0;
  longint unsigned err_hi = 0;

  // ===========================================================================
  // AXI4 read slave: latency, stalls, out of order across IDs
  // ===========================================================================

  int unsigned latency = 20;
  int unsigned jitter = 30;
  int unsigned stall_pct = 10;

  typedef struct {
    axi_ax_t         ax;
    longint unsigned due;
    int              sent;
  } burst_t;

  burst_t pending[$];
  int outstanding_by_id[64];
  int max_outstanding = 0;
  int max_chain = 0;
  int max_bulk = 0;
  bit gather_active = 1'b0;

  // Bursts that the fetch, signal, job control and chain IDs always keep
  int keep[4] = '{2, 2, 1, 1};
  longint unsigned ar_count = 0;

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_ready <= 1'b0;
      r_valid  <= 1'b0;
      pending.delete();
      foreach (outstanding_by_id[i]) outstanding_by_id[i] = 0;
    end else begin
      // AR accept and protocol checks
      if (ar_valid && ar_ready) begin
        burst_t b;
        if (ar.len > 8'd15) fail($sformatf("ARLEN %0d", ar.len));
        if (ar.size != AxiSize64B || ar.burst != AxiBurstIncr) fail("AR size or burst");
        if (ar.addr[5:0] != 0) fail("AR not beat aligned");
        if ((ar.addr[11:0] + ((ar.len + 1) * 64)) > 4096) fail("AR crosses 4 KiB");
        if (ar.id >= 4 && outstanding_by_id[ar.id] != 0) fail("bulk ID reused in flight");
        if (ar.user != ar.addr[59:40]) fail("ARUSER is not the PASID of the request");
        b.ax   = ar;
        b.due  = cycle + latency + $urandom_range(jitter);
        b.sent = 0;
        pending.push_back(b);
        outstanding_by_id[ar.id]++;
        ar_count++;
        if (pending.size() > max_outstanding) max_outstanding = pending.size();
        if (pending.size() > 64) fail("more than 64 reads outstanding");
        if (outstanding_by_id[3] > 21) fail("more than 21 chain bursts outstanding");
        if (outstanding_by_id[0] > 16) fail("more than 16 packet fetches outstanding");
        if (outstanding_by_id[1] > 4 || outstanding_by_id[2] > 4)
          fail("more than 4 signal or job control reads outstanding");
        begin
          automatic int bulk_now = 0;
          automatic int held_now = 0;
          for (int i = 4; i < 64; i++) bulk_now += outstanding_by_id[i];
          for (int i = 0; i < 4; i++) begin
            held_now += (outstanding_by_id[i] > keep[i]) ? outstanding_by_id[i] : keep[i];
          end
          if (bulk_now + held_now > 64) fail("bursts kept for a control ID taken by others");
          if (!gather_active &&
              bulk_now + ((outstanding_by_id[3] > 4) ? outstanding_by_id[3] - 4 : 0) > 36)
            fail("bulk and shared chain bursts over 36");
          if (bulk_now > max_bulk) max_bulk = bulk_now;
          if (outstanding_by_id[3] > max_chain) max_chain = outstanding_by_id[3];
        end
      end
      ar_ready <= !chance(stall_pct);

      // R beat
      if (r_valid && r_ready) r_valid <= 1'b0;
      if (!(r_valid && !r_ready) && !chance(stall_pct)) begin
        automatic int cands[$];
        for (int i = 0; i < pending.size(); i++) begin
          automatic bit oldest = 1;
          for (int k = 0; k < i; k++) if (pending[k].ax.id == pending[i].ax.id) oldest = 0;
          if (oldest && pending[i].due <= cycle) cands.push_back(i);
        end
        if (cands.size() != 0) begin
          int i;
          longint unsigned a;
          i = cands[$urandom_range(cands.size()-1)];
          a = pending[i].ax.addr + longint'(pending[i].sent) * 64;
          r.id <= pending[i].ax.id;
          r.data <= mem_beat(a);
          r.resp <= (a >= err_lo && a < err_hi) ? AxiRespSlverr : AxiRespOkay;
          r.last <= (pending[i].sent == int'(pending[i].ax.len));
          r_valid <= 1'b1;
          pending[i].sent++;
          if (pending[i].sent > int'(pending[i].ax.len)) begin
            outstanding_by_id[pending[i].ax.id]--;
            pending.delete(i);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Control clients: fetch, signal, sched
  // ===========================================================================

  typedef struct {
    addr_t           addr;
    logic [4:0]      beats;
    logic [5:0]      tag;
    longint unsigned issued;
  } ctrl_exp_t;

  rd_ctrl_req_t ctrl_todo[3][$];
  ctrl_exp_t ctrl_exp[3][$];
  int ctrl_beat[3];
  int ctrl_done[3];
  longint unsigned ctrl_worst[3];
  int ctrl_ready_pct = 90;

  for (genvar c = 0; c < 3; c++) begin : g_ctrl
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctrl_req_valid[c] <= 1'b0;
        ctrl_rsp_ready[c] <= 1'b0;
        ctrl_beat[c] = 0;
      end else begin
        if (ctrl_req_valid[c] && ctrl_req_ready[c]) begin
          ctrl_exp[c].push_back('{ctrl_req[c].addr, ctrl_req[c].beats, ctrl_req[c].tag, cycle});
          void'(ctrl_todo[c].pop_front());
          ctrl_req_valid[c] <= 1'b0;
        end
        if (ctrl_todo[c].size() != 0) begin
          ctrl_req[c] <= ctrl_todo[c][0];
          ctrl_req_valid[c] <= 1'b1;
        end
        if (ctrl_rsp_valid[c] && ctrl_rsp_ready[c]) begin
          if (ctrl_exp[c].size() == 0) begin
            fail($sformatf("client %0d: response without request", c));
          end else begin
            ctrl_exp_t e;
            bit bad;
            e = ctrl_exp[c][0];
            bad = (e.addr + longint'(ctrl_beat[c]) * 64 >= err_lo) &&
                (e.addr + longint'(ctrl_beat[c]) * 64 < err_hi);
            if (ctrl_rsp[c].data != mem_beat(e.addr + longint'(ctrl_beat[c]) * 64)) begin
              fail($sformatf("client %0d: data of %h beat %0d", c, e.addr, ctrl_beat[c]));
            end
            if (ctrl_rsp[c].tag != e.tag) fail($sformatf("client %0d: tag", c));
            if (ctrl_rsp[c].error != bad) fail($sformatf("client %0d: error flag", c));
            if (ctrl_rsp[c].last != (ctrl_beat[c] == int'(e.beats) - 1)) begin
              fail($sformatf("client %0d: last", c));
            end
            ctrl_beat[c]++;
            if (ctrl_beat[c] == int'(e.beats)) begin
              if (cycle - e.issued > ctrl_worst[c]) ctrl_worst[c] = cycle - e.issued;
              ctrl_beat[c] = 0;
              ctrl_done[c]++;
              void'(ctrl_exp[c].pop_front());
            end
          end
        end
        ctrl_rsp_ready[c] <= chance(ctrl_ready_pct);
      end
    end
  end

  function automatic rd_ctrl_req_t random_ctrl(int c, longint unsigned region);
    rd_ctrl_req_t q;
    int unsigned  beats;
    q = '0;
    beats = (c == 2) ? $urandom_range(16, 1) : 1;
    q.addr = region + (longint'($urandom_range(1023)) << 12) +
        (longint'($urandom_range(64 - beats)) << 6);
    q.beats = 5'(beats);
    q.pasid = pasid_t'($urandom);
    q.addr[59:40] = q.pasid;
    q.tag = 6'($urandom);
    return q;
  endfunction

  // ===========================================================================
  // Bulk clients: refill 0, refill 1, chain
  // ===========================================================================

  typedef struct {
    addr_t   addr;
    int      beats;
    job_id_t job;
  } bulk_exp_t;

  rd_bulk_req_t bulk_todo[3][$];
  bulk_exp_t bulk_exp[3][$];
  int bulk_beat[3];
  int bulk_done[3];
  int bulk_ready_pct = 90;
  bit bulk_drop_check = 1'b1;
  int chain_errors_seen = 0;

  for (genvar k = 0; k < 3; k++) begin : g_bulk
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bulk_req_valid[k] <= 1'b0;
        bulk_rsp_ready[k] <= 1'b0;
        bulk_beat[k] = 0;
      end else begin
        if (bulk_req_valid[k] && bulk_req_ready[k]) begin
          if (bulk_req[k].beats != 0) begin
            bulk_exp[k].push_back('{bulk_req[k].addr, int'(bulk_req[k].beats), bulk_req[k].job});
          end
          void'(bulk_todo[k].pop_front());
          bulk_req_valid[k] <= 1'b0;
        end
        if (bulk_todo[k].size() != 0) begin
          bulk_req[k] <= bulk_todo[k][0];
          bulk_req_valid[k] <= 1'b1;
        end
        if (bulk_rsp_valid[k] && bulk_rsp_ready[k]) begin
          if (job_kill_q[bulk_rsp[k].job]) fail($sformatf("bulk %0d: data of a killed job", k));
          if (bulk_exp[k].size() == 0) begin
            fail($sformatf("bulk %0d: response without request", k));
          end else if (bulk_drop_check) begin
            bulk_exp_t e;
            longint unsigned a;
            e = bulk_exp[k][0];
            a = e.addr + longint'(bulk_beat[k]) * 64;
            if (bulk_rsp[k].data != mem_beat(a)) begin
              fail($sformatf("bulk %0d: data of %h beat %0d", k, e.addr, bulk_beat[k]));
            end
            if (bulk_rsp[k].job != e.job) fail($sformatf("bulk %0d: job", k));
            if (k == 2 && bulk_rsp[k].error != (a >= err_lo && a < err_hi))
              fail($sformatf("chain: error flag of %h", a));
            if (k == 2 && bulk_rsp[k].error) chain_errors_seen++;
            if (bulk_rsp[k].last != (bulk_beat[k] == e.beats - 1))
              fail($sformatf("bulk %0d: last", k));
            bulk_beat[k]++;
            if (bulk_beat[k] == e.beats) begin
              bulk_beat[k] = 0;
              bulk_done[k]++;
              void'(bulk_exp[k].pop_front());
            end
          end
        end
        // The chain reader reserves room for every line it requests
        bulk_rsp_ready[k] <= (k == 2) ? 1'b1 : chance(bulk_ready_pct);
      end
    end
  end

  function automatic rd_bulk_req_t random_bulk(int k, longint unsigned region, int max_beats);
    rd_bulk_req_t q;
    q = '0;
    q.addr = region + (longint'($urandom_range(1 << 20)) << 6);
    q.beats = 16'($urandom_range(max_beats, 1));
    q.pasid = pasid_t'($urandom);
    q.addr[59:40] = q.pasid;
    q.job = job_id_t'(k + 1);
    return q;
  endfunction

  // ===========================================================================
  // Scan reference model and checker
  // ===========================================================================

  col_beat_t scan_exp[$];
  bit scan_check = 1'b1;
  scan_cmd_t scan_now;
  int scan_beats_seen = 0;
  int scan_done_seen = 0;
  int col_ready_pct = 95;
  bit col_hold = 1'b0;

  function automatic void expect_column(scan_cmd_t s, int c, longint unsigned r0, int n,
                                        longint unsigned rows[$], bit last_col, bit last_tile,
                                        longint unsigned addr0, longint unsigned row0);
    int w;
    int st;
    int vpb;
    bit nulls;
    w = (c == 8) ? 8 : int'(s.col[c].width);
    st = (c == 8) ? 8 : int'(s.col[c].stride);
    nulls = (c != 8) && (s.col[c].null_bitmap != 0) && (s.mode != ScanRecords);
    if (s.mode == ScanRecords) begin
      w  = 16;
      st = 16;
    end
    vpb = 64 / w;
    for (int i = 0; i < n; i += vpb) begin
      col_beat_t b;
      int k;
      k = (n - i < vpb) ? n - i : vpb;
      b = '0;
      b.job = s.job;
      b.column = 4'(c);
      b.count = 7'(k);
      b.row = r0 + longint'(i);
      b.tile_last = (i + k == n);
      b.scan_last = b.tile_last && last_col && last_tile && (c != 8);
      for (int j = 0; j < k; j++) begin
        longint unsigned row_addr;
        longint unsigned id;
        if (s.mode == ScanGather && c != 8) begin
          id = rows[i+j];
          row_addr = s.col[c].base + id * longint'(st);
        end else if (c == 8) begin
          id = 0;
          row_addr = s.rowid_list + (r0 + longint'(i + j)) * 8;
        end else begin
          id = r0 + longint'(i + j);
          row_addr = addr0 + (id - row0) * longint'(st);
        end
        for (int x = 0; x < w; x++) b.data[8*(j*w+x)+:8] = mem_byte(row_addr + longint'(x));
        if (nulls) begin
          byte unsigned m;
          m = mem_byte(s.col[c].null_bitmap + (id >> 3));
          b.nulls[j] = m[id[2:0]];
        end
      end
      scan_exp.push_back(b);
    end
  endfunction

  function automatic void expect_scan(scan_cmd_t s);
    longint unsigned rows;
    longint unsigned first;
    int ncols;
    rows  = s.row_count;
    first = s.row_start;
    ncols = int'(s.num_columns);
    if (s.mode == ScanRecords) begin
      rows  = s.row_count * longint'(s.slot_bytes / 16);
      first = s.row_start * longint'(s.slot_bytes / 16);
      ncols = 1;
    end
    if (rows == 0) begin
      col_beat_t b;
      b = '0;
      b.job = s.job;
      b.row = s.row_start;
      b.tile_last = 1'b1;
      b.scan_last = 1'b1;
      scan_exp.push_back(b);
      return;
    end
    for (longint unsigned t = 0; t < rows; t += 64) begin
      int n;
      longint unsigned ids[$];
      bit last_tile;
      n = (rows - t < 64) ? int'(rows - t) : 64;
      last_tile = (t + longint'(n) == rows);
      if (s.mode == ScanGather) begin
        for (int i = 0; i < n; i++) begin
          longint unsigned v = 0;
          for (int x = 0; x < 8; x++) begin
            v |= longint'(mem_byte(s.rowid_list + (first + t + longint'(i)) * 8 + longint'(x))) <<
                (8 * x);
          end
          ids.push_back(v);
        end
        expect_column(s, 8, first + t, n, ids, 1'b0, last_tile, 0, 0);
      end
      for (int c = 0; c < ncols; c++) begin
        longint unsigned a0;
        a0 = s.col[c].base + first * longint'((s.mode == ScanRecords) ? 16 : int'(s.col[c].stride));
        expect_column(s, c, first + t, n, ids, c == ncols - 1, last_tile, a0, first);
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_ready <= 1'b0;
    end else begin
      if (col_valid && col_ready && !scan_check) begin
        if (job_kill_q[col.job]) fail("column beat of a killed job");
      end else if (col_valid && col_ready) begin
        scan_beats_seen++;
        if (scan_exp.size() == 0) begin
          fail("column beat without expectation");
        end else begin
          col_beat_t e;
          e = scan_exp.pop_front();
          if (col !== e) begin
            fail($sformatf(
                 "col beat: got col %0d row %0d cnt %0d tl %0d sl %0d, exp col %0d row %0d cnt %0d tl %0d sl %0d data %0s nulls %0s",
                 col.column,
                 col.row,
                 col.count,
                 col.tile_last,
                 col.scan_last,
                 e.column,
                 e.row,
                 e.count,
                 e.tile_last,
                 e.scan_last,
                 (col.data == e.data) ? "ok" : "differs",
                 (col.nulls == e.nulls) ? "ok" : "differ"
                 ));
            if (errors < 6) begin
              $display("  mode %0d w %0d stride %0d base %h ncol %0d start %0d count %0d",
                       scan_now.mode, scan_now.col[col.column].width,
                       scan_now.col[col.column].stride, scan_now.col[col.column].base,
                       scan_now.num_columns, scan_now.row_start, scan_now.row_count);
              $display("  got %h", col.data);
              $display("  exp %h", e.data);
            end
          end
        end
      end
      if (scan_done_valid) scan_done_seen++;
      col_ready <= !col_hold && chance(col_ready_pct);
    end
  end

  // ===========================================================================
  // Errors and kill
  // ===========================================================================

  job_err_t err_seen[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_ready <= 1'b0;
    end else begin
      if (err_valid && err_ready) err_seen.push_back(err);
      err_ready <= chance(80);
    end
  end

  // No port takes or offers a transfer while reset is asserted. Sampling at the
  // falling clock edge keeps the check clear of the reset edge itself.
  always @(negedge clk) begin
    if (!rst_n && cycle > 0 && (ar_valid || r_ready || ctrl_req_ready != 0 || ctrl_rsp_valid != 0 ||
                   scan_cmd_ready || col_valid || scan_done_valid || bulk_req_ready != 0 ||
                   bulk_rsp_valid != 0 || err_valid)) begin
      fail($sformatf(
           "ready or valid output high in reset: %b %b %b %b %b %b %b %b %b %b",
           ar_valid,
           r_ready,
           ctrl_req_ready,
           ctrl_rsp_valid,
           scan_cmd_ready,
           col_valid,
           scan_done_valid,
           bulk_req_ready,
           bulk_rsp_valid,
           err_valid
           ));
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
    scan_cmd_valid = 1'b0;
    job_kill = '0;
    wait_cycles(5);
    foreach (ctrl_todo[c]) begin
      ctrl_todo[c].delete();
      ctrl_exp[c].delete();
      ctrl_done[c]  = 0;
      ctrl_worst[c] = 0;
    end
    foreach (bulk_todo[k]) begin
      bulk_todo[k].delete();
      bulk_exp[k].delete();
      bulk_done[k] = 0;
    end
    scan_exp.delete();
    err_seen.delete();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic run_scan(scan_cmd_t s);
    int prior;
    prior = scan_done_seen;
    expect_scan(s);
    scan_now = s;
    @(negedge clk);
    scan_cmd = s;
    scan_cmd_valid = 1'b1;
    gather_active = gather_active || (s.mode == ScanGather);
    do @(posedge clk); while (!scan_cmd_ready);
    @(negedge clk);
    scan_cmd_valid = 1'b0;
    while (scan_done_seen == prior) @(posedge clk);
    gather_active = 1'b0;
    if (scan_exp.size() != 0) fail($sformatf("%0d column beats missing", scan_exp.size()));
  endtask

  task automatic wait_idle(int limit);
    automatic int n = 0;
    while (n < limit && (ctrl_todo[0].size() + ctrl_todo[1].size() + ctrl_todo[2].size() +
                         ctrl_exp[0].size() + ctrl_exp[1].size() + ctrl_exp[2].size() +
                         bulk_todo[0].size() + bulk_todo[1].size() + bulk_todo[2].size() +
                         bulk_exp[0].size() + bulk_exp[1].size() + bulk_exp[2].size()) != 0) begin
      @(posedge clk);
      n++;
    end
    if (n == limit) fail("clients did not drain");
  endtask

  // Test addresses carry the PASID in bits 59:40 so that the memory model can check ARUSER
  function automatic void tag_scan(ref scan_cmd_t s);
    s.rowid_list[59:40] = s.pasid;
    for (int c = 0; c < 8; c++) begin
      s.col[c].base[59:40] = s.pasid;
      if (s.col[c].null_bitmap != 0) s.col[c].null_bitmap[59:40] = s.pasid;
    end
  endfunction

  // Gathered row IDs are drawn below this bound; a small bound puts many rows in one line
  int rowid_spread = 100001;

  function automatic scan_cmd_t random_scan(scan_mode_e mode, int max_rows);
    scan_cmd_t s;
    int widths[7] = '{1, 2, 4, 8, 3, 16, 64};
    s = '0;
    s.job = job_id_t'($urandom_range(15));
    s.pasid = pasid_t'($urandom);
    s.mode = mode;
    s.row_start = longint'($urandom_range(1000));
    s.row_count = longint'($urandom_range(max_rows));
    s.num_columns = 4'($urandom_range(8, 1));
    s.rowid_list = 64'h0000_0040_0000_0000 + (longint'($urandom_range(4095)) << 3);
    s.slot_bytes = 8'(16 * $urandom_range(5, 1));
    for (int c = 0; c < 8; c++) begin
      int w;
      w = widths[$urandom_range(6)];
      s.col[c].width = 8'(w);
      s.col[c].stride = 16'(chance(50) ? w : w + $urandom_range(200));
      s.col[c].base = 64'h0000_0010_0000_0000 * (c + 1) + longint'($urandom_range(1 << 16));
      s.col[c].null_bitmap = chance(30) ?
          64'h0000_00A0_0000_0000 + longint'($urandom_range(1 << 12)) : 0;
    end
    tag_scan(s);
    if (mode == ScanGather) begin
      for (longint unsigned i = 0; i < s.row_start + s.row_count; i++) begin
        write_u64(s.rowid_list + i * 8, longint'($urandom_range(rowid_spread - 1)));
      end
    end
    return s;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_ctrl_random();
    current = "test_rd_ctrl_random";
    do_reset();
    for (int c = 0; c < 3; c++) begin
      for (int i = 0; i < 200; i++)
      ctrl_todo[c].push_back(random_ctrl(c, 64'h1_0000_0000 * (c + 1)));
    end
    wait_idle(200000);
    for (int c = 0; c < 3; c++)
      if (ctrl_done[c] != 200) fail($sformatf("client %0d finished %0d", c, ctrl_done[c]));
    finish_test();
  endtask

  task automatic test_bulk_random();
    current = "test_rd_bulk_random";
    do_reset();
    for (int k = 0; k < 3; k++) begin
      for (int i = 0; i < 60; i++)
      bulk_todo[k].push_back(random_bulk(k, 64'h8_0000_0000 * (k + 1), 200));
      bulk_todo[k].push_back('{addr: 64'h9_0000_0000, beats: 16'd0, pasid: '0, job: '0});
    end
    for (int c = 0; c < 3; c++) begin
      for (int i = 0; i < 50; i++)
      ctrl_todo[c].push_back(random_ctrl(c, 64'h1_0000_0000 * (c + 1)));
    end
    wait_idle(400000);
    for (int k = 0; k < 3; k++)
      if (bulk_done[k] != 60) fail($sformatf("bulk %0d finished %0d", k, bulk_done[k]));
    finish_test();
  endtask

  task automatic test_scan(scan_mode_e mode, string name, int count, int max_rows);
    current = name;
    do_reset();
    for (int i = 0; i < count; i++) run_scan(random_scan(mode, max_rows));
    finish_test();
  endtask

  task automatic test_scan_mixed();
    current = "test_rd_scan_with_clients";
    do_reset();
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < 30; i++)
      bulk_todo[k].push_back(random_bulk(k, 64'h8_0000_0000 * (k + 1), 300));
    end
    for (int c = 0; c < 3; c++) begin
      for (int i = 0; i < 100; i++)
      ctrl_todo[c].push_back(random_ctrl(c, 64'h1_0000_0000 * (c + 1)));
    end
    for (int i = 0; i < 6; i++) run_scan(random_scan(scan_mode_e'(i % 3), 400));
    wait_idle(400000);
    finish_test();
  endtask

  // A scan whose consumer stops must leave fetch and control reads moving
  task automatic test_stalled_consumer();
    scan_cmd_t s;
    int prior[3];
    current = "test_rd_stalled_consumer";
    do_reset();
    s = random_scan(ScanColumns, 1);
    s.row_count = 64'd20000;
    s.num_columns = 4'd1;
    s.col[0].width = 8'd64;
    s.col[0].stride = 16'd64;
    s.col[0].null_bitmap = '0;
    expect_scan(s);
    col_hold = 1'b1;
    @(negedge clk);
    scan_cmd = s;
    scan_cmd_valid = 1'b1;
    do @(posedge clk); while (!scan_cmd_ready);
    @(negedge clk);
    scan_cmd_valid = 1'b0;
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < 20; i++)
      bulk_todo[k].push_back(random_bulk(k, 64'h8_0000_0000 * (k + 1), 100));
    end
    bulk_todo[2].push_back(random_bulk(2, 64'h20_0000_0000, 40));
    wait_cycles(3000);
    for (int c = 0; c < 3; c++) begin
      prior[c] = ctrl_done[c];
      for (int i = 0; i < 40; i++)
      ctrl_todo[c].push_back(random_ctrl(c, 64'h1_0000_0000 * (c + 1)));
    end
    wait_idle(20000);
    for (int c = 0; c < 3; c++) begin
      if (ctrl_done[c] - prior[c] != 40) fail($sformatf("client %0d blocked by the scan", c));
      if (ctrl_worst[c] > 600) fail($sformatf("client %0d waited %0d cycles", c, ctrl_worst[c]));
    end
    col_hold = 1'b0;
    while (scan_exp.size() != 0) @(posedge clk);
    wait_cycles(10);
    finish_test();
  endtask

  // A gather holding every ID it may borrow, first with its consumer
  // stopped and then flowing: control reads keep moving and a fetch on an
  // idle fetch ID reaches ARVALID within its budget while signal reads are
  // on the port
  task automatic test_stalled_gather();
    scan_cmd_t s;
    int prior[3];
    int rows;
    longint unsigned t0;
    longint unsigned worst;
    int done_prior;
    current = "test_rd_stalled_gather";
    do_reset();
    rows = 3000;
    s = random_scan(ScanGather, 1);
    s.row_start = 0;
    s.row_count = longint'(rows);
    s.num_columns = 4'd1;
    s.col[0].width = 8'd8;
    s.col[0].stride = 16'd8;
    s.col[0].null_bitmap = '0;
    s.col[0].base = 64'h10_0000_0000;
    tag_scan(s);
    for (int i = 0; i < rows; i++) begin
      write_u64(s.rowid_list + longint'(i) * 8, longint'($urandom_range((1 << 20) - 1)));
    end
    expect_scan(s);
    scan_now = s;
    gather_active = 1'b1;
    col_hold = 1'b1;
    done_prior = scan_done_seen;
    @(negedge clk);
    scan_cmd = s;
    scan_cmd_valid = 1'b1;
    do @(posedge clk); while (!scan_cmd_ready);
    @(negedge clk);
    scan_cmd_valid = 1'b0;
    wait_cycles(1500);
    if (dut.u_track.scan_held_q != 7'(opw_rd_pkg::RdGatherCap))
      fail($sformatf("stalled gather holds %0d IDs", dut.u_track.scan_held_q));

    // Control reads and a refill while the consumer is stopped
    for (int c = 0; c < 3; c++) begin
      prior[c] = ctrl_done[c];
      for (int i = 0; i < 40; i++) ctrl_todo[c].push_back(random_ctrl(c, 64'h1_0000_0000 * (c + 1)));
    end
    bulk_todo[0].push_back(random_bulk(0, 64'h8_0000_0000, 100));
    while (ctrl_todo[0].size() + ctrl_todo[1].size() + ctrl_todo[2].size() +
           ctrl_exp[0].size() + ctrl_exp[1].size() + ctrl_exp[2].size() != 0) begin
      @(posedge clk);
    end
    for (int c = 0; c < 3; c++) begin
      if (ctrl_done[c] - prior[c] != 40) fail($sformatf("client %0d blocked by the gather", c));
      if (ctrl_worst[c] > 600) fail($sformatf("client %0d waited %0d cycles", c, ctrl_worst[c]));
    end

    // The refill moves on the bulk IDs that the gather never holds
    t0 = cycle;
    while (bulk_done[0] == 0 && cycle - t0 < 20000) @(posedge clk);
    if (bulk_done[0] == 0) fail("refill blocked by the stalled gather");

    // The consumer resumes and the gather ends
    col_hold = 1'b0;
    wait_idle(100000);
    while (scan_done_seen == done_prior) @(posedge clk);
    if (scan_exp.size() != 0) fail($sformatf("%0d column beats missing", scan_exp.size()));

    // A flowing gather at its cap, two signal reads on the port, and fetches
    // on an idle fetch ID, at the latency of the rate targets
    latency = 300;
    jitter = 0;
    stall_pct = 5;
    for (int i = 0; i < 4096; i++) begin
      write_u64(s.rowid_list + longint'(i) * 8, longint'($urandom_range((1 << 20) - 1)));
    end
    s.row_count = 64'd4096;
    fork
      run_scan(s);
    join_none
    while (dut.u_track.scan_held_q != 7'(opw_rd_pkg::RdGatherCap)) @(posedge clk);
    worst = 0;
    for (int i = 0; i < 8; i++) begin
      ctrl_todo[1].push_back(random_ctrl(1, 64'h2_0000_0000));
      ctrl_todo[1].push_back(random_ctrl(1, 64'h2_0000_0000));
      while (outstanding_by_id[1] != 2) @(posedge clk);
      wait_cycles($urandom_range(20, 1));
      ctrl_todo[0].push_back(random_ctrl(0, 64'h1_0000_0000));
      do @(posedge clk); while (!ctrl_req_valid[0]);
      t0 = cycle;
      while (!(ar_valid && ar.id == 6'd0)) @(posedge clk);
      if (cycle - t0 > worst) worst = cycle - t0;
      if (dut.u_track.scan_held_q < 7'(opw_rd_pkg::RdGatherCap - 2))
        fail($sformatf("gather held only %0d IDs at the fetch", dut.u_track.scan_held_q));
      while (ctrl_exp[0].size() + ctrl_exp[1].size() != 0) @(posedge clk);
    end
    $display("fetch dispatch beside a gather and signal reads: %0d cycles to ARVALID", worst);
    if (worst > 4) fail($sformatf("fetch dispatch took %0d cycles beside the gather", worst));
    while (gather_active) @(posedge clk);
    latency = 20;
    jitter = 30;
    stall_pct = 10;
    finish_test();
  endtask

  task automatic test_error_and_kill();
    rd_bulk_req_t q;
    int seen;
    current = "test_rd_error_and_kill";
    do_reset();
    bulk_drop_check = 1'b0;

    // Error on a refill: reported once with the job, later beats of the job dropped
    err_lo = 64'h8_0000_4000;
    err_hi = 64'h8_0000_4400;
    q = '{addr: 64'h8_0000_3000, beats: 16'd128, pasid: 20'h0, job: 4'd7};
    bulk_todo[0].push_back(q);
    wait_cycles(3000);
    seen = 0;
    foreach (err_seen[i]) begin
      if (err_seen[i].job == 4'd7 && err_seen[i].code == StatusMemoryError) begin
        seen++;
        if (err_seen[i].addr != 64'h8_0000_4000)
          fail($sformatf("error address %h", err_seen[i].addr));
      end
    end
    if (seen != 1) fail($sformatf("%0d error reports for job 7", seen));
    if (bulk_beat[0] > 64 + 1) fail($sformatf("%0d beats delivered past the error", bulk_beat[0]));
    @(negedge clk);
    job_kill[7] = 1'b1;
    wait_cycles(5);
    job_kill[7] = 1'b0;

    // Control error: flag on the beat, no job report
    err_seen.delete();
    ctrl_todo[2].push_back('{addr: 64'h8_0000_4000, beats: 5'd2, pasid: '0, job: 4'd3,
                           tag: 6'd9});
    wait_cycles(500);
    if (err_seen.size() != 0) fail("control read reported as a job error");
    err_lo = 0;
    err_hi = 0;

    // Kill a chain job mid-stream: its data stops, IDs come back
    bulk_exp[2].delete();
    bulk_beat[2] = 0;
    bulk_todo[2].push_back('{addr: 64'h30_0000_0000, beats: 16'd2000, pasid: '0, job: 4'd9});
    wait_cycles(400);
    @(negedge clk);
    job_kill[9] = 1'b1;
    wait_cycles(1500);
    job_kill[9] = 1'b0;
    bulk_exp[0].delete();
    bulk_exp[2].delete();
    bulk_beat[0] = 0;
    bulk_beat[2] = 0;
    bulk_drop_check = 1'b1;
    for (int k = 0; k < 3; k++) begin
      for (int i = 0; i < 20; i++)
      bulk_todo[k].push_back(random_bulk(k, 64'h8_0000_0000 * (k + 1), 200));
    end
    wait_idle(100000);
    finish_test();
  endtask

  // Chain bursts in request order on read ID 3: many in flight at a long
  // random latency beside bulk traffic, an error flag passed on with its beat,
  // and a kill while bursts are on the port
  task automatic test_chain_bursts();
    longint unsigned t0;
    longint unsigned worst;
    rd_bulk_req_t q;
    int seen;
    current = "test_rd_chain_bursts";
    latency = 300;
    jitter = 100;
    stall_pct = 5;
    do_reset();
    max_chain = 0;

    // Whole 1 KiB blocks, as the walker asks for them, and refills beside them
    for (int i = 0; i < 120; i++) begin
      q = '0;
      q.pasid = pasid_t'($urandom);
      q.addr = 64'h50_0000_0000 + (longint'($urandom_range(1 << 14)) << 10);
      q.addr[59:40] = q.pasid;
      q.beats = 16'($urandom_range(16, 1));
      q.addr = q.addr + longint'(16 - int'(q.beats)) * 64;
      q.job = 4'd5;
      bulk_todo[2].push_back(q);
    end
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < 40; i++)
      bulk_todo[k].push_back(random_bulk(k, 64'h8_0000_0000 * (k + 1), 200));
    end

    // Fetch dispatch while the chain and bulk clients load the port
    wait_cycles(600);
    worst = 0;
    for (int i = 0; i < 10; i++) begin
      ctrl_todo[0].push_back(random_ctrl(0, 64'h1_0000_0000));
      do @(posedge clk); while (!ctrl_req_valid[0]);
      t0 = cycle;
      while (!(ar_valid && ar.id == 6'd0)) @(posedge clk);
      if (cycle - t0 > worst) worst = cycle - t0;
      wait_cycles($urandom_range(40, 1));
    end
    $display("fetch dispatch under chain load: %0d cycles to ARVALID", worst);
    if (worst > 16) fail($sformatf("fetch dispatch took %0d cycles under chain load", worst));
    wait_idle(400000);
    $display("chain bursts in flight: at most %0d (limit 21)", max_chain);
    if (max_chain < 17) fail($sformatf("only %0d chain bursts in flight", max_chain));
    for (int k = 0; k < 3; k++)
      if (bulk_done[k] != ((k == 2) ? 120 : 40))
        fail($sformatf("bulk %0d finished %0d", k, bulk_done[k]));

    // One chain beat with an error response: passed on, the job goes on
    err_seen.delete();
    chain_errors_seen = 0;
    err_lo = 64'h60_0000_0540;
    err_hi = err_lo + 64;
    for (int i = 0; i < 8; i++) begin
      bulk_todo[2].push_back('{addr: 64'h60_0000_0000 + longint'(i) * 1024, beats: 16'd16,
                               pasid: '0, job: 4'd6});
    end
    wait_idle(100000);
    if (chain_errors_seen != 1) fail($sformatf("%0d chain beats flagged", chain_errors_seen));
    if (err_seen.size() != 0) fail("chain beat error reported as a job error");
    if (bulk_done[2] != 128) fail($sformatf("chain finished %0d bursts", bulk_done[2]));
    err_lo = 0;
    err_hi = 0;

    // Kill with chain bursts on the port: nothing reaches the client, the job
    // stays busy until the last beat is back, and the next job reads normally
    bulk_drop_check = 1'b0;
    for (int i = 0; i < 60; i++) begin
      bulk_todo[2].push_back('{addr: 64'h70_0000_0000 + longint'(i) * 1024, beats: 16'd16,
                               pasid: '0, job: 4'd9});
    end
    while (outstanding_by_id[3] < 12) @(posedge clk);
    @(negedge clk);
    job_kill[9] = 1'b1;
    wait_cycles(2);
    seen = 0;
    while (outstanding_by_id[3] != 0) begin
      @(posedge clk);
      if (!job_busy[9]) seen++;
    end
    if (seen != 0) fail("job not busy while its chain bursts were on the port");
    wait_cycles(8);
    if (job_busy[9]) fail("job still busy after its chain bursts drained");
    if (job_busy != '0) fail($sformatf("busy jobs %b after the drain", job_busy));
    @(negedge clk);
    job_kill[9] = 1'b0;
    bulk_todo[2].delete();
    bulk_exp[2].delete();
    bulk_beat[2] = 0;
    wait_cycles(20);
    bulk_drop_check = 1'b1;
    for (int i = 0; i < 30; i++) begin
      q = random_bulk(2, 64'h20_0000_0000, 16);
      q.job = 4'd9;
      bulk_todo[2].push_back(q);
    end
    wait_idle(100000);
    if (job_busy != '0) fail("jobs busy after the last test reads");
    latency = 20;
    jitter = 30;
    stall_pct = 10;
    finish_test();
  endtask

  task automatic test_reset_mid_traffic();
    current = "test_rd_reset_mid_traffic";
    do_reset();
    for (int k = 0; k < 3; k++) begin
      for (int i = 0; i < 20; i++)
      bulk_todo[k].push_back(random_bulk(k, 64'h8_0000_0000 * (k + 1), 200));
    end
    fork
      run_scan(random_scan(ScanColumns, 2000));
    join_none
    wait_cycles(700);
    disable fork;
    do_reset();

    // A request presented in the first cycle after reset
    ctrl_todo[0].push_back(random_ctrl(0, 64'h1_0000_0000));
    for (int i = 0; i < 3; i++) run_scan(random_scan(ScanColumns, 300));
    for (int k = 0; k < 3; k++) begin
      for (int i = 0; i < 10; i++)
      bulk_todo[k].push_back(random_bulk(k, 64'h8_0000_0000 * (k + 1), 100));
    end
    wait_idle(100000);
    if (ctrl_done[0] != 1) fail("first request after reset lost");
    finish_test();
  endtask

  // A scan whose job is killed or hits an error ends with that status and drops its data
  task automatic test_scan_abort();
    scan_cmd_t s;
    int prior;
    current = "test_rd_scan_abort";
    do_reset();
    for (int round = 0; round < 2; round++) begin
      s = random_scan(ScanColumns, 1);
      s.job = 4'd11;
      s.row_count = 64'd30000;
      s.num_columns = 4'd3;
      if (round == 1) begin
        err_lo = s.col[1].base + 64'd20000 * s.col[1].stride;
        err_lo[5:0] = 6'd0;
        err_hi = err_lo + 64'd64;
      end
      prior = scan_done_seen;
      scan_check = 1'b0;
      @(negedge clk);
      scan_cmd = s;
      scan_cmd_valid = 1'b1;
      do @(posedge clk); while (!scan_cmd_ready);
      @(negedge clk);
      scan_cmd_valid = 1'b0;
      if (round == 0) begin
        wait_cycles(3000);
        @(negedge clk);
        job_kill[11] = 1'b1;
      end
      while (scan_done_seen == prior) @(posedge clk);
      if (scan_done.job != 4'd11) fail("scan done job");
      if (round == 0 && scan_done.status != StatusAborted) fail("killed scan status");
      if (round == 1 && scan_done.status != StatusMemoryError) fail("failed scan status");
      if (round == 1) begin
        automatic int seen = 0;
        foreach (err_seen[i]) if (err_seen[i].job == 4'd11) seen++;
        if (seen != 1) fail($sformatf("%0d error reports for the scan", seen));
        job_kill[11] = 1'b1;
      end
      wait_cycles(10);
      job_kill[11] = 1'b0;
      err_lo = 0;
      err_hi = 0;
      scan_exp.delete();
      scan_check = 1'b1;
      wait_cycles(10);

      // The same job scans again once its kill has ended
      s = random_scan(ScanColumns, 200);
      s.job = 4'd11;
      run_scan(s);
    end
    finish_test();
  endtask

  // Cycles from a fetch request to its ARVALID on an idle port, against a budget of 4
  task automatic test_fetch_dispatch();
    longint unsigned t0;
    longint unsigned worst;
    current = "test_rd_fetch_dispatch";
    do_reset();
    worst = 0;
    for (int i = 0; i < 20; i++) begin
      wait_idle(10000);
      wait_cycles($urandom_range(20, 1));
      ctrl_todo[0].push_back(random_ctrl(0, 64'h1_0000_0000));
      do @(posedge clk); while (!ctrl_req_valid[0]);
      t0 = cycle;
      while (!(ar_valid && ar.id == 6'd0)) @(posedge clk);
      if (cycle - t0 > worst) worst = cycle - t0;
    end
    wait_idle(10000);
    $display("fetch dispatch: %0d cycles from request valid to ARVALID (budget 4)", worst);
    if (worst > 4) fail($sformatf("fetch dispatch took %0d cycles", worst));
    finish_test();
  endtask

  task automatic measure_scan_rate(int width, int columns, string label);
    scan_cmd_t s;
    longint unsigned start;
    int beats0;
    s = random_scan(ScanColumns, 1);
    s.row_start = 0;
    s.row_count = 64'd32768 * 64 / (width * columns);
    s.num_columns = 4'(columns);
    for (int c = 0; c < 8; c++) begin
      s.col[c].width = 8'(width);
      s.col[c].stride = 16'(width);
      s.col[c].null_bitmap = '0;
      s.col[c].base = 64'h10_0000_0000 * (c + 1);
    end
    tag_scan(s);
    beats0 = scan_beats_seen;
    start  = cycle;
    run_scan(s);
    $display("scan rate %s: %0.3f beats/cycle (%0d beats, %0d cycles, latency %0d, stalls %0d%%)",
             label, real'(scan_beats_seen - beats0) / real'(cycle - start),
             scan_beats_seen - beats0, cycle - start, latency, stall_pct);
  endtask

  // Gather of one column: rows a cycle, and AR bursts a row
  // With a gap, row IDs increase by 1 to gap, as after a filter; otherwise they are random
  task automatic measure_gather_rate(int width, int columns, int spread, int gap, string label);
    scan_cmd_t s;
    longint unsigned start;
    longint unsigned ars0;
    int rows;
    rows = 4096;
    s = random_scan(ScanGather, 1);
    s.row_start = 0;
    s.row_count = longint'(rows);
    s.num_columns = 4'(columns);
    for (int c = 0; c < 8; c++) begin
      s.col[c].width = 8'(width);
      s.col[c].stride = 16'(width);
      s.col[c].null_bitmap = '0;
      s.col[c].base = 64'h10_0000_0000 * (c + 1);
    end
    tag_scan(s);
    begin
      longint unsigned id;
      id = 0;
      for (int i = 0; i < rows; i++) begin
        id = (gap > 0) ? id + longint'($urandom_range(gap, 1)) :
            longint'($urandom_range(spread - 1));
        write_u64(s.rowid_list + longint'(i) * 8, id);
      end
    end
    ars0  = ar_count;
    start = cycle;
    run_scan(s);
    $display(
        "gather rate %s: %0.3f rows/cycle (%0d rows, %0d cycles, %0.2f bursts a row, latency %0d)",
        label, real'(rows) / real'(cycle - start), rows, cycle - start,
        real'(ar_count - ars0) / real'(rows), latency);
  endtask

  // Every row of one 8-byte column, gathered in order and scanned, in rows a cycle
  task automatic measure_ordered_gather(int rows);
    scan_cmd_t s;
    longint unsigned start;
    real gather_rate;
    real scan_rate;
    s = random_scan(ScanGather, 1);
    s.row_start = 0;
    s.row_count = longint'(rows);
    s.num_columns = 4'd1;
    s.col[0].width = 8'd8;
    s.col[0].stride = 16'd8;
    s.col[0].null_bitmap = '0;
    s.col[0].base = 64'h10_0000_0000;
    tag_scan(s);
    for (int i = 0; i < rows; i++) write_u64(s.rowid_list + longint'(i) * 8, longint'(i));
    start = cycle;
    run_scan(s);
    gather_rate = real'(rows) / real'(cycle - start);
    s.mode = ScanColumns;
    start = cycle;
    run_scan(s);
    scan_rate = real'(rows) / real'(cycle - start);
    $display("ordered gather of every row: %0.3f rows/cycle, scan of the column: %0.3f rows/cycle (%0d rows, %0.1f%% of the scan)",
             gather_rate, scan_rate, rows, 100.0 * gather_rate / scan_rate);
  endtask

  task automatic test_gather_rate();
    current = "perf_rd_gather_rate";
    latency = 300;
    jitter = 0;
    stall_pct = 5;
    col_ready_pct = 95;
    do_reset();
    measure_gather_rate(8, 1, 1 << 20, 0, "one 8-byte column, random rows over 8 MiB");
    measure_gather_rate(8, 1, 0, 3, "one 8-byte column, increasing rows, gaps of 1 to 3");
    measure_ordered_gather(32768);
    measure_gather_rate(4, 4, 1 << 20, 0, "four 4-byte columns, random rows");
    measure_gather_rate(4, 4, 0, 3, "four 4-byte columns, increasing rows, gaps of 1 to 3");
    latency = 20;
    jitter = 30;
    stall_pct = 10;
    finish_test();
  endtask

  task automatic test_scan_rate();
    current = "perf_rd_scan_rate";
    latency = 300;
    jitter = 0;
    stall_pct = 5;
    col_ready_pct = 95;
    do_reset();
    measure_scan_rate(8, 1, "one 8-byte column");
    measure_scan_rate(64, 1, "one 64-byte column");
    measure_scan_rate(8, 4, "four 8-byte columns");
    measure_scan_rate(2, 8, "eight 2-byte columns");
    measure_scan_rate(1, 2, "two 1-byte columns");
    measure_scan_rate(4, 3, "three 4-byte columns");
    latency = 20;
    jitter = 30;
    stall_pct = 10;
    finish_test();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = Seed;
    void'($urandom(seed));
    job_kill = '0;
    scan_cmd = '0;
    scan_cmd_valid = 1'b0;
    foreach (ctrl_req[c]) ctrl_req[c] = '0;
    bulk_req = '0;

    test_ctrl_random();
    test_bulk_random();
    test_scan(ScanColumns, "test_rd_scan_columns", 40, 300);
    test_scan(ScanColumns, "test_rd_scan_columns_long", 8, 3000);
    test_scan(ScanColumns, "test_rd_scan_columns_empty", 3, 0);
    test_scan(ScanGather, "test_rd_scan_gather", 12, 150);
    rowid_spread = 200;
    test_scan(ScanGather, "test_rd_scan_gather_clustered", 16, 150);
    rowid_spread = 100001;
    test_scan(ScanRecords, "test_rd_scan_records", 20, 300);
    test_scan_mixed();
    test_stalled_consumer();
    test_stalled_gather();
    test_error_and_kill();
    test_chain_bursts();
    test_reset_mid_traffic();
    test_scan_abort();
    test_fetch_dispatch();
    test_scan_rate();
    test_gather_rate();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "opw_rd unit tests failed");
    $finish;
  end

  initial begin
    wait (cycle == Watchdog);
    $display("watchdog expired in %s", current);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
