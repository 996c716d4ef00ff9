// =============================================================================
// tb_sched_tests.svh : Directed scheduler tests
// =============================================================================

int tests_passed = 0;
int tests_failed = 0;

task automatic finish_test(string name, int errors_before);
  if (errors == errors_before) begin
    tests_passed++;
    $display("PASS %s", name);
  end else begin
    tests_failed++;
    $display("FAIL %s", name);
  end
endtask

function automatic sort_t plain_sort(longint rows);
  sort_t s;
  s.num_keys     = 1;
  s.width        = '{8, 0, 0, 0};
  s.kind         = '{KeyUint, KeyUint, KeyUint, KeyUint};
  s.nulls        = '{1'b0, 1'b0, 1'b0, 1'b0};
  s.rows         = rows;
  s.scratch_base = 64'h4000_0000;
  s.scratch_size = 64'h1000_0000;
  s.op           = PktSort;
  s.bad_width    = 1'b0;
  return s;
endfunction

// Completion and retire of the last job
task automatic check_completion(status_e status, longint rows, longint bytes, queue_id_t queue,
                                int index, longint cmpl_addr);
  completion_t rec;
  check(cmpl_log.size() != 0, "no completion record");
  if (cmpl_log.size() == 0) return;
  rec = cmpl_log[$].record;
  check(cmpl_log[$].addr == cmpl_addr, "completion address");
  check(rec.status == status, $sformatf("completion status %0d, expected %0d", rec.status, status));
  check(
      rec.signal == ((status == StatusOk) ? 64'd0 : (status == StatusSuspended) ? 64'd2 :
        -64'(status)),
      $sformatf("signal value %h", rec.signal));
  check(rec.queue_id == 16'(queue), "completion queue");
  check(rec.packet_index == index, "completion packet index");
  check(rec.rows_written == rows, $sformatf("rows written %0d, expected %0d", rec.rows_written, rows
        ));
  check(rec.bytes_written == bytes, $sformatf(
        "bytes written %0d, expected %0d", rec.bytes_written, bytes));
  check(retire_log.size() != 0 && retire_log[$].status == status, "retire status");
  if (status == StatusOk || status == StatusSuspended) begin
    check(retire_log.size() != 0 && retire_log[$].err_addr == '0, "no error address");
  end
  check(retire_log.size() != 0 && retire_log[$].queue_id == queue, "retire queue");
  check(retire_log.size() != 0 && retire_log[$].packet_index == index, "retire index");
endtask

// ---------------------------------------------------------------------------
// One run, written straight to the output region
// ---------------------------------------------------------------------------
task automatic test_single_run();
  int     start_errors;
  sort_t  s;
  longint desc;
  start_errors = errors;
  clear_logs();
  s          = plain_sort(1000);
  s.nulls[0] = 1'b1;  // 9-byte key, 32-byte slot
  desc       = 64'h10F80;  // crosses a 4 KiB page after two beats
  put_descriptor(desc, s);
  for (int j = 0; j < 16; j++) total_rows[j] = 1000;
  send_launch(PktSort, 6'd3, 17, desc, 64'h8000_0000, 64'h100000, 0, 64'h9000);
  wait_retires(1);

  check(scan_log.size() == 1, "one scan command");
  if (scan_log.size() == 1) begin
    check(scan_log[0].mode == ScanColumns, "scan mode");
    check(scan_log[0].row_count == 1000, "scan rows");
    check(scan_log[0].num_columns == 1, "scan columns");
    check(scan_log[0].col[0].base == 64'h2000_0000, "scan column base");
    check(scan_log[0].col[0].null_bitmap == 64'h4000_0000, "scan null bitmap");
    check(scan_log[0].col[0].stride == 16 && scan_log[0].col[0].width == 8, "scan shape");
    check(scan_log[0].pasid == 20'h5, "scan pasid");
  end
  check(norm_log.size() == 1, "one norm command");
  if (norm_log.size() == 1) begin
    check(norm_log[0].num_keys == 1 && norm_log[0].key[0].column == 0, "norm key column");
    check(norm_log[0].key[0].nullable && !norm_log[0].key[0].descending, "norm key flags");
    check(norm_log[0].shape.key_bytes == 9 && norm_log[0].shape.slot_bytes == 32, "norm shape");
  end
  check(bsort_log.size() == 1, "one bsort command");
  if (bsort_log.size() == 1) begin
    check(bsort_log[0].run_records == 16 * 1024, "bsort run records");
    check(bsort_log[0].group_lines == 512, "bsort half lines");
  end
  check(merge_log[0].size() == 1 && merge_log[1].size() == 1, "both trees in run generation");
  if (merge_log[0].size() == 1 && merge_log[1].size() == 1) begin
    check(merge_log[0][0].src == MergeFromSpm && merge_log[0][0].dst == MergeToSpm, "merge0 kind");
    check(merge_log[0][0].ways == 32 && merge_log[0][0].sets == 1, "merge0 sets");
    check(merge_log[0][0].in_base == bsort_log[0].group_base, "merge0 input area");
    check(merge_log[0][0].out_base == bsort_log[0].group_base + 1024, "merge0 output area");
    check(merge_log[0][0].out_lines == 16 * 512, "merge0 output half");
    check(merge_log[1][0].dst == MergeToStream && merge_log[1][0].ways == 16, "merge1 ways");
    check(merge_log[1][0].in_base == merge_log[0][0].out_base, "merge1 input area");
    check(merge_log[1][0].sets == 1, "merge1 sets");
  end
  check(stream_log[1].size() == 1, "one stream load");
  if (stream_log[1].size() == 1) begin
    check(stream_log[1][0].compact && stream_log[1][0].base == 64'h8000_0000, "output stream");
    check(stream_log[1][0].out_bytes == 17 && stream_log[1][0].skip_records == 0, "out bytes");
    check(stream_log[1][0].limit_bytes == 64'h100000, "output limit");
  end
  check_completion(StatusOk, 1000, 17000, 6'd3, 17, 64'h9000);
  finish_test("test_single_run", start_errors);
endtask

// ---------------------------------------------------------------------------
// Two runs: the merge pass waits for the run writes (R1)
// ---------------------------------------------------------------------------
task automatic test_two_runs_fence();
  int    start_errors;
  sort_t s;
  start_errors = errors;
  clear_logs();
  s              = plain_sort(32 * 1024 + 1);
  s.scratch_size = s.rows * 16;
  put_descriptor(64'h20000, s);
  for (int j = 0; j < 16; j++) total_rows[j] = s.rows;
  for (int j = 0; j < 16; j++) busy_hold[j] = 300;
  send_launch(PktSort, 6'd4, 5, 64'h20000, 64'h8100_0000, 64'h1000_0000, 0, 64'h9040);
  wait_retires(1);
  busy_hold.delete();

  check(
      stream_log[1].size() >= 1 && !stream_log[1][0].compact &&
        stream_log[1][0].base == s.scratch_base,
      "runs go to scratch area A");
  check(stream_log[1].size() >= 1 && stream_log[1][0].limit_bytes == s.rows * 16, "scratch limit");
  check(merge_log[0].size() + merge_log[1].size() == 3, "one merge pass after run generation");
  for (int t = 0; t < 2; t++) begin
    foreach (merge_log[t][i]) begin
      if (merge_log[t][i].src == MergeFromMemory) begin
        check(merge_log[t][i].ways == 2 && merge_log[t][i].sets == 1, "merge pass ways and sets");
        check(leaf_log[t].size() == 2, "two leaves");
        if (leaf_log[t].size() == 2) begin
          check(leaf_log[t][0].addr == s.scratch_base && leaf_log[t][0].records == 32768, "leaf 0");
          check(
              leaf_log[t][1].addr == s.scratch_base + 32768 * 16 &&
                leaf_log[t][1].records == 1 && leaf_log[t][1].leaf == 1,
              "leaf 1");
        end
        check(stream_log[t][$].compact && stream_log[t][$].base == 64'h8100_0000,
              "merge pass writes the output region");
      end
    end
  end
  check_completion(StatusOk, s.rows, s.rows * 16, 6'd4, 5, 64'h9040);
  finish_test("test_two_runs_fence", start_errors);
endtask

// ---------------------------------------------------------------------------
// More than 32 runs: two merge levels through area B
// ---------------------------------------------------------------------------
task automatic test_multilevel();
  int          start_errors;
  sort_t       s;
  merge_leaf_t leaves       [$];
  merge_cmd_t  passes       [$];
  stream_cfg_t loads        [$];
  longint      area;
  start_errors = errors;
  clear_logs();
  s              = plain_sort(33 * 32768 + 5);
  area           = s.rows * 16;
  s.scratch_size = 2 * area;
  put_descriptor(64'h30000, s);
  for (int j = 0; j < 16; j++) total_rows[j] = s.rows;
  send_launch(PktSort, 6'd1, 9, 64'h30000, 64'h8200_0000, 64'h1000_0000, 0, 64'h9080);
  wait_retires(1);

  // Merge passes in order of issue across both trees
  for (int t = 0; t < 2; t++) begin
    foreach (merge_log[t][i]) begin
      if (merge_log[t][i].src == MergeFromMemory) begin
        passes.push_back(merge_log[t][i]);
      end
    end
  end
  check(passes.size() == 2, $sformatf("two merge levels, saw %0d", passes.size()));
  leaves = leaf_all;
  check(leaves.size() == 64 + 2, $sformatf("leaf count %0d", leaves.size()));
  if (leaves.size() == 66) begin
    longint total;
    total = 0;
    for (int i = 0; i < 64; i++) begin
      check(leaves[i].leaf == 5'(i % 32), "level 0 leaf index");
      if (i < 34) begin
        check(leaves[i].addr == s.scratch_base + 64'(i) * 32768 * 16, "level 0 run address");
      end else begin
        check(leaves[i].records == 0, "level 0 padding leaf is empty");
      end
      total += leaves[i].records;
    end
    check(total == s.rows, "level 0 leaves cover every record");
    check(leaves[64].addr == s.scratch_base + area && leaves[64].records == 32 * 32768,
          "level 1 run 0");
    check(
        leaves[65].addr == s.scratch_base + area + 32 * 32768 * 16 &&
          leaves[65].records == s.rows - 32 * 32768,
        "level 1 run 1");
  end
  foreach (passes[i]) begin
    if (passes[i].sets == 2) check(passes[i].ways == 32, "level 0 ways");
    else check(passes[i].ways == 2 && passes[i].sets == 1, "level 1 ways");
  end
  for (int t = 0; t < 2; t++) foreach (stream_log[t][i]) loads.push_back(stream_log[t][i]);
  check(loads.size() == 3, "three stream loads");
  foreach (loads[i]) begin
    if (loads[i].base == s.scratch_base + area) check(!loads[i].compact, "level 0 to area B");
  end
  check_completion(StatusOk, s.rows, s.rows * 16, 6'd1, 9, 64'h9080);
  finish_test("test_multilevel", start_errors);
endtask

// ---------------------------------------------------------------------------
// Descriptor and scratch checks
// ---------------------------------------------------------------------------
task automatic test_invalid_descriptor();
  int    start_errors;
  sort_t s;
  start_errors = errors;
  clear_logs();
  s           = plain_sort(100);
  s.bad_width = 1'b1;
  put_descriptor(64'h40000, s);
  send_launch(PktSort, 6'd2, 1, 64'h40000, 64'h8300_0000, 64'h1000, 0, 64'h90C0);
  wait_retires(1);
  check(scan_log.size() == 0, "no scan for an invalid descriptor");
  check_completion(StatusInvalidDescriptor, 0, 0, 6'd2, 1, 64'h90C0);
  check(retire_log.size() != 0 && retire_log[$].err_addr == 64'h40000,
        "invalid descriptor logs the descriptor address");

  // Packet type and descriptor op differ
  clear_logs();
  s    = plain_sort(100);
  s.op = PktJoin;
  put_descriptor(64'h40400, s);
  send_launch(PktSort, 6'd2, 2, 64'h40400, 64'h8300_0000, 64'h1000, 0, 64'h90C0);
  wait_retires(1);
  check_completion(StatusInvalidDescriptor, 0, 0, 6'd2, 2, 64'h90C0);

  // Five-byte key is below the four-byte minimum only without a width error
  clear_logs();
  s          = plain_sort(100);
  s.width[0] = 2;
  put_descriptor(64'h40800, s);
  send_launch(PktSort, 6'd2, 3, 64'h40800, 64'h8300_0000, 64'h1000, 0, 64'h90C0);
  wait_retires(1);
  check_completion(StatusInvalidDescriptor, 0, 0, 6'd2, 3, 64'h90C0);

  // Misaligned output region
  clear_logs();
  s = plain_sort(100);
  put_descriptor(64'h40C00, s);
  send_launch(PktSort, 6'd2, 4, 64'h40C00, 64'h8300_0020, 64'h1000, 0, 64'h90C0);
  wait_retires(1);
  check_completion(StatusInvalidDescriptor, 0, 0, 6'd2, 4, 64'h90C0);

  // Nullable column without a null bitmap
  clear_logs();
  s          = plain_sort(100);
  s.nulls[0] = 1'b1;
  put_descriptor(64'h41000, s);
  begin
    desc_cols_t cols;
    cols                     = desc_cols_t'(memory[(64'h41000>>6)+2]);
    cols.col[1].null_bitmap  = '0;
    memory[(64'h41000>>6)+2] = beat_t'(cols);
  end
  send_launch(PktSort, 6'd2, 5, 64'h41000, 64'h8300_0000, 64'h1000, 0, 64'h90C0);
  wait_retires(1);
  check_completion(StatusInvalidDescriptor, 0, 0, 6'd2, 5, 64'h90C0);

  // RESUME of a continuation without the magic changes no HELD count
  clear_logs();
  s = plain_sort(100);
  put_descriptor(64'h41400, s);
  memory[64'h7400>>6] = beat_t'(64'h1234);
  send_launch(PktResume, 6'd2, 6, 64'h41400, 64'h8300_0000, 64'h1000, 64'h7400, 64'h90C0);
  wait_retires(1);
  check_completion(StatusInvalidDescriptor, 0, 0, 6'd2, 6, 64'h90C0);
  check(retire_log.size() != 0 && !retire_log[$].resume, "failed continuation retires as plain");
  finish_test("test_invalid_descriptor", start_errors);
endtask

task automatic test_scratch_overflow();
  int    start_errors;
  sort_t s;
  start_errors = errors;
  clear_logs();
  s              = plain_sort(32 * 1024 + 1);
  s.scratch_size = s.rows * 16 - 1;
  put_descriptor(64'h50000, s);
  send_launch(PktSort, 6'd2, 4, 64'h50000, 64'h8300_0000, 64'h100000, 0, 64'h9100);
  wait_retires(1);
  check(scan_log.size() == 0, "no pass start_errors a scratch overflow");
  check_completion(StatusScratchOverflow, 0, 0, 6'd2, 4, 64'h9100);
  check(retire_log.size() != 0 && retire_log[$].err_addr == s.scratch_base,
        "scratch overflow logs the scratch base");
  finish_test("test_scratch_overflow", start_errors);
endtask

// ---------------------------------------------------------------------------
// Output region fills, then RESUME from another queue
// ---------------------------------------------------------------------------
task automatic test_suspend_resume();
  int    start_errors;
  sort_t s;
  beat_t cont;
  start_errors = errors;
  clear_logs();
  s = plain_sort(1000);
  put_descriptor(64'h60000, s);
  for (int j = 0; j < 16; j++) total_rows[j] = 1000;
  send_launch(PktSort, 6'd9, 30, 64'h60000, 64'h8400_0000, 300 * 16 + 5, 64'h7000, 64'h9140);
  wait_retires(1);
  check(wr_log.size() == 8, $sformatf("continuation is 8 beats, saw %0d", wr_log.size()));
  cont = mem_read(64'h7000);
  check(cont[31:0] == 32'h4F50574E, "continuation magic");
  check(cont[63:32] == 9, "continuation origin queue");
  check(cont[95:64] == 0 && cont[127:96] == 0, "continuation pass");
  check(cont[191:128] == 300, "records already emitted");
  check_completion(StatusSuspended, 300, 4800, 6'd9, 30, 64'h9140);
  check(cmpl_log.size() != 0 && cmpl_log[$].record.continuation_addr == 64'h7000,
        "continuation address in the record");

  clear_logs();
  send_launch(PktResume, 6'd12, 2, 64'h60000, 64'h8500_0000, 64'h100000, 64'h7000, 64'h9180);
  wait_retires(1);
  check(stream_log[1].size() == 1 && stream_log[1][0].skip_records == 300, "resume skips");
  check(stream_log[1].size() == 1 && stream_log[1][0].base == 64'h8500_0000, "new region");
  check_completion(StatusOk, 700, 700 * 16, 6'd12, 2, 64'h9180);
  check(retire_log.size() != 0 && retire_log[$].resume && retire_log[$].origin_queue == 9,
        "resume retire carries the origin queue");
  finish_test("test_suspend_resume", start_errors);
endtask

// ---------------------------------------------------------------------------
// Errors and abort
// ---------------------------------------------------------------------------
task automatic test_memory_error();
  int    start_errors;
  sort_t s;
  int    guard;
  start_errors = errors;
  clear_logs();
  s = plain_sort(1000);
  put_descriptor(64'h70000, s);
  for (int j = 0; j < 16; j++) total_rows[j] = 1000;
  front_hold <= 1'b1;
  send_launch(PktSort, 6'd5, 8, 64'h70000, 64'h8600_0000, 64'h100000, 0, 64'h91C0);
  guard = 0;
  while (scan_log.size() == 0 && guard < 10000) begin
    @(posedge clk);
    guard++;
  end
  repeat (20) @(posedge clk);
  rd_err       <= '{job: scan_log[0].job, code: StatusMemoryError, addr: 64'h1234};
  rd_err_valid <= 1'b1;
  @(posedge clk);
  rd_err_valid <= 1'b0;
  repeat (3) @(posedge clk);
  check(job_kill[scan_log[0].job], "kill raised for the failing job");
  repeat (50) @(posedge clk);
  check(job_kill[scan_log[0].job] && cmpl_log.size() == 0, "kill held while engines busy");
  front_hold <= 1'b0;
  wait_retires(1);
  check(!job_kill[scan_log[0].job], "kill dropped after completion");
  check_completion(StatusMemoryError, 0, 0, 6'd5, 8, 64'h91C0);
  check(retire_log.size() != 0 && retire_log[$].err_addr == 64'h1234,
        "memory error logs the burst address");
  finish_test("test_memory_error", start_errors);
endtask

task automatic test_descriptor_read_error();
  int    start_errors;
  sort_t s;
  start_errors = errors;
  clear_logs();
  s = plain_sort(1000);
  put_descriptor(64'h71000, s);
  error_addr_lo = 64'h71040;
  error_addr_hi = 64'h71080;
  send_launch(PktSort, 6'd5, 9, 64'h71000, 64'h8600_0000, 64'h100000, 0, 64'h91C0);
  wait_retires(1);
  error_addr_lo = '1;
  error_addr_hi = '0;
  check(scan_log.size() == 0, "no pass after a failed descriptor read");
  check_completion(StatusMemoryError, 0, 0, 6'd5, 9, 64'h91C0);
  check(retire_log.size() != 0 && retire_log[$].err_addr == 64'h71000,
        "descriptor read error logs the burst address");
  finish_test("test_descriptor_read_error", start_errors);
endtask

task automatic test_abort_queue();
  int    start_errors;
  sort_t s;
  start_errors = errors;
  clear_logs();
  s = plain_sort(1000);
  put_descriptor(64'h72000, s);
  for (int j = 0; j < 16; j++) total_rows[j] = 1000;
  front_hold <= 1'b1;
  send_launch(PktSort, 6'd7, 1, 64'h72000, 64'h8700_0000, 64'h100000, 0, 64'h9200);
  send_launch(PktSort, 6'd7, 2, 64'h72000, 64'h8800_0000, 64'h100000, 0, 64'h9240);
  send_launch(PktSort, 6'd8, 1, 64'h72000, 64'h8900_0000, 64'h100000, 0, 64'h9280);
  repeat (400) @(posedge clk);
  abort_queue <= 6'd7;
  abort_code  <= StatusAborted;
  abort_valid <= 1'b1;
  @(posedge clk);
  abort_valid <= 1'b0;
  repeat (20) @(posedge clk);
  front_hold <= 1'b0;
  wait_retires(3);
  foreach (retire_log[i]) begin
    if (retire_log[i].queue_id == 7) begin
      check(retire_log[i].status == StatusAborted, "aborted queue ends with the abort's cause");
    end else begin
      check(retire_log[i].status == StatusOk, "other queue completes");
    end
  end
  foreach (cmpl_log[i]) begin
    check(
        cmpl_log[i].record.status == ((cmpl_log[i].record.queue_id == 7) ? StatusAborted :
          StatusOk),
        "completion record status after abort");
  end
  finish_test("test_abort_queue", start_errors);
endtask

// ---------------------------------------------------------------------------
// A job of another queue waits for the engines of a job that is aborted, and
// gets them as soon as the scheduler allows
// ---------------------------------------------------------------------------
task automatic test_abort_engines_next_job();
  int    start_errors;
  int    start_handovers;
  sort_t s;
  start_errors    = errors;
  start_handovers = handovers_killed;
  clear_logs();
  s = plain_sort(1000);
  put_descriptor(64'h73000, s);
  for (int j = 0; j < 16; j++) total_rows[j] = 1000;
  front_hold <= 1'b1;
  send_launch(PktSort, 6'd11, 1, 64'h73000, 64'h8A00_0000, 64'h100000, 0, 64'h9300);
  send_launch(PktSort, 6'd12, 1, 64'h73000, 64'h8B00_0000, 64'h100000, 0, 64'h9340);
  repeat (400) @(posedge clk);
  check(bsort_engine.busy && scan_engine.busy, "first job holds the front engines");
  abort_queue <= 6'd11;
  abort_code  <= StatusAborted;
  abort_valid <= 1'b1;
  front_hold  <= 1'b0;
  @(posedge clk);
  abort_valid <= 1'b0;
  wait_retires(2);
  foreach (retire_log[i]) begin
    check(retire_log[i].status == ((retire_log[i].queue_id == 11) ? StatusAborted : StatusOk),
          "aborted job and the job after it");
  end
  check(handovers_killed > start_handovers, "an engine went from the aborted job to the next");
  finish_test("test_abort_engines_next_job", start_errors);
endtask

// ---------------------------------------------------------------------------
// Several jobs at once, every one completes exactly once
// ---------------------------------------------------------------------------
task automatic test_concurrent();
  int    start_errors;
  sort_t s;
  int    seen[int];
  start_errors = errors;
  clear_logs();
  s              = plain_sort(2 * 32768 + 7);
  s.scratch_size = s.rows * 16;
  put_descriptor(64'h80000, s);
  s = plain_sort(100);
  put_descriptor(64'h80400, s);
  for (int j = 0; j < 16; j++) total_rows[j] = 2 * 32768 + 7;
  for (int i = 0; i < 12; i++) begin
    send_launch(PktSort, 6'(i), 100 + i, 64'h80000, 64'h9000_0000 + 64'h100_0000 * i, 64'h1000_0000,
                0, 64'hA000 + 64 * i);
  end
  wait_retires(12);
  check(retire_log.size() == 12, "every job retired");
  foreach (retire_log[i]) begin
    check(!seen.exists(retire_log[i].packet_index), "retired once");
    seen[retire_log[i].packet_index] = 1;
    check(retire_log[i].status == StatusOk, "concurrent job status");
  end
  check(merge_log[0].size() + merge_log[1].size() == 12 * 3, "one merge pass a job");
  check(leaf_all.size() == 12 * 3, "three leaves a job");
  finish_test("test_concurrent", start_errors);
endtask


// ---------------------------------------------------------------------------
// The last merge level suspends, and its RESUME reruns that level
// ---------------------------------------------------------------------------
task automatic test_resume_merge_level();
  int    start_errors;
  sort_t s;
  beat_t cont;
  start_errors = errors;
  clear_logs();
  s              = plain_sort(3 * 32768 + 11);
  s.scratch_size = s.rows * 16;
  put_descriptor(64'h90000, s);
  for (int j = 0; j < 16; j++) total_rows[j] = s.rows;
  send_launch(PktSort, 6'd20, 7, 64'h90000, 64'hA000_0000, 1000 * 16, 64'h7800, 64'hB000);
  wait_retires(1);
  cont = mem_read(64'h7800);
  check(cont[31:0] == 32'h4F50574E && cont[63:32] == 20, "merge continuation header");
  check(cont[191:128] == 1000, "merge continuation emitted");
  check(cont[95:64] == 1 && cont[415:384] == 4, "merge continuation pass and leaf count");
  cont = mem_read(64'h7840);
  check(cont[63:0] == 1000 && cont[255:64] == '0, "merge continuation run positions");
  check_completion(StatusSuspended, 1000, 16000, 6'd20, 7, 64'hB000);

  // Resume through another queue: no run generation, the four runs again
  // from their saved positions
  clear_logs();
  send_launch(PktResume, 6'd21, 3, 64'h90000, 64'hA100_0000, 64'h1000_0000, 64'h7800, 64'hB040);
  wait_retires(1);
  check(scan_log.size() == 0, "resume of a merge level skips run generation");
  check(leaf_all.size() == 4, "resume merges the four runs again");
  if (leaf_all.size() == 4) begin
    check(leaf_all[0].addr == s.scratch_base && leaf_all[3].records == 11, "resume leaves");
    check(leaf_all[0].skip == 1000 && leaf_all[1].skip == 0 && leaf_all[3].skip == 0,
          "resume leaves start at the saved positions");
  end
  for (int t = 0; t < 2; t++) begin
    foreach (stream_log[t][i]) begin
      check(
          stream_log[t][i].compact && stream_log[t][i].skip_records == 0 &&
            stream_log[t][i].base == 64'hA100_0000,
          "resumed merge stream drops no record");
    end
  end
  check_completion(StatusOk, s.rows - 1000, (s.rows - 1000) * 16, 6'd21, 3, 64'hB040);
  check(retire_log.size() != 0 && retire_log[$].resume && retire_log[$].origin_queue == 20,
        "merge resume retire");
  finish_test("test_resume_merge_level", start_errors);
endtask

// A saved position past the end of its run: run 3 holds 11 records and is
// given 12, and run 0 gives up as many, so only the range rule breaks. The
// RESUME sends every leaf empty, ends with INVALID_DESCRIPTOR and changes no
// HELD count.
task automatic test_resume_merge_refused();
  int    start_errors;
  sort_t s;
  beat_t cont;
  start_errors = errors;
  clear_logs();
  s              = plain_sort(3 * 32768 + 11);
  s.scratch_size = s.rows * 16;
  put_descriptor(64'h98000, s);
  for (int j = 0; j < 16; j++) total_rows[j] = s.rows;
  send_launch(PktSort, 6'd22, 9, 64'h98000, 64'hA200_0000, 1000 * 16, 64'h7C00, 64'hB100);
  wait_retires(1);
  check_completion(StatusSuspended, 1000, 16000, 6'd22, 9, 64'hB100);

  cont = mem_read(64'h7C40);
  check(cont[63:0] == 1000, "suspended merge position of run 0");
  cont[63:0]    = 64'd988;
  cont[255:192] = 64'd12;
  memory[64'h7C40>>6] = cont;
  clear_logs();
  send_launch(PktResume, 6'd23, 4, 64'h98000, 64'hA300_0000, 64'h1000_0000, 64'h7C00, 64'hB140);
  wait_retires(1);
  check(leaf_all.size() == 4, "refused resume still sends the four leaves");
  foreach (leaf_all[i]) begin
    check(leaf_all[i].skip == leaf_all[i].records, "refused resume sends empty leaves");
  end
  check_completion(StatusInvalidDescriptor, 0, 0, 6'd23, 4, 64'hB140);
  check(retire_log.size() != 0 && !retire_log[$].resume, "refused resume retires as plain");
  finish_test("test_resume_merge_refused", start_errors);
endtask

// ---------------------------------------------------------------------------
// Reset in the middle of a job, then a launch right after it
// ---------------------------------------------------------------------------
task automatic test_reset_mid_job();
  int    start_errors;
  sort_t s;
  start_errors = errors;
  clear_logs();
  s              = plain_sort(2 * 32768 + 3);
  s.scratch_size = s.rows * 16;
  put_descriptor(64'hA0000, s);
  for (int j = 0; j < 16; j++) total_rows[j] = s.rows;
  send_launch(PktSort, 6'd30, 1, 64'hA0000, 64'hC000_0000, 64'h1000_0000, 0, 64'hB080);
  repeat (150) @(posedge clk);
  rst_n <= 1'b0;
  repeat (2) @(posedge clk);
  check(
      !launch_ready && !retire_valid && !cmpl_req_valid && !rd_req_valid &&
        !abort_ready && !rd_rsp_ready && job_kill == '0,
      "nothing is offered in reset");
  rst_n <= 1'b1;
  clear_logs();
  s = plain_sort(50);
  put_descriptor(64'hA0400, s);
  for (int j = 0; j < 16; j++) total_rows[j] = 50;
  send_launch(PktSort, 6'd31, 2, 64'hA0400, 64'hC100_0000, 64'h100000, 0, 64'hB0C0);
  wait_retires(1);
  check(retire_log.size() == 1, "only the job after reset retires");
  check_completion(StatusOk, 50, 800, 6'd31, 2, 64'hB0C0);
  finish_test("test_reset_mid_job", start_errors);
endtask

// ---------------------------------------------------------------------------
// Every entry takes a job again once its retire was taken
// ---------------------------------------------------------------------------
task automatic test_table_full();
  int    start_errors;
  sort_t s;
  int    guard;
  start_errors = errors;
  clear_logs();
  s = plain_sort(64);
  put_descriptor(64'hB0000, s);
  for (int j = 0; j < 16; j++) total_rows[j] = 64;
  front_hold <= 1'b1;
  for (int i = 0; i < 16; i++) begin
    launch                        <= '0;
    launch.queue_id               <= 6'(40 + i % 4);
    launch.packet_index           <= 200 + i;
    launch.pasid                  <= 20'h5;
    launch.header.kind            <= PktSort;
    launch.packet.descriptor_addr <= 64'hB0000;
    launch.packet.output_base     <= 64'hD000_0000 + 64'h10_0000 * i;
    launch.packet.output_size     <= 64'h10_0000;
    launch.packet.completion_addr <= 64'hC000 + 64 * i;
    launch_valid                  <= 1'b1;
    @(negedge clk);
    guard = 0;
    while (!launch_ready && guard < 2000) begin
      @(negedge clk);
      guard++;
    end
    check(launch_ready, $sformatf("launch %0d of 16 taken while every job is held", i));
    @(posedge clk);
    launch_valid <= 1'b0;
    @(negedge clk);
  end
  repeat (50) @(posedge clk);
  check(retire_log.size() == 0, "held jobs do not retire");
  front_hold <= 1'b0;
  wait_retires(16);
  check(retire_log.size() == 16, "all 16 jobs retire");
  foreach (retire_log[i]) check(retire_log[i].status == StatusOk, "table-full job status");
  finish_test("test_table_full", start_errors);
endtask

// ---------------------------------------------------------------------------
// Key definitions above num_keys leave the scan command untouched
// ---------------------------------------------------------------------------
task automatic test_unused_keys();
  int        start_errors;
  sort_t     s;
  desc_job_t job;
  start_errors = errors;
  clear_logs();
  s = plain_sort(100);
  put_descriptor(64'hB1000, s);
  job                  = desc_job_t'(memory[64'hB1000>>6]);
  job.key[1]           = job.key[0];
  job.key[2]           = job.key[0];
  memory[64'hB1000>>6] = beat_t'(job);
  for (int j = 0; j < 16; j++) total_rows[j] = 100;
  send_launch(PktSort, 6'd3, 40, 64'hB1000, 64'h8000_0000, 64'h100000, 0, 64'h9000);
  wait_retires(1);
  check(scan_log.size() == 1, "one scan command");
  if (scan_log.size() == 1) begin
    check(scan_log[0].num_columns == 1, "scan of one key column");
    for (int c = 1; c < MaxColumns; c++) begin
      check(scan_log[0].col[c] == '0, $sformatf("scan column %0d is unused and zero", c));
    end
  end
  check_completion(StatusOk, 100, 1600, 6'd3, 40, 64'h9000);
  finish_test("test_unused_keys", start_errors);
endtask

// ---------------------------------------------------------------------------
// PARTITION: histogram, region check, scatter
// ---------------------------------------------------------------------------
task automatic put_partition(longint unsigned addr, int bits, int mode);
  sort_t     s;
  desc_job_t job;
  s = plain_sort(5000);
  s.op = PktPartition;
  s.scratch_size = 0;
  put_descriptor(addr, s);
  job                = desc_job_t'(memory[addr>>6]);
  job.partition_bits = 8'(bits);
  job.partition_mode = 8'(mode);
  memory[addr>>6]    = beat_t'(job);
endtask

task automatic test_partition();
  int start_errors;
  start_errors = errors;
  clear_logs();
  put_partition(64'hC0000, 10, 1);
  for (int j = 0; j < 16; j++) total_rows[j] = 5000;
  part_required = 16 * 1024 + 5000 * 16 + 1024 * 64;
  send_launch(PktPartition, 6'd11, 3, 64'hC0000, 64'hE000_0000, part_required, 0, 64'hC400);
  wait_retires(1);
  check(part_log.size() == 2, $sformatf("histogram and scatter, saw %0d", part_log.size()));
  if (part_log.size() == 2) begin
    check(!part_log[0].scatter && part_log[1].scatter, "histogram first");
    check(part_log[0].bits == 10 && part_log[0].hash, "partition function");
    check(part_log[1].out_base == 64'hE000_0000, "scatter into the output region");
    check(part_log[0].area_lines == 16 * 1024, "1 KiB of staging a partition");
    check(part_log[0].area_base % (16 * 1024) == 0, "staging area aligned to its size");
    check(part_log[0].shape.key_bytes == 8 && part_log[0].shape.slot_bytes == 16, "record shape");
  end
  check(scan_log.size() == 2 && filt_log.size() == 2, "both passes are scan-fed and filtered");
  foreach (dest_log[i]) check(dest_log[i] == RecToPart, "records go to the partitioner");
  foreach (filt_log[i])
    check(
        !filt_log[i].check_only && filt_log[i].num_predicates == 0 && filt_log[i].slot_bytes == 16,
        "pass-through filter command");
  check(bsort_log.size() == 0 && merge_log[0].size() == 0 && merge_log[1].size() == 0,
        "no sort engine in a partition");
  check_completion(StatusOk, 5000, part_required, 6'd11, 3, 64'hC400);
  check(cmpl_log.size() != 0 && cmpl_log[$].record.required_bytes == 0, "no required size on OK");
  finish_test("test_partition", start_errors);
endtask

task automatic test_partition_region_small();
  int    start_errors;
  beat_t cont;
  start_errors = errors;
  clear_logs();
  put_partition(64'hC1000, 6, 0);
  for (int j = 0; j < 16; j++) total_rows[j] = 5000;
  part_required = 1024 + 5000 * 16 + 64 * 64;
  send_launch(PktPartition, 6'd12, 4, 64'hC1000, 64'hE100_0000, 50000, 64'hC800, 64'hC440);
  wait_retires(1);
  check(part_log.size() == 1 && !part_log[0].scatter, "no scatter into a small region");
  check_completion(StatusSuspended, 0, 0, 6'd12, 4, 64'hC440);
  check(cmpl_log.size() != 0 && cmpl_log[$].record.required_bytes == part_required,
        "required size in the completion record");
  cont = mem_read(64'hC800);
  check(cont[31:0] == 32'h4F50574E && cont[63:32] == 12, "partition continuation");

  clear_logs();
  send_launch(PktResume, 6'd13, 5, 64'hC1000, 64'hE200_0000, part_required, 64'hC800, 64'hC480);
  wait_retires(1);
  check(part_log.size() == 2, "resume performs the whole partition");
  if (part_log.size() == 2) check(part_log[1].out_base == 64'hE200_0000, "into the new region");
  check_completion(StatusOk, 5000, part_required, 6'd13, 5, 64'hC480);
  check(retire_log.size() != 0 && retire_log[$].resume && retire_log[$].origin_queue == 12,
        "partition resume retire");
  finish_test("test_partition_region_small", start_errors);
endtask

// ---------------------------------------------------------------------------
// JOIN with the build side on chip
// ---------------------------------------------------------------------------
task automatic test_join_inner();
  int    start_errors;
  sort_t s;
  start_errors = errors;
  clear_logs();
  s              = plain_sort(1000);
  s.num_keys     = 2;
  s.width        = '{4, 2, 0, 0};
  s.nulls        = '{1'b0, 1'b0, 1'b0, 1'b0};
  s.scratch_size = 1000 * 16;
  put_join_descriptor(64'hD0000, s, 3000, 1'b1, JoinInner);
  probe_records = 4200;
  send_launch(PktJoin, 6'd14, 6, 64'hD0000, 64'hE300_0000, 64'h100000, 0, 64'hC4C0);
  wait_retires(1);
  check(hjoin_log.size() == 2, $sformatf("build and probe, saw %0d", hjoin_log.size()));
  if (hjoin_log.size() == 2) begin
    check(hjoin_log[0].phase == HjoinBuild && hjoin_log[1].phase == HjoinProbe, "join passes");
    check(hjoin_log[0].build_rows == 1000, "build rows");
    check(hjoin_log[0].chain_base == s.scratch_base && hjoin_log[0].chain_bytes == 1000 * 16,
          "chains in the scratch region");
    // Both key columns nullable by the probe side: 5 + 3 bytes, 16-byte slot
    check(hjoin_log[0].shape.key_bytes == 8 && hjoin_log[0].shape.slot_bytes == 16, "key shape");
    check(hjoin_log[0].null_valid == 4'b0011, "null bytes of both key columns");
    check(hjoin_log[0].null_pos[0] == 0 && hjoin_log[0].null_pos[1] == 5, "null byte positions");
    check(hjoin_log[0].area_lines == 1024, "one segment holds 1000 build tuples");
    check(hjoin_log[1].area_base == hjoin_log[0].area_base, "probe uses the built table");
  end
  check(scan_log.size() == 2, "one scan a side");
  if (scan_log.size() == 2) begin
    check(scan_log[0].row_count == 1000 && scan_log[1].row_count == 3000, "scan rows");
    check(scan_log[0].col[0].base == 64'h3000_0000, "build key column");
    check(scan_log[1].col[0].base == 64'h5000_0000 && scan_log[1].col[0].stride == 16,
          "probe key column");
    check(scan_log[1].col[1].null_bitmap == 64'h6100_0000, "probe null bitmap");
  end
  check(norm_log.size() == 2 && norm_log[0].key[0].nullable && norm_log[1].key[1].nullable,
        "join nullable rule on both sides");
  check(filt_log.size() == 2 && !filt_log[0].table_sel && filt_log[1].table_sel,
        "filter table of each side");
  foreach (dest_log[i]) check(dest_log[i] == RecToHjoin, "records go to the hash join");
  check(join_log.size() == 1, "one join stream load");
  if (join_log.size() == 1) begin
    check(join_log[0].compact && join_log[0].out_bytes == 16 && join_log[0].shape.key_bytes == 8,
          "pair output format");
    check(join_log[0].base == 64'hE300_0000 && join_log[0].skip_records == 0, "join region");
  end
  check_completion(StatusOk, 4200, 4200 * 16, 6'd14, 6, 64'hC4C0);
  finish_test("test_join_inner", start_errors);
endtask

task automatic test_join_semi_scratch();
  int    start_errors;
  sort_t s;
  start_errors = errors;
  clear_logs();
  s              = plain_sort(50000);
  s.scratch_size = 50000 * 16;
  put_join_descriptor(64'hD1000, s, 100, 1'b0, JoinSemi);
  probe_records = 70;
  send_launch(PktJoin, 6'd15, 7, 64'hD1000, 64'hE400_0000, 64'h100000, 0, 64'hC500);
  wait_retires(1);
  check(hjoin_log.size() == 2 && hjoin_log[0].area_lines == 32 * 1024,
        "50,000 build tuples take the whole scratchpad");
  check(join_log.size() == 1 && join_log[0].out_bytes == 8 && join_log[0].shape.key_bytes == 0,
        "probe row ID output format");
  check_completion(StatusOk, 70, 70 * 8, 6'd15, 7, 64'hC500);

  // One byte short of Nb S
  clear_logs();
  s.scratch_size = 50000 * 16 - 1;
  put_join_descriptor(64'hD1400, s, 100, 1'b0, JoinSemi);
  send_launch(PktJoin, 6'd15, 8, 64'hD1400, 64'hE400_0000, 64'h100000, 0, 64'hC500);
  wait_retires(1);
  check(scan_log.size() == 0 && hjoin_log.size() == 0, "no pass before a scratch overflow");
  check_completion(StatusScratchOverflow, 0, 0, 6'd15, 8, 64'hC500);
  check(retire_log.size() != 0 && retire_log[$].err_addr == s.scratch_base,
        "scratch overflow logs the scratch base");
  finish_test("test_join_semi_scratch", start_errors);
endtask

// Right outer: the unmatched pass fills the region, RESUME sets the match
// bits again with a muted probe and skips what the unmatched pass emitted
task automatic test_join_right_suspend();
  int    start_errors;
  sort_t s;
  beat_t cont;
  start_errors = errors;
  clear_logs();
  s              = plain_sort(2000);
  s.scratch_size = 2000 * 16;
  put_join_descriptor(64'hD2000, s, 3000, 1'b0, JoinRight);
  probe_records     = 500;
  unmatched_records = 300;
  send_launch(PktJoin, 6'd16, 9, 64'hD2000, 64'hE500_0000, 600 * 16 + 8, 64'hCC00, 64'hC540);
  wait_retires(1);
  check(hjoin_log.size() == 3 && hjoin_log[2].phase == HjoinUnmatched, "unmatched pass");
  check(join_log.size() == 2, "a stream load a pass");
  if (join_log.size() == 2) begin
    check(join_log[1].base == 64'hE500_0000 + 500 * 16, "unmatched records follow the pairs");
    check(join_log[1].limit_bytes == 100 * 16 + 8 && join_log[1].skip_records == 0,
          "rest of the region");
  end
  check_completion(StatusSuspended, 600, 600 * 16, 6'd16, 9, 64'hC540);
  cont = mem_read(64'hCC00);
  check(cont[191:128] == 600, "every record emitted so far");

  clear_logs();
  send_launch(PktResume, 6'd17, 1, 64'hD2000, 64'hE600_0000, 64'h100000, 64'hCC00, 64'hC580);
  wait_retires(1);
  check(hjoin_log.size() == 3, "resume builds, probes and walks again");
  check(join_log.size() == 2, "two stream loads on resume");
  if (join_log.size() == 2) begin
    check(join_log[0].skip_records == '1, "the probe writes nothing");
    check(join_log[1].skip_records == 100 && join_log[1].base == 64'hE600_0000,
          "unmatched records already emitted are skipped");
  end
  check_completion(StatusOk, 200, 200 * 16, 6'd17, 1, 64'hC580);
  finish_test("test_join_right_suspend", start_errors);
endtask

task automatic test_join_probe_suspend();
  int    start_errors;
  sort_t s;
  start_errors = errors;
  clear_logs();
  s              = plain_sort(2000);
  s.scratch_size = 2000 * 16;
  put_join_descriptor(64'hD3000, s, 3000, 1'b0, JoinLeft);
  probe_records = 5000;
  send_launch(PktJoin, 6'd18, 2, 64'hD3000, 64'hE700_0000, 2000 * 16, 64'hCC40, 64'hC5C0);
  wait_retires(1);
  check_completion(StatusSuspended, 2000, 2000 * 16, 6'd18, 2, 64'hC5C0);
  clear_logs();
  send_launch(PktResume, 6'd18, 3, 64'hD3000, 64'hE800_0000, 2000 * 16, 64'hCC40, 64'hC600);
  wait_retires(1);
  check(join_log.size() == 1 && join_log[0].skip_records == 2000, "second region skips 2000");
  check_completion(StatusSuspended, 2000, 2000 * 16, 6'd18, 3, 64'hC600);
  clear_logs();
  send_launch(PktResume, 6'd18, 4, 64'hD3000, 64'hE900_0000, 64'h100000, 64'hCC40, 64'hC640);
  wait_retires(1);
  check(join_log.size() == 1 && join_log[0].skip_records == 4000, "third region skips 4000");
  check_completion(StatusOk, 1000, 1000 * 16, 6'd18, 4, 64'hC640);
  finish_test("test_join_probe_suspend", start_errors);
endtask

// ---------------------------------------------------------------------------
// Filter: program check first, then one command a scan-fed pass
// ---------------------------------------------------------------------------
task automatic put_filter(longint unsigned addr, int predicates);
  desc_job_t job;
  job                        = desc_job_t'(memory[addr>>6]);
  job.num_predicates         = 8'(predicates);
  job.filter_tree            = 8'h01;
  job.filter_addr            = 64'hF000 + addr[19:10] * 64'h400;
  memory[addr>>6]            = beat_t'(job);
  memory[job.filter_addr>>6] = {8{64'h0123_4567_89AB_CDEF ^ addr}};
endtask

task automatic test_filter_check();
  int    start_errors;
  sort_t s;
  start_errors = errors;
  clear_logs();
  s = plain_sort(1000);
  s.num_keys = 2;
  s.width = '{4, 4, 0, 0};
  put_descriptor(64'hD4000, s);
  put_filter(64'hD4000, 2);
  for (int j = 0; j < 16; j++) total_rows[j] = 900;
  filt_check_status = StatusOk;
  filt_reads        = 0;
  send_launch(PktSort, 6'd19, 5, 64'hD4000, 64'hEA00_0000, 64'h100000, 0, 64'hC680);
  wait_retires(1);
  check(filt_log.size() == 2 && filt_log[0].check_only && !filt_log[1].check_only, $sformatf(
        "program check before the first pass, saw %0d filter commands", filt_log.size()));
  check(filt_reads == 1, "the check read the program through the shared client");
  if (filt_log.size() == 2) begin
    check(filt_log[0].num_predicates == 2 && filt_log[0].tree == 8'h01, "filter program fields");
    check(filt_log[0].program_addr == 64'hF000 + 64'hD4000 % 64'h100000 / 64'h400 * 64'h400,
          "program address");
    check(
        filt_log[0].num_columns[0] == 3 && filt_log[0].col[0][2].width == 4 &&
          filt_log[0].col[0][2].basic_ok && filt_log[0].col[0][2].aligned,
        "column facts for the checks");
  end
  check(scan_log.size() == 1 && scan_log[0].num_columns == 3, "a filtered scan reads every column");
  if (scan_log.size() == 1) begin
    check(scan_log[0].col[2].base == 64'h3000_0000 && scan_log[0].col[0].base == 0,
          "columns keep their own index");
  end
  check(norm_log.size() == 1 && norm_log[0].key[0].column == 2 && norm_log[0].key[1].column == 1,
        "keys name their table columns");
  check_completion(StatusOk, 900, 900 * 16, 6'd19, 5, 64'hC680);

  // A failing check ends the job before any pass
  clear_logs();
  put_descriptor(64'hD4400, s);
  put_filter(64'hD4400, 3);
  filt_check_status = StatusInvalidDescriptor;
  send_launch(PktSort, 6'd19, 6, 64'hD4400, 64'hEA00_0000, 64'h100000, 0, 64'hC680);
  wait_retires(1);
  filt_check_status = StatusOk;
  check(scan_log.size() == 0 && filt_log.size() == 1, "no pass after a failed program check");
  check_completion(StatusInvalidDescriptor, 0, 0, 6'd19, 6, 64'hC680);
  check(retire_log.size() != 0 && retire_log[$].err_addr == 64'hD4400,
        "failed program check logs the descriptor address");
  finish_test("test_filter_check", start_errors);
endtask

// Runs of a filtered SORT are counted again from the surviving rows
task automatic test_filter_recount();
  int    start_errors;
  sort_t s;
  start_errors = errors;
  clear_logs();
  s              = plain_sort(3 * 32768 + 5);
  s.scratch_size = s.rows * 16;
  put_descriptor(64'hD5000, s);
  put_filter(64'hD5000, 1);
  for (int j = 0; j < 16; j++) total_rows[j] = 40000;
  send_launch(PktSort, 6'd20, 7, 64'hD5000, 64'hEB00_0000, 64'h1000_0000, 0, 64'hC6C0);
  wait_retires(1);
  check(leaf_all.size() == 2, $sformatf("two runs survive, saw %0d leaves", leaf_all.size()));
  if (leaf_all.size() == 2) begin
    check(leaf_all[0].records == 32768 && leaf_all[1].records == 40000 - 32768, "leaf records");
  end
  check_completion(StatusOk, 40000, 40000 * 16, 6'd20, 7, 64'hC6C0);

  // Every row dropped: OK with zero rows and no merge pass
  clear_logs();
  put_descriptor(64'hD5400, s);
  put_filter(64'hD5400, 1);
  for (int j = 0; j < 16; j++) total_rows[j] = 0;
  send_launch(PktSort, 6'd20, 8, 64'hD5400, 64'hEB00_0000, 64'h1000_0000, 0, 64'hC6C0);
  wait_retires(1);
  check(leaf_all.size() == 0, "nothing to merge");
  check_completion(StatusOk, 0, 0, 6'd20, 8, 64'hC6C0);
  finish_test("test_filter_recount", start_errors);
endtask

// ---------------------------------------------------------------------------
// JOIN with the build side above C: partitions, a second level and chains
// ---------------------------------------------------------------------------

// Header of a partition region: histogram, then offsets from the region base
task automatic put_header(longint unsigned base, int bits, longint counts[$], int slot);
  longint offset;
  offset = ((16 << bits) + 63) / 64 * 64;
  for (int j = 0; j < (1 << bits); j++) begin
    beat_t beat;
    beat = mem_read(base + 8 * j);
    beat[64*((8*j)%64/8)+:64] = counts[j];
    memory[(base+8*j)>>6] = beat;
    beat = mem_read(base + 8 * (1 << bits) + 8 * j);
    beat[64*((8*((1<<bits)+j))%64/8)+:64] = offset;
    memory[(base+8*(1<<bits)+8*j)>>6] = beat;
    offset += (counts[j] * slot + 63) / 64 * 64;
  end
endtask

function automatic longint region_offset(int bits, longint counts[$], int slot, int index);
  longint offset;
  offset = ((16 << bits) + 63) / 64 * 64;
  for (int j = 0; j < index; j++) offset += (counts[j] * slot + 63) / 64 * 64;
  return offset;
endfunction

// Level 1 cuts 70,000 build rows into four partitions. Partition 2 holds
// 66,000 and is cut again, but every row lands in one second-level partition,
// which is then built with chains.
longint split_build1[$] = '{1000, 0, 66000, 3000};
longint split_probe1[$] = '{2000, 500, 4000, 2500};
longint split_build2[$] = '{66000, 0, 0, 0};
longint split_probe2[$] = '{4000, 0, 0, 0};

task automatic setup_split_join(longint unsigned desc, output sort_t s, output longint region);
  s              = plain_sort(70000);
  s.scratch_size = 2 * (70000 + 9000) * 16 + 70000 * 24;
  region         = 64'h40000;
  put_join_descriptor(desc, s, 9000, 1'b0, JoinInner);
  part_required  = region;
  put_header(s.scratch_base, 2, split_build1, 16);
  put_header(s.scratch_base + region, 2, split_probe1, 16);
  put_header(s.scratch_base + 2 * region, 2, split_build2, 16);
  put_header(s.scratch_base + 3 * region, 2, split_probe2, 16);
endtask

task automatic test_join_split();
  int     start_errors;
  sort_t  s;
  longint region;
  longint base;
  longint l2;
  start_errors = errors;
  clear_logs();
  setup_split_join(64'hD6000, s, region);
  base          = s.scratch_base;
  l2            = base + 2 * region;
  probe_records = 700;
  send_launch(PktJoin, 6'd21, 1, 64'hD6000, 64'hEC00_0000, 64'h100000, 0, 64'hC700);
  wait_retires(1);

  check(part_log.size() == 8, $sformatf("two levels of four partition passes, saw %0d",
                                        part_log.size()));
  if (part_log.size() == 8) begin
    for (int i = 0; i < 8; i++) begin
      check(part_log[i].hash && part_log[i].scatter == i[0], "hash passes, histogram first");
      check(part_log[i].bits == 2, "four partitions a level");
      check(part_log[i].hash_skip == ((i < 4) ? 0 : 2), "level 2 takes the next hash bits");
      check(part_log[i].out_base == base + region * (i / 2), $sformatf(
            "region of pass %0d at %h", i, part_log[i].out_base));
    end
  end
  check(hjoin_log.size() == 6, $sformatf("three partitions built and probed, saw %0d",
                                         hjoin_log.size()));
  if (hjoin_log.size() == 6) begin
    check(hjoin_log[0].phase == HjoinBuild && hjoin_log[0].build_rows == 1000, "partition 0");
    check(hjoin_log[1].phase == HjoinProbe && hjoin_log[1].build_rows == 1000, "probe 0");
    check(hjoin_log[0].chain_base == l2 && hjoin_log[0].chain_bytes == s.scratch_size - 2 * region,
          "level 1 chains follow the level 1 regions");
    check(hjoin_log[0].area_lines == 1024, "small partition takes one segment");
    check(hjoin_log[2].build_rows == 66000 && hjoin_log[2].area_lines == 32 * 1024,
          "inseparable partition takes the whole scratchpad");
    check(hjoin_log[2].chain_base == base + 4 * region &&
          hjoin_log[2].chain_bytes == s.scratch_size - 4 * region,
          "level 2 chains follow the level 2 regions");
    check(hjoin_log[4].build_rows == 3000 && hjoin_log[5].phase == HjoinProbe, "partition 3");
  end
  check(scan_log.size() == 8 + 6, $sformatf("scan count %0d", scan_log.size()));
  if (scan_log.size() == 14) begin
    check(scan_log[0].mode == ScanColumns && scan_log[2].mode == ScanColumns &&
          scan_log[0].row_count == 70000 && scan_log[2].row_count == 9000,
          "level 1 reads the tables");
    check(scan_log[4].mode == ScanRecords && scan_log[4].col[0].base == base + 64 &&
          scan_log[4].row_count == 1000 && scan_log[4].slot_bytes == 16, "build partition 0");
    check(scan_log[5].col[0].base == base + region + 64 && scan_log[5].row_count == 2000,
          "probe partition 0");
    check(scan_log[6].mode == ScanRecords &&
          scan_log[6].col[0].base == base + region_offset(2, split_build1, 16, 2) &&
          scan_log[6].row_count == 66000, "level 2 reads build partition 2");
    check(scan_log[8].col[0].base == base + region + region_offset(2, split_probe1, 16, 2) &&
          scan_log[8].row_count == 4000, "level 2 reads probe partition 2");
    check(scan_log[10].col[0].base == l2 + 64 && scan_log[11].col[0].base == l2 + region + 64,
          "second-level partition 0");
    check(scan_log[12].col[0].base == base + region_offset(2, split_build1, 16, 3) &&
          scan_log[13].col[0].base == base + region + region_offset(2, split_probe1, 16, 3),
          "partition 3");
  end
  check(norm_log.size() == 4, "only the table scans are normalized");
  foreach (filt_log[i]) begin
    if (i >= 4) check(filt_log[i].num_predicates == 0, "record scans pass every record");
  end
  check(join_log.size() == 3, "a stream load a probe pass");
  if (join_log.size() == 3) begin
    check(join_log[1].base == 64'hEC00_0000 + 700 * 16 && join_log[2].skip_records == 0,
          "passes append to the region");
  end
  check_completion(StatusOk, 2100, 2100 * 16, 6'd21, 1, 64'hC700);
  finish_test("test_join_split", start_errors);
endtask

// A probe of the third partition fills the region. The RESUME runs no
// partition pass, reads the header of that partition from the saved regions
// and skips what it wrote.
task automatic test_join_split_resume();
  int     start_errors;
  sort_t  s;
  longint region;
  beat_t  cont;
  beat_t  bad;
  start_errors = errors;
  clear_logs();
  setup_split_join(64'hD7000, s, region);
  probe_records = 700;
  send_launch(PktJoin, 6'd22, 1, 64'hD7000, 64'hED00_0000, 1800 * 16, 64'hCD00, 64'hC740);
  wait_retires(1);
  check(hjoin_log.size() == 6, "suspended in the probe of the third partition");
  check_completion(StatusSuspended, 1800, 1800 * 16, 6'd22, 1, 64'hC740);
  cont = mem_read(64'hCD00);
  check(cont[191:128] == 1800, "continuation counts every record emitted");

  // Probe region end at level 1 below its build region end
  clear_logs();
  bad = cont;
  bad[opw_sched_pkg::ContRegionLsb+32+:32] = cont[opw_sched_pkg::ContRegionLsb+:32];
  memory[64'hCD00>>6] = bad;
  send_launch(PktResume, 6'd22, 2, 64'hD7000, 64'hEE00_0000, 64'h100000, 64'hCD00, 64'hC780);
  wait_retires(1);
  check(scan_log.size() == 0 && part_log.size() == 0 && hjoin_log.size() == 0,
        "no pass for a refused continuation");
  check_completion(StatusInvalidDescriptor, 0, 0, 6'd22, 2, 64'hC780);
  check(retire_log.size() == 1 && !retire_log[0].resume, "refused resume leaves HELD");
  memory[64'hCD00>>6] = cont;

  clear_logs();
  send_launch(PktResume, 6'd22, 3, 64'hD7000, 64'hEE00_0000, 64'h100000, 64'hCD00, 64'hC780);
  wait_retires(1);
  check(part_log.size() == 0, $sformatf("no partition pass again, saw %0d", part_log.size()));
  check(hjoin_log.size() == 2 && hjoin_log[0].build_rows == 3000, "partition 3 only");
  check(join_log.size() == 1 && join_log[0].skip_records == 400 &&
        join_log[0].base == 64'hEE00_0000, "records of the pass already written are skipped");
  check_completion(StatusOk, 300, 300 * 16, 6'd22, 3, 64'hC780);

  // Scratch region one byte short
  clear_logs();
  s.scratch_size -= 1;
  put_join_descriptor(64'hD7400, s, 9000, 1'b0, JoinInner);
  send_launch(PktJoin, 6'd22, 4, 64'hD7400, 64'hED00_0000, 64'h100000, 0, 64'hC740);
  wait_retires(1);
  check(scan_log.size() == 0, "no pass before a scratch overflow");
  check_completion(StatusScratchOverflow, 0, 0, 6'd22, 4, 64'hC740);
  finish_test("test_join_split_resume", start_errors);
endtask

// Long keys leave room on chip for a table above C, so the partition of
// 14,000 equal 64-byte keys is built with its own table size. The walk then
// goes on to the empty second-level partitions and to partition 3, which must
// be built in its own allocation class.
longint long_build1[$] = '{0, 0, 14000, 500};
longint long_probe1[$] = '{10, 20, 30, 40};
longint long_build2[$] = '{14000, 0, 0, 0};
longint long_probe2[$] = '{30, 0, 0, 0};

task automatic test_join_split_long_keys();
  int     start_errors;
  sort_t  s;
  longint region;
  start_errors = errors;
  clear_logs();
  s              = plain_sort(14500);
  s.width        = '{64, 0, 0, 0};
  s.kind         = '{KeyString, KeyUint, KeyUint, KeyUint};
  s.scratch_size = 64'h80_0000;
  region         = 64'h13_0000;
  put_join_descriptor(64'hD8000, s, 100, 1'b0, JoinInner);
  part_required = region;
  put_header(s.scratch_base, 2, long_build1, 80);
  put_header(s.scratch_base + region, 2, long_probe1, 80);
  put_header(s.scratch_base + 2 * region, 2, long_build2, 80);
  put_header(s.scratch_base + 3 * region, 2, long_probe2, 80);
  probe_records = 100;
  send_launch(PktJoin, 6'd23, 1, 64'hD8000, 64'hEF00_0000, 64'h100000, 0, 64'hC7C0);
  wait_retires(1);

  check(part_log.size() == 8, $sformatf("two levels of partition passes, saw %0d",
                                        part_log.size()));
  check(hjoin_log.size() == 4, $sformatf("two partitions built and probed, saw %0d",
                                         hjoin_log.size()));
  if (hjoin_log.size() == 4) begin
    check(hjoin_log[0].phase == HjoinBuild && hjoin_log[0].build_rows == 14000,
          "inseparable partition first");
    check(hjoin_log[1].phase == HjoinProbe && hjoin_log[1].area_lines == hjoin_log[0].area_lines,
          "probe keeps the table size of its build");
    check(hjoin_log[2].phase == HjoinBuild && hjoin_log[2].build_rows == 500, "partition 3");
    check(hjoin_log[2].area_lines == 2 * 1024, $sformatf(
          "two segments hold 500 tuples of 80 bytes, saw %0d lines", hjoin_log[2].area_lines));
  end
  check_completion(StatusOk, 200, 200 * 16, 6'd23, 1, 64'hC7C0);
  finish_test("test_join_split_long_keys", start_errors);
endtask

// Error responses on the completion record of a job that failed its
// descriptor check, of one that failed its descriptor read, and of one that
// ended OK. The job outcome and its address must survive the record error.
task automatic check_record_error(status_e status, longint err_addr, longint cmpl_addr);
  check(retire_log.size() != 0, "no retire");
  if (retire_log.size() == 0) return;
  check(retire_log[$].status == status, $sformatf("retire status %0d, expected %0d",
                                                  retire_log[$].status, status));
  check(status == StatusOk || retire_log[$].err_addr == err_addr, "job error address");
  check(retire_log[$].cmpl_error && retire_log[$].cmpl_addr == cmpl_addr,
        "completion record error and address");
endtask

task automatic test_completion_error();
  int    start_errors;
  sort_t s;
  start_errors = errors;
  clear_logs();
  s           = plain_sort(100);
  s.bad_width = 1'b1;
  put_descriptor(64'h40000, s);
  cmpl_error_addr = 64'h90C0;
  send_launch(PktSort, 6'd2, 1, 64'h40000, 64'h8300_0000, 64'h1000, 0, 64'h90C0);
  wait_retires(1);
  check_completion(StatusInvalidDescriptor, 0, 0, 6'd2, 1, 64'h90C0);
  check_record_error(StatusInvalidDescriptor, 64'h40000, 64'h90C0);

  clear_logs();
  s = plain_sort(1000);
  put_descriptor(64'h71000, s);
  error_addr_lo   = 64'h71040;
  error_addr_hi   = 64'h71080;
  cmpl_error_addr = 64'h91C0;
  send_launch(PktSort, 6'd5, 9, 64'h71000, 64'h8600_0000, 64'h100000, 0, 64'h91C0);
  wait_retires(1);
  error_addr_lo = '1;
  error_addr_hi = '0;
  check_record_error(StatusMemoryError, 64'h71000, 64'h91C0);

  clear_logs();
  s = plain_sort(1000);
  put_descriptor(64'h72000, s);
  for (int j = 0; j < 16; j++) total_rows[j] = 1000;
  cmpl_error_addr = 64'h9200;
  send_launch(PktSort, 6'd3, 18, 64'h72000, 64'h8000_0000, 64'h100000, 0, 64'h9200);
  wait_retires(1);
  check_record_error(StatusOk, 0, 64'h9200);
  cmpl_error_addr = '1;
  finish_test("test_completion_error", start_errors);
endtask

// ---------------------------------------------------------------------------
// A write error or an abort after the last pass of a job, while B responses
// of its writes are still out, sets the status of its completion record
// ---------------------------------------------------------------------------
task automatic late_job_event(pkt_type_e op, logic abort, queue_id_t queue, int index,
                              longint desc, longint cmpl);
  int      guard;
  job_id_t job;
  status_e expected;
  clear_logs();
  write_tail = 300;
  if (op == PktPartition) begin
    put_partition(desc, 4, 0);
    part_required = 1024 + 100 * 16 + 16 * 64;
  end else begin
    put_descriptor(desc, plain_sort(100));
  end
  for (int j = 0; j < 16; j++) total_rows[j] = 100;
  send_launch(op, queue, index, desc, 64'hE300_0000, 64'h100000, 0, cmpl);

  // The last pass has ended 50 cycles ago and its writes are still out
  guard = 0;
  while ((scan_log.size() == 0 || !(tail_timer[scan_log[$].job] inside {[1 : write_tail - 50]})) &&
         guard < 20000) begin
    @(posedge clk);
    guard++;
  end
  check(guard < 20000, "last pass ends");
  job = scan_log[$].job;
  if (abort) begin
    abort_queue <= queue;
    abort_code  <= StatusAborted;
    abort_valid <= 1'b1;
  end else begin
    wr_err       <= '{job: job, code: StatusMemoryError, addr: 64'hE300_0440};
    wr_err_valid <= 1'b1;
  end
  @(posedge clk);
  abort_valid  <= 1'b0;
  wr_err_valid <= 1'b0;
  wait_retires(1);

  // The next job may take the same entry, so its tail starts from zero
  repeat (write_tail) @(posedge clk);
  write_tail = 0;
  expected   = abort ? StatusAborted : StatusMemoryError;
  check_completion(expected, 0, 0, queue, index, cmpl);
  if (!abort) begin
    check(retire_log.size() != 0 && retire_log[$].err_addr == 64'hE300_0440,
          "late write error logs the burst address");
  end
endtask

task automatic test_late_write_error();
  int start_errors;
  start_errors = errors;
  late_job_event(PktPartition, 1'b0, 6'd30, 1, 64'hC2000, 64'hC6C0);
  late_job_event(PktPartition, 1'b1, 6'd31, 2, 64'hC3000, 64'hC700);
  late_job_event(PktSort, 1'b0, 6'd32, 3, 64'hC4000, 64'hC740);
  late_job_event(PktSort, 1'b1, 6'd33, 4, 64'hC5000, 64'hC780);
  finish_test("test_late_write_error", start_errors);
endtask

// ---------------------------------------------------------------------------
// A RESUME retires with resume set only when its continuation was loaded and
// accepted, and then names the origin queue of the continuation
// ---------------------------------------------------------------------------
task automatic test_resume_not_accepted();
  int    start_errors;
  sort_t s;
  beat_t cont;
  beat_t saved;
  start_errors = errors;

  // SORT suspends on queue 40
  clear_logs();
  s = plain_sort(1000);
  put_descriptor(64'hC6000, s);
  for (int j = 0; j < 16; j++) total_rows[j] = 1000;
  send_launch(PktSort, 6'd40, 1, 64'hC6000, 64'hE400_0000, 300 * 16, 64'hCD00, 64'hC7C0);
  wait_retires(1);
  check_completion(StatusSuspended, 300, 4800, 6'd40, 1, 64'hC7C0);
  saved = mem_read(64'hCD00);

  // pass_kind of a probe, refused by the SORT plan
  cont = saved;
  cont[95:64] = 32'd2;
  memory[64'hCD00>>6] = cont;
  clear_logs();
  send_launch(PktResume, 6'd41, 1, 64'hC6000, 64'hE500_0000, 64'h100000, 64'hCD00, 64'hC800);
  wait_retires(1);
  check_completion(StatusInvalidDescriptor, 0, 0, 6'd41, 1, 64'hC800);
  check(retire_log.size() != 0 && !retire_log[$].resume, "pass_kind refused in the plan");

  // Error response on the continuation read
  memory[64'hCD00>>6] = saved;
  error_addr_lo = 64'hCD00;
  error_addr_hi = 64'hCD40;
  clear_logs();
  send_launch(PktResume, 6'd42, 1, 64'hC6000, 64'hE500_0000, 64'h100000, 64'hCD00, 64'hC840);
  wait_retires(1);
  error_addr_lo = '1;
  error_addr_hi = '0;
  check_completion(StatusMemoryError, 0, 0, 6'd42, 1, 64'hC840);
  check(retire_log.size() != 0 && !retire_log[$].resume, "continuation read failed");

  // Abort while the continuation is read
  clear_logs();
  send_launch(PktResume, 6'd43, 1, 64'hC6000, 64'hE500_0000, 64'h100000, 64'hCD00, 64'hC880);
  abort_queue <= 6'd43;
  abort_code  <= StatusAborted;
  abort_valid <= 1'b1;
  @(posedge clk);
  abort_valid <= 1'b0;
  wait_retires(1);
  check_completion(StatusAborted, 0, 0, 6'd43, 1, 64'hC880);
  check(retire_log.size() != 0 && !retire_log[$].resume, "aborted before the continuation");

  // The accepted RESUME completes and names queue 40
  clear_logs();
  send_launch(PktResume, 6'd44, 1, 64'hC6000, 64'hE500_0000, 64'h100000, 64'hCD00, 64'hC8C0);
  wait_retires(1);
  check_completion(StatusOk, 700, 700 * 16, 6'd44, 1, 64'hC8C0);
  check(retire_log.size() != 0 && retire_log[$].resume && retire_log[$].origin_queue == 40,
        "accepted resume names its origin");

  // An inner JOIN suspends, and pass_kind 1 is refused by the JOIN plan
  clear_logs();
  s              = plain_sort(2000);
  s.scratch_size = 2000 * 16;
  put_join_descriptor(64'hC7000, s, 3000, 1'b0, JoinInner);
  probe_records = 5000;
  send_launch(PktJoin, 6'd45, 1, 64'hC7000, 64'hE600_0000, 2000 * 16, 64'hCD40, 64'hC900);
  wait_retires(1);
  check_completion(StatusSuspended, 2000, 2000 * 16, 6'd45, 1, 64'hC900);
  cont = mem_read(64'hCD40);
  cont[95:64] = 32'd1;
  memory[64'hCD40>>6] = cont;
  clear_logs();
  send_launch(PktResume, 6'd46, 1, 64'hC7000, 64'hE700_0000, 64'h100000, 64'hCD40, 64'hC940);
  wait_retires(1);
  check_completion(StatusInvalidDescriptor, 0, 0, 6'd46, 1, 64'hC940);
  check(retire_log.size() != 0 && !retire_log[$].resume, "JOIN pass_kind refused in the plan");
  finish_test("test_resume_not_accepted", start_errors);
endtask

// ---------------------------------------------------------------------------
// An abort that reaches a job in the cycles after its completion record was
// built leaves the status of the record and of the retire alike
// ---------------------------------------------------------------------------
task automatic abort_after_record(pkt_type_e op, int offset, queue_id_t queue, longint desc,
                                  longint cont, longint cmpl, longint rows);
  int guard;
  clear_logs();
  send_launch(op, queue, offset, desc, 64'hE800_0000, 64'h100000, cont, cmpl);

  // The record build has no port of its own, so it is read inside the scheduler
  guard = 0;
  while (!dut.record_build && guard < 200000) begin
    @(negedge clk);
    guard++;
  end
  check(guard < 200000, "completion record built");
  repeat (offset) @(negedge clk);
  check(abort_ready, "abort taken");
  abort_queue <= queue;
  abort_code  <= StatusAborted;
  abort_valid <= 1'b1;
  @(negedge clk);
  abort_valid <= 1'b0;
  wait_retires(1);

  check(
      cmpl_log.size() != 0 && retire_log.size() != 0 &&
        retire_log[$].status == cmpl_log[$].record.status,
      $sformatf(
      "%s aborted %0d cycles after its record: retire status %0d, record status %0d",
      op.name(),
      offset,
      (retire_log.size() != 0) ? retire_log[$].status : 0,
      (cmpl_log.size() != 0) ? cmpl_log[$].record.status : 0
      ));
  check_completion(StatusOk, rows, rows * 16, queue, offset, cmpl);
endtask

task automatic test_abort_after_record();
  int    start_errors;
  sort_t s;
  start_errors = errors;
  s = plain_sort(1000);
  put_descriptor(64'hD8000, s);
  for (int j = 0; j < 16; j++) total_rows[j] = 1000;
  for (int offset = 0; offset < 4; offset++) begin
    abort_after_record(PktSort, offset, queue_id_t'(48 + offset), 64'hD8000, 0,
                       64'hDC00 + 64 * offset, 1000);
  end

  // Suspended SORT, then accepted RESUMEs of its continuation
  clear_logs();
  send_launch(PktSort, 6'd52, 1, 64'hD8000, 64'hE800_0000, 300 * 16, 64'hDA00, 64'hDD00);
  wait_retires(1);
  check_completion(StatusSuspended, 300, 4800, 6'd52, 1, 64'hDD00);
  for (int offset = 0; offset < 4; offset++) begin
    abort_after_record(PktResume, offset, queue_id_t'(53 + offset), 64'hD8000, 64'hDA00,
                       64'hDE00 + 64 * offset, 700);
    check(retire_log.size() != 0 && retire_log[$].resume && retire_log[$].origin_queue == 52,
          "accepted resume names its origin");
  end
  finish_test("test_abort_after_record", start_errors);
endtask

task automatic run_tests();
  test_single_run();
  test_two_runs_fence();
  test_multilevel();
  test_invalid_descriptor();
  test_scratch_overflow();
  test_suspend_resume();
  test_memory_error();
  test_descriptor_read_error();
  test_completion_error();
  test_abort_queue();
  test_abort_engines_next_job();
  test_concurrent();
  test_resume_merge_level();
  test_resume_merge_refused();
  test_table_full();
  test_unused_keys();
  test_partition();
  test_partition_region_small();
  test_join_inner();
  test_join_semi_scratch();
  test_join_right_suspend();
  test_join_split();
  test_join_split_resume();
  test_join_split_long_keys();
  test_join_probe_suspend();
  test_filter_check();
  test_filter_recount();
  test_late_write_error();
  test_abort_after_record();
  test_resume_not_accepted();
  test_reset_mid_job();
endtask
