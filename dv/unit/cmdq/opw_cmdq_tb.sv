// =============================================================================
// opw_cmdq_tb.sv : Self-checking unit testbench of opw_cmdq
// =============================================================================

module opw_cmdq_tb;
  import opw_pkg::*;

  localparam opw_cfg_t Cfg = '{
      NumQueues: 8,
      NumJobs: 16,
      SpmBankLines: 2048,
      RdOutstanding: 64,
      RdRobBeats: 1024,
      RdFetchPool: 4,
      RdScanCap: 24,
      RdRefillCap: 16,
      WrOutstanding: 32,
      ErrLogDepth: 16,
      MergeLeaves: 32,
      SignalPollCycles: 256,
      FetchBackoff: 64
  };
  localparam int TbQueues = 8;
  localparam int TestWatchdog = 100000;
  localparam int Never = 32'h7FFF_FFFF;
  localparam int NumTests = 37;
  localparam int RingBase = 32'h0010_0000;
  localparam int ReadBase = 32'h0080_0000;
  localparam int SignalBase = 32'h0090_0000;
  localparam int RecordBase = 32'h00A0_0000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic                enable;
  logic         [31:0] backoff;
  logic         [31:0] poll_interval;
  doorbell_t           doorbell;
  logic                doorbell_valid;
  logic                doorbell_ready;
  qreg_req_t           qreg_req;
  logic                qreg_req_valid;
  logic                qreg_req_ready;
  qreg_rsp_t           qreg_rsp;
  logic                qreg_rsp_valid;
  err_event_t          err_event;
  logic                err_event_valid;
  logic                err_event_ready;
  rd_ctrl_req_t        fetch_req;
  logic                fetch_req_valid;
  logic                fetch_req_ready;
  rd_ctrl_rsp_t        fetch_rsp;
  logic                fetch_rsp_valid;
  logic                fetch_rsp_ready;
  rd_ctrl_req_t        signal_req;
  logic                signal_req_valid;
  logic                signal_req_ready;
  rd_ctrl_rsp_t        signal_rsp;
  logic                signal_rsp_valid;
  logic                signal_rsp_ready;
  wr_ctrl_req_t        wr_req;
  logic                wr_req_valid;
  logic                wr_req_ready;
  wr_ctrl_rsp_t        wr_rsp;
  logic                wr_rsp_valid;
  logic                wr_rsp_ready;
  addr_t               signal_note;
  logic                signal_note_valid;
  launch_t             launch;
  logic                launch_valid;
  logic                launch_ready;
  retire_t             retire;
  logic                retire_valid;
  logic                retire_ready;
  queue_id_t           abort_queue;
  status_e             abort_code;
  logic                abort_valid;
  logic                abort_ready;
  perf_event_t         perf;
  logic                busy;

  opw_cmdq #(
      .Cfg(Cfg)
  ) dut (
      .clk_i              (clk),
      .rst_sync_ni        (rst_n),
      .enable_i           (enable),
      .backoff_i          (backoff),
      .poll_interval_i    (poll_interval),
      .doorbell_i         (doorbell),
      .doorbell_valid_i   (doorbell_valid),
      .doorbell_ready_o   (doorbell_ready),
      .qreg_req_i         (qreg_req),
      .qreg_req_valid_i   (qreg_req_valid),
      .qreg_req_ready_o   (qreg_req_ready),
      .qreg_rsp_o         (qreg_rsp),
      .qreg_rsp_valid_o   (qreg_rsp_valid),
      .err_event_o        (err_event),
      .err_event_valid_o  (err_event_valid),
      .err_event_ready_i  (err_event_ready),
      .fetch_req_o        (fetch_req),
      .fetch_req_valid_o  (fetch_req_valid),
      .fetch_req_ready_i  (fetch_req_ready),
      .fetch_rsp_i        (fetch_rsp),
      .fetch_rsp_valid_i  (fetch_rsp_valid),
      .fetch_rsp_ready_o  (fetch_rsp_ready),
      .signal_req_o       (signal_req),
      .signal_req_valid_o (signal_req_valid),
      .signal_req_ready_i (signal_req_ready),
      .signal_rsp_i       (signal_rsp),
      .signal_rsp_valid_i (signal_rsp_valid),
      .signal_rsp_ready_o (signal_rsp_ready),
      .wr_req_o           (wr_req),
      .wr_req_valid_o     (wr_req_valid),
      .wr_req_ready_i     (wr_req_ready),
      .wr_rsp_i           (wr_rsp),
      .wr_rsp_valid_i     (wr_rsp_valid),
      .wr_rsp_ready_o     (wr_rsp_ready),
      .signal_note_i      (signal_note),
      .signal_note_valid_i(signal_note_valid),
      .launch_o           (launch),
      .launch_valid_o     (launch_valid),
      .launch_ready_i     (launch_ready),
      .retire_i           (retire),
      .retire_valid_i     (retire_valid),
      .retire_ready_o     (retire_ready),
      .abort_queue_o      (abort_queue),
      .abort_code_o       (abort_code),
      .abort_valid_o      (abort_valid),
      .abort_ready_i      (abort_ready),
      .perf_o             (perf),
      .busy_o             (busy)
  );

  // ===========================================================================
  // Checks and bookkeeping
  // ===========================================================================

  int passed = 0;
  int failed = 0;
  int errors = 0;
  int cycle = 0;
  int test_start = 0;
  string test_name;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      $display("  %0d %s: %s", cycle, test_name, message);
    end
  endfunction

  // ===========================================================================
  // Host memory
  // ===========================================================================

  beat_t memory [logic [57:0]];
  bit    error_beats [logic [57:0]];

  function automatic beat_t read_beat(addr_t addr);
    return memory.exists(addr[63:6]) ? memory[addr[63:6]] : '0;
  endfunction

  function automatic void write_beat(addr_t addr, beat_t data, strb_t strb);
    beat_t value = read_beat(addr);
    for (int b = 0; b < 64; b++) begin
      if (strb[b]) value[8*b+:8] = data[8*b+:8];
    end
    memory[addr[63:6]] = value;
  endfunction

  function automatic logic [63:0] read_word64(addr_t addr);
    beat_t value = read_beat(addr);
    return value[8*addr[5:0]+:64];
  endfunction

  function automatic logic [31:0] read_word32(addr_t addr);
    beat_t value = read_beat(addr);
    return value[8*addr[5:0]+:32];
  endfunction

  // ===========================================================================
  // Environment knobs
  // ===========================================================================

  int stall_percent = 0;
  int read_latency_min = 2;
  int read_latency_max = 6;
  bit sched_auto_retire = 1'b1;
  bit launch_hold = 1'b0;
  int launch_pulse = -1;  // cycle in which launch_ready is raised whatever the hold
  bit write_hold = 1'b0;

  function automatic bit go();
    return $urandom_range(99) >= stall_percent;
  endfunction

  // ===========================================================================
  // Read client model (fetch and signal)
  // ===========================================================================

  typedef struct {
    rd_ctrl_req_t req;
    int           due;
  } rd_pending_t;

  rd_pending_t fetch_pending     [$];
  rd_pending_t signal_pending    [$];
  int          fetch_accept_cycle[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_pending.delete();
      signal_pending.delete();
      fetch_req_ready  <= 1'b0;
      fetch_rsp_valid  <= 1'b0;
      signal_req_ready <= 1'b0;
      signal_rsp_valid <= 1'b0;
    end else begin
      if (fetch_req_valid && fetch_req_ready) begin
        fetch_pending.push_back('{fetch_req,
                                cycle + $urandom_range(read_latency_max, read_latency_min)});
        fetch_accept_cycle.push_back(cycle);
      end
      if (fetch_rsp_valid && fetch_rsp_ready) begin
        void'(fetch_pending.pop_front());
      end
      if (signal_req_valid && signal_req_ready) begin
        signal_pending.push_back('{signal_req,
                                 cycle + $urandom_range(read_latency_max, read_latency_min)});
      end
      if (signal_rsp_valid && signal_rsp_ready) begin
        void'(signal_pending.pop_front());
      end
      fetch_req_ready  <= go() && fetch_pending.size() < Cfg.RdFetchPool;
      signal_req_ready <= go();

      // The beat is read when it is presented, as a single-copy atomic read.
      if (!fetch_rsp_valid || fetch_rsp_ready) begin
        fetch_rsp_valid <= 1'b0;
        if (fetch_pending.size() > 0 && fetch_pending[0].due <= cycle && go()) begin
          fetch_rsp_valid <= 1'b1;
          fetch_rsp.data  <= read_beat(fetch_pending[0].req.addr);
          fetch_rsp.tag   <= fetch_pending[0].req.tag;
          fetch_rsp.last  <= 1'b1;
          fetch_rsp.error <= error_beats.exists(fetch_pending[0].req.addr[63:6]);
        end
      end

      if (!signal_rsp_valid || signal_rsp_ready) begin
        signal_rsp_valid <= 1'b0;
        if (signal_pending.size() > 0 && signal_pending[0].due <= cycle && go()) begin
          signal_rsp_valid <= 1'b1;
          signal_rsp.data  <= read_beat(signal_pending[0].req.addr);
          signal_rsp.tag   <= signal_pending[0].req.tag;
          signal_rsp.last  <= 1'b1;
          signal_rsp.error <= error_beats.exists(signal_pending[0].req.addr[63:6]);
        end
      end
    end
  end

  // ===========================================================================
  // Write client model
  // ===========================================================================

  typedef struct {
    wr_ctrl_req_t req;
    int           due;
  } wr_pending_t;

  wr_pending_t wr_pending     [$];
  bit          fail_writes_to [logic [57:0]];
  int          header_releases[int]          [int];  // queue, slot index
  int          record_writes;

  always @(posedge clk or negedge rst_n) begin
    wr_pending_t entry;
    bit failing;
    if (!rst_n) begin
      wr_pending.delete();
      wr_req_ready <= 1'b0;
      wr_rsp_valid <= 1'b0;
    end else begin
      if (wr_req_valid && wr_req_ready) begin
        wr_pending.push_back('{wr_req, cycle + $urandom_range(8, 2)});
      end
      if (wr_rsp_valid && wr_rsp_ready) begin
        wr_rsp_valid <= 1'b0;
      end
      wr_req_ready <= go();
      if (wr_pending.size() > 0 && wr_pending[0].due <= cycle && go() && !write_hold
          && !(wr_rsp_valid && !wr_rsp_ready)) begin
        entry   = wr_pending.pop_front();
        failing = fail_writes_to.exists(entry.req.addr[63:6]);
        if (!failing) write_beat(entry.req.addr, entry.req.data, entry.req.strb);
        if (entry.req.strb == strb_t'(2'b11)) begin
          header_releases[entry.req.tag][entry.req.addr[63:6]]++;
        end
        if (entry.req.strb == '1) record_writes++;
        wr_rsp_valid <= 1'b1;
        wr_rsp.tag   <= entry.req.tag;
        wr_rsp.error <= failing;
      end
    end
  end

  // ===========================================================================
  // Scheduler model
  // ===========================================================================

  typedef struct {
    launch_t info;
    int      due;
    status_e status;
  } job_t;

  job_t    jobs_running  [$];
  launch_t launched      [$];
  int      abort_seen    [$];
  retire_t retire_queue  [$];
  bit      software_abort[int];
  status_e abort_cause   [int];  // queues whose abort may meet an error of their own
  int      retire_stalls;

  // Completion signal as software reads it
  function automatic logic [63:0] expected_signal(status_e status);
    if (status == StatusOk) return 64'd0;
    if (status == StatusSuspended) return 64'd2;
    return 64'(-longint'(status));
  endfunction

  // The record stands for opw_sched's write through opw_wr, which also
  // raises signal_note.
  task automatic write_record(launch_t info, status_e status);
    completion_t record = '0;
    record.signal       = expected_signal(status);
    record.status       = status;
    record.queue_id     = 16'(info.queue_id);
    record.packet_index = info.packet_index;
    write_beat(info.packet.completion_addr, beat_t'(record), '1);
    signal_note_valid <= 1'b1;
    signal_note       <= info.packet.completion_addr;
  endtask

  function automatic int find_job(queue_id_t queue, index_t index);
    foreach (jobs_running[n]) begin
      if (jobs_running[n].info.queue_id == queue && jobs_running[n].info.packet_index == index) begin
        return n;
      end
    end
    return -1;
  endfunction

  function automatic int find_due();
    foreach (jobs_running[n]) if (jobs_running[n].due <= cycle) return n;
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    job_t    job;
    retire_t entry;
    int      n;
    if (!rst_n) begin
      jobs_running.delete();
      launch_ready      <= 1'b0;
      retire_valid      <= 1'b0;
      abort_ready       <= 1'b0;
      signal_note_valid <= 1'b0;
      signal_note       <= '0;
    end else begin
      if (launch_valid && launch_ready) begin
        launched.push_back(launch);
        jobs_running.push_back('{launch, sched_auto_retire ? cycle + $urandom_range(40, 5) : Never,
                               StatusOk});
      end

      // every job of an aborted queue ends, ABORTED for a software abort
      if (abort_valid && abort_ready) begin
        abort_seen.push_back(int'(abort_queue));
        if (abort_cause.exists(int'(abort_queue))) begin
          abort_cause[int'(abort_queue)] = abort_code;
        end else begin
          check(abort_code == (software_abort.exists(int'(abort_queue)) ? StatusAborted :
                               StatusQueueError), "abort carries its cause");
        end
        foreach (jobs_running[m]) begin
          if (jobs_running[m].info.queue_id == abort_queue) begin
            jobs_running[m].status = software_abort.exists(int'(abort_queue)) ? StatusAborted :
                StatusQueueError;
            jobs_running[m].due = cycle + $urandom_range(30, 5);
          end
        end
      end

      launch_ready      <= (go() && !launch_hold) || cycle + 1 == launch_pulse;
      abort_ready       <= go();
      signal_note_valid <= 1'b0;

      // A retire is held until opw_cmdq takes it
      if (retire_valid && retire_ready) begin
        retire_valid <= 1'b0;
      end
      if (retire_valid && !retire_ready) begin
        retire_stalls++;
      end else if (retire_queue.size() > 0) begin
        entry = retire_queue.pop_front();
        retire_valid <= 1'b1;
        retire       <= entry;
        n = find_job(entry.queue_id, entry.packet_index);
        if (n >= 0) begin
          write_record(jobs_running[n].info, entry.status);
          jobs_running.delete(n);
        end
      end else begin
        n = find_due();
        if (n >= 0) begin
          job = jobs_running[n];
          jobs_running.delete(n);
          write_record(job.info, job.status);
          retire_valid        <= 1'b1;
          retire.queue_id     <= job.info.queue_id;
          retire.origin_queue <= job.info.queue_id;
          retire.resume       <= job.info.header.kind == PktResume;
          retire.packet_index <= job.info.packet_index;
          retire.job          <= '0;
          retire.status       <= job.status;
          retire.err_addr     <= '0;
          retire.cmpl_error   <= 1'b0;
          retire.cmpl_addr    <= '0;
        end
      end
    end
  end

  // Barrier starts while a command packet waits in the launch register
  int launch_collisions = 0;
  always @(posedge clk) begin
    if (rst_n && dut.u_core.u_launch.stage_valid_q && dut.u_core.u_launch.is_barrier
        && dut.u_core.u_launch.output_valid_q) begin
      launch_collisions++;
    end
  end

  // Queue states, to time the checks of a queue leaving the active state
  queue_state_e [Cfg.NumQueues-1:0] queue_state;
  assign queue_state = dut.u_table.state_o;

  // Error log entries
  err_event_t logged      [$];
  int         logged_cycle[$];
  always @(posedge clk) begin
    if (rst_n && err_event_valid && err_event_ready) begin
      logged.push_back(err_event);
      logged_cycle.push_back(cycle);
    end
    err_event_ready <= go();
  end

  // ===========================================================================
  // Host driver
  // ===========================================================================

  int ring_log2 [TbQueues];
  bit timed_out;

  // The host tasks sit in a class because Verilator inlines module tasks into
  // every caller, and the one test coroutine then took minutes to compile.
  class opw_cmdq_host;

    static task automatic tick(int n = 1);
      repeat (n) @(posedge clk);
    endtask

    // Ready is sampled in the low phase, where it holds the value of the
    // coming edge. A sample just after the edge may already show the next
    // cycle, and a doorbell was then dropped without a handshake.
    static task automatic wait_ready(ref logic ready);
      do @(negedge clk); while (!ready);
      @(posedge clk);
    endtask

    static task automatic qreg_access(bit write, int queue, int word, logic [31:0] wdata,
                                      output logic [31:0] rdata, output bit error);
      if (write && word == 6 && wdata[1]) software_abort[queue] = 1'b1;
      qreg_req_valid <= 1'b1;
      qreg_req.write <= write;
      qreg_req.queue_id <= queue_id_t'(queue);
      qreg_req.word <= 4'(word);
      qreg_req.wdata <= wdata;
      wait_ready(qreg_req_ready);
      qreg_req_valid <= 1'b0;
      do @(negedge clk); while (!qreg_rsp_valid);
      rdata = qreg_rsp.rdata;
      error = qreg_rsp.error;
      @(posedge clk);
    endtask

    static task automatic qreg_write(int queue, int word, logic [31:0] wdata, bit expect_error = 0);
      logic [31:0] rdata;
      bit error;
      qreg_access(1, queue, word, wdata, rdata, error);
      check(error == expect_error, $sformatf(
            "queue %0d word %0d write error %0b", queue, word, error));
    endtask

    static task automatic qreg_read(int queue, int word, output logic [31:0] rdata);
      bit error;
      qreg_access(0, queue, word, '0, rdata, error);
    endtask

    static task automatic ring(int queue, int value);
      doorbell_valid <= 1'b1;
      doorbell.queue_id <= queue_id_t'(queue);
      doorbell.index <= index_t'(value);
      wait_ready(doorbell_ready);
      doorbell_valid <= 1'b0;
    endtask

    static function automatic addr_t ring_base(int queue);
      return addr_t'(RingBase + queue * 32'h1_0000);
    endfunction

    static function automatic addr_t read_addr(int queue);
      return addr_t'(ReadBase + queue * 64 + 8);
    endfunction

    static task automatic setup_queue(int queue, int size_log2);
      qreg_write(queue, 0, ring_base(queue));
      qreg_write(queue, 1, 0);
      qreg_write(queue, 2, size_log2);
      qreg_write(queue, 3, 20'h100 + queue);
      qreg_write(queue, 4, read_addr(queue));
      qreg_write(queue, 5, 0);
      qreg_write(queue, 9, 0);
      qreg_write(queue, 6, 1);
      ring_log2[queue] = size_log2;
    endtask

    static function automatic addr_t slot_addr(int queue, int index);
      return ring_base(queue) + addr_t'((index % (1 << ring_log2[queue])) * 64);
    endfunction

    // Body first, header last, so the header flip is what hands the slot over
    static function automatic beat_t command_beat(int queue, int index, pkt_type_e kind,
                                                  bit barrier);
      cmd_packet_t packet = '0;
      packet.header.kind = kind;
      packet.header.barrier = barrier;
      packet.descriptor_addr = addr_t'({queue[7:0], index[15:0], 6'd0});
      packet.output_base = addr_t'(32'h4000_0000 + index);
      packet.completion_addr = addr_t'(RecordBase + (queue * 256 + index % 256) * 64);
      return beat_t'(packet);
    endfunction

    static task automatic write_body(int queue, int index, beat_t packet);
      write_beat(slot_addr(queue, index), {packet[511:16], 16'h0000}, '1);
    endtask

    static task automatic write_header(int queue, int index, beat_t packet);
      write_beat(slot_addr(queue, index), packet, strb_t'(2'b11));
    endtask

    static task automatic submit(int queue, int index, beat_t packet);
      write_body(queue, index, packet);
      write_header(queue, index, packet);
    endtask

    static task automatic wait_launches(int count, int limit = 4000);
      int start = cycle;
      while (launched.size() < count && cycle - start < limit) @(posedge clk);
      check(launched.size() >= count, $sformatf("%0d of %0d launches", launched.size(), count));
    endtask

    static task automatic wait_idle(int limit = 8000);
      int start = cycle;
      int quiet = 0;
      while (quiet < 20 && cycle - start < limit) begin
        @(posedge clk);
        quiet = busy ? 0 : quiet + 1;
      end
      check(!busy, "block did not go idle");
    endtask

    static function automatic void check_launch(int n, int queue, int index, beat_t packet);
      cmd_packet_t expected = cmd_packet_t'(packet);
      if (n >= launched.size()) begin
        check(0, $sformatf("launch %0d missing", n));
        return;
      end
      check(
          launched[n].queue_id == queue_id_t'(queue) && launched[n].packet_index == index
          && launched[n].packet == expected && launched[n].pasid == pasid_t'(20'h100 + queue),
          $sformatf(
          "launch %0d: queue %0d index %0d, expected queue %0d index %0d",
          n,
          launched[n].queue_id,
          launched[n].packet_index,
          queue,
          index
          ));
    endfunction

    // ===========================================================================
    // Reset and test framing
    // ===========================================================================

    static task automatic apply_reset();
      rst_n <= 1'b0;
      doorbell_valid <= 1'b0;
      qreg_req_valid <= 1'b0;
      tick(3);
      memory.delete();
      error_beats.delete();
      fail_writes_to.delete();
      header_releases.delete();
      launched.delete();
      abort_seen.delete();
      logged.delete();
      logged_cycle.delete();
      retire_queue.delete();
      software_abort.delete();
      abort_cause.delete();
      retire_stalls = 0;
      fetch_accept_cycle.delete();
      record_writes = 0;
      stall_percent = 0;
      sched_auto_retire = 1'b1;
      launch_hold = 1'b0;
      launch_pulse = -1;
      write_hold = 1'b0;
      read_latency_min = 2;
      read_latency_max = 6;
      backoff = 32'd64;
      poll_interval = 32'd256;
      enable = 1'b1;
      rst_n <= 1'b1;
    endtask

    static task automatic begin_test(string name);
      test_name = name;
      errors = 0;
      test_start = cycle;
      apply_reset();
      tick(2);
    endtask

    static task automatic end_test();
      if (errors == 0) begin
        passed++;
        $display("PASS %s (%0d cycles)", test_name, cycle - test_start);
      end else begin
        failed++;
        $display("FAIL %s (%0d errors, %0d cycles)", test_name, errors, cycle - test_start);
      end
    endtask

  endclass

  // ===========================================================================
  // Tests
  // ===========================================================================

  `include "opw_cmdq_tests.svh"

  initial begin
    enable = 1'b1;
    backoff = 32'd64;
    poll_interval = 32'd256;
    doorbell_valid = 1'b0;
    qreg_req_valid = 1'b0;
    err_event_ready = 1'b0;

    for (int test = 0; test < NumTests; test++) opw_cmdq_tests::run_guarded(test);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
