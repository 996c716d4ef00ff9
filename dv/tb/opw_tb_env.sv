// =============================================================================
// opw_tb_env.sv : Host model, AXI4-Lite driver and tests
// =============================================================================

package opw_tb_env_pkg;

  import opw_pkg::*;
  import opw_tb_pkg::*;

  class opw_env;

    virtual opw_tb_if vif;

    // ===========================================================================
    // Test state
    // ===========================================================================

    string            test_name;
    string            case_dir;
    int               seed;
    longint           timeout_cycles;
    int               failures;

    // Host view of each queue
    longint           ring_va        [MaxQueues];
    longint           rdidx_va       [MaxQueues];
    int               ring_log2      [MaxQueues];
    int               ring_pasid     [MaxQueues];
    int               next_index     [MaxQueues];

    // Dispatch measurement and doorbell count
    longint           doorbell_cycle;
    longint           doorbells_rung;


    task fail(input string message);
      failures++;
      $display("FAIL [%0d]: %s", vif.cycle, message);
      $fflush();
    endtask

    task expect_equal(input string what, input longint seen, input longint expected);
      if (seen != expected) begin
        fail($sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
      end
    endtask

    // ===========================================================================
    // Cycle helpers
    // ===========================================================================

    // Inputs change one unit after the edge and are sampled two units after it,
    // so every handshake decision sees settled values.
    task step();
      @(posedge vif.clk);
      #1;
    endtask

    task wait_cycles(input int count);
      repeat (count) step();
    endtask

    task reset_block(input int cycles);
      vif.rst_n = 1'b0;
      wait_cycles(cycles);
      vif.rst_n = 1'b1;
    endtask

    // ===========================================================================
    // AXI4-Lite host driver
    // ===========================================================================

    logic   axil_busy;
    longint write_handshake_cycle;

    task axil_idle();
      vif.s_axil_awvalid = 1'b0;
      vif.s_axil_wvalid  = 1'b0;
      vif.s_axil_bready  = 1'b0;
      vif.s_axil_arvalid = 1'b0;
      vif.s_axil_rready  = 1'b0;
      vif.s_axil_awaddr  = '0;
      vif.s_axil_wdata   = '0;
      vif.s_axil_wstrb   = '0;
      vif.s_axil_araddr  = '0;
    endtask

    task axil_write(input logic [15:0] addr, input logic [31:0] data, output logic [1:0] resp);
      bit aw_done = 0;
      bit w_done = 0;
      int guard = 0;
      while (axil_busy) step();
      axil_busy = 1'b1;
      vif.s_axil_awaddr = addr;
      vif.s_axil_awvalid = 1'b1;
      vif.s_axil_wdata = data;
      vif.s_axil_wstrb = 4'hF;
      vif.s_axil_wvalid = 1'b1;
      vif.s_axil_bready = 1'b1;
      while (!(aw_done && w_done)) begin
        #1;
        if (vif.s_axil_awvalid && vif.s_axil_awready) aw_done = 1;
        if (vif.s_axil_wvalid && vif.s_axil_wready) w_done = 1;
        @(posedge vif.clk);
        write_handshake_cycle = vif.cycle;
        #1;
        if (aw_done) vif.s_axil_awvalid = 1'b0;
        if (w_done) vif.s_axil_wvalid = 1'b0;
        if (++guard > 1000) begin
          fail($sformatf("AXI4-Lite write to 0x%04h not accepted", addr));
          break;
        end
      end
      guard = 0;
      forever begin
        #1;
        if (vif.s_axil_bvalid) begin
          resp = vif.s_axil_bresp;
          step();
          break;
        end
        step();
        if (++guard > 1000) begin
          fail($sformatf("AXI4-Lite write to 0x%04h got no response", addr));
          resp = 2'b11;
          break;
        end
      end
      vif.s_axil_bready = 1'b0;
      axil_busy = 1'b0;
    endtask

    task axil_read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
      int guard = 0;
      while (axil_busy) step();
      axil_busy = 1'b1;
      vif.s_axil_araddr = addr;
      vif.s_axil_arvalid = 1'b1;
      vif.s_axil_rready = 1'b1;
      forever begin
        #1;
        if (vif.s_axil_arready) begin
          step();
          break;
        end
        step();
        if (++guard > 1000) begin
          fail($sformatf("AXI4-Lite read of 0x%04h not accepted", addr));
          break;
        end
      end
      vif.s_axil_arvalid = 1'b0;
      guard = 0;
      forever begin
        #1;
        if (vif.s_axil_rvalid) begin
          data = vif.s_axil_rdata;
          resp = vif.s_axil_rresp;
          step();
          break;
        end
        step();
        if (++guard > 1000) begin
          fail($sformatf("AXI4-Lite read of 0x%04h got no response", addr));
          data = '0;
          resp = 2'b11;
          break;
        end
      end
      vif.s_axil_rready = 1'b0;
      axil_busy = 1'b0;
    endtask

    task reg_write(input logic [15:0] addr, input logic [31:0] data);
      logic [1:0] resp;
      axil_write(addr, data, resp);
      if (resp != 2'b00) fail($sformatf("write 0x%08h to 0x%04h returned %0d", data, addr, resp));
    endtask

    task reg_read(input logic [15:0] addr, output logic [31:0] data);
      logic [1:0] resp;
      axil_read(addr, data, resp);
      if (resp != 2'b00) fail($sformatf("read of 0x%04h returned %0d", addr, resp));
    endtask

    // ===========================================================================
    // Host model
    // ===========================================================================

    task queue_setup(input int q, input int size_log2, input int pasid);
      ring_va[q]    = tb_alloc(pasid, 64 << size_log2);
      rdidx_va[q]   = tb_alloc(pasid, 64);
      ring_log2[q]  = size_log2;
      ring_pasid[q] = pasid;
      next_index[q] = 0;
      tb_host_fill(pasid, ring_va[q], 64 << size_log2, 0);
      tb_host_write(pasid, rdidx_va[q], 0, 8);
      reg_write(queue_reg(q, QwBaseLo), ring_va[q][31:0]);
      reg_write(queue_reg(q, QwBaseHi), ring_va[q][63:32]);
      reg_write(queue_reg(q, QwSizeLog2), size_log2);
      reg_write(queue_reg(q, QwPasid), pasid);
      reg_write(queue_reg(q, QwRdidxLo), rdidx_va[q][31:0]);
      reg_write(queue_reg(q, QwRdidxHi), rdidx_va[q][63:32]);
      reg_write(queue_reg(q, QwRdIndex), 0);
      tb_queue_config(q, ring_va[q], size_log2, pasid, rdidx_va[q], 0);
      reg_write(queue_reg(q, QwCtrl), 1);
      tb_queue_enable(q, 1);
    endtask

    task block_enable();
      reg_write(RegCtrl, 1);
    endtask

    function longint slot_va(input int q, input int index);
      return ring_va[q] + 64 * longint'(index & ((1 << ring_log2[q]) - 1));
    endfunction

    // Waits until the block has released the slot of this index
    task wait_slot_free(input int q, input int index);
      longint guard = 0;
      while (index - int'(tb_host_read(
          ring_pasid[q], rdidx_va[q], 4
      )) >= (1 << ring_log2[q])) begin
        wait_cycles(16);
        guard += 16;
        if (guard > timeout_cycles) begin
          fail($sformatf("queue %0d slot of packet %0d never released", q, index));
          break;
        end
      end
    endtask

    task ring_doorbell(input int q, input int index);
      logic [1:0] resp;
      tb_doorbell(q, index);
      doorbells_rung++;
      axil_write(doorbell_reg(q), index, resp);
      doorbell_cycle = write_handshake_cycle;
      if (resp != 2'b00) fail($sformatf("doorbell of queue %0d returned %0d", q, resp));
    endtask

    // Claims the next index, writes body then header, rings the doorbell
    task submit(input int q, input bit [511:0] packet, input bit ring, output int index);
      index = next_index[q]++;
      wait_slot_free(q, index);
      tb_write_packet(q, ring_pasid[q], slot_va(q, index), index, packet, 1);
      if (ring) ring_doorbell(q, index + 1);
    endtask

    task new_completion(input int pasid, output longint va);
      va = tb_alloc(pasid, 64);
      tb_host_fill(pasid, va, 64, 0);
      tb_host_write(pasid, va, 1, 8);
    endtask

    task wait_signal(input int pasid, input longint va, output longint value);
      longint guard = 0;
      value = tb_host_read(pasid, va, 8);
      while (value == 1) begin
        wait_cycles(8);
        guard += 8;
        value = tb_host_read(pasid, va, 8);
        if (guard > timeout_cycles) begin
          fail($sformatf("completion at 0x%0h never written", va));
          break;
        end
      end
    endtask

    // Waits for the model to have nothing in flight and the port to drain
    task wait_quiet();
      longint guard = 0;
      while (tb_model_pending() != 0 || tb_outstanding() != 0) begin
        wait_cycles(16);
        guard += 16;
        if (guard > timeout_cycles) begin
          fail($sformatf("%0d packets still in flight", tb_model_pending()));
          break;
        end
      end
      wait_cycles(64);
    endtask

    // ===========================================================================
    // Descriptors
    // ===========================================================================

    task write_table(input int pasid, input longint va, input table_t table_value);
      tb_host_fill(pasid, va, 192, 0);
      tb_host_write(pasid, va + 0, table_value.rows, 8);
      tb_host_write(pasid, va + 8, table_value.rowid_list, 8);
      tb_host_write(pasid, va + 16, table_value.num_columns, 1);
      for (int c = 0; c < 8; c++) begin
        tb_host_write(pasid, va + 32 + 4 * c, table_value.column[c].stride, 2);
        tb_host_write(pasid, va + 34 + 4 * c, table_value.column[c].width, 1);
        tb_host_write(pasid, va + 35 + 4 * c, table_value.column[c].has_nulls, 1);
        tb_host_write(pasid, va + 64 + 16 * c, table_value.column[c].base, 8);
        tb_host_write(pasid, va + 72 + 16 * c, table_value.column[c].nulls, 8);
      end
    endtask

    task write_descriptor(input int pasid, input longint va, input pkt_type_e op,
                          input int num_keys, input key_t keys[4], input table_t build,
                          input table_t probe, input longint scratch_base,
                          input longint scratch_size, input int join_type, input int partition_bits,
                          input int partition_mode);
      tb_host_fill(pasid, va, 512, 0);
      tb_host_write(pasid, va + 0, op, 1);
      tb_host_write(pasid, va + 1, join_type, 1);
      tb_host_write(pasid, va + 2, partition_bits, 1);
      tb_host_write(pasid, va + 3, partition_mode, 1);
      tb_host_write(pasid, va + 4, num_keys, 1);
      tb_host_write(pasid, va + 8, scratch_base, 8);
      tb_host_write(pasid, va + 16, scratch_size, 8);
      for (int k = 0; k < 4; k++) begin
        tb_host_write(pasid, va + 32 + 8 * k, keys[k].column, 1);
        tb_host_write(pasid, va + 33 + 8 * k, keys[k].kind, 1);
        tb_host_write(pasid, va + 34 + 8 * k, keys[k].width, 1);
        tb_host_write(pasid, va + 35 + 8 * k, {keys[k].nulls_last, keys[k].descending}, 1);
        tb_host_write(pasid, va + 36 + 8 * k, keys[k].probe_column, 1);
      end
      write_table(pasid, va + 64, build);
      write_table(pasid, va + 256, probe);
    endtask

    // Table from a generated case folder: table.txt and one file a column
    task load_table(input string name, input int pasid, output table_t table_value,
                    output key_t keys[4], output int num_keys);
      int    file;
      string word;
      string path;
      int    c;
      table_value = '{default: 0, column: '{default: '{default: 0}}};
      keys = '{default: '{default: 0}};
      num_keys = 0;
      file = $fopen({case_dir, "/", name, "/table.txt"}, "r");
      if (file == 0) begin
        fail($sformatf("no generated table %s in %s", name, case_dir));
        return;
      end
      while ($fscanf(
          file, "%s", word
      ) == 1) begin
        if (word == "rows") begin
          void'($fscanf(file, "%d", table_value.rows));
        end else if (word == "column") begin
          void'($fscanf(file, "%d", c));
          void'($fscanf(
              file,
              "%d %d %d %d",
              table_value.column[c].kind,
              table_value.column[c].width,
              table_value.column[c].stride,
              table_value.column[c].has_nulls
          ));
          table_value.num_columns = c + 1 > table_value.num_columns ? c + 1 : table_value.num_columns;
          table_value.column[c].base =
              tb_alloc(pasid, table_value.rows * table_value.column[c].stride + 64);
          path = $sformatf("%s/%s/column%0d.bin", case_dir, name, c);
          if (tb_load_file(pasid, table_value.column[c].base, path) < 0)
            fail({"cannot load ", path});
          if (table_value.column[c].has_nulls) begin
            table_value.column[c].nulls = tb_alloc(pasid, table_value.rows / 8 + 64);
            path = $sformatf("%s/%s/nulls%0d.bin", case_dir, name, c);
            if (tb_load_file(pasid, table_value.column[c].nulls, path) < 0) begin
              fail({"cannot load ", path});
            end
          end
        end else if (word == "rowids") begin
          void'($fscanf(file, "%d", table_value.rows));
          table_value.rowid_list = tb_alloc(pasid, table_value.rows * 8 + 64);
          path = $sformatf("%s/%s/rowids.bin", case_dir, name);
          if (tb_load_file(pasid, table_value.rowid_list, path) < 0) fail({"cannot load ", path});
        end else if (word == "key") begin
          void'($fscanf(
              file,
              "%d %d %d %d %d",
              keys[num_keys].column,
              keys[num_keys].kind,
              keys[num_keys].width,
              keys[num_keys].descending,
              keys[num_keys].nulls_last
          ));
          num_keys++;
        end
      end
      $fclose(file);
    endtask

    // Key bytes and slot size of a key set on one table
    function int key_bytes(input table_t table_value, input key_t keys[4], input int num_keys);
      int total = 0;
      for (int k = 0; k < num_keys; k++) begin
        total += keys[k].width + int'(table_value.column[keys[k].column].has_nulls);
      end
      return total;
    endfunction

    // Scratch needed by a SORT from its run count
    function longint sort_scratch(input longint rows, input int kb);
      int     slot = (((kb + 7) / 8 * 8 + 8) + 15) / 16 * 16;
      longint blocks = 524288 / (1024 * slot);
      longint run_records;
      longint runs;
      if (blocks > 32) blocks = 32;
      run_records = 1024 * blocks;
      runs = (rows + run_records - 1) / run_records;
      return runs <= 1 ? 0 : runs <= 32 ? rows * slot : 2 * rows * slot;
    endfunction


    task prepare_sort(input int pasid, input table_t table_value, input key_t keys[4],
                      input int num_keys, input longint output_size, output job_t job);
      table_t none = '{default: 0, column: '{default: '{default: 0}}};
      int     kb = key_bytes(table_value, keys, num_keys);
      longint scratch_size = sort_scratch(table_value.rows, kb);
      job.descriptor   = tb_alloc(pasid, 512);
      job.output_size  = output_size;
      job.output_base  = tb_alloc(pasid, output_size + 64);
      job.scratch      = scratch_size ? tb_alloc(pasid, scratch_size) : 0;
      job.continuation = tb_alloc(pasid, 512);
      new_completion(pasid, job.completion);
      tb_host_fill(pasid, job.output_base, output_size, 8'hA5);
      write_descriptor(pasid, job.descriptor, PktSort, num_keys, keys, table_value, none,
                       job.scratch, scratch_size, 0, 0, 0);
    endtask

    function bit [511:0] job_packet(input pkt_type_e kind, input bit barrier, input job_t job);
      return command_packet(
          kind,
          barrier,
          job.descriptor,
          job.output_base,
          job.output_size,
          job.continuation,
          job.completion
      );
    endfunction


    // =========================================================================
    // Tests
    // =========================================================================

    `include "opw_tests.svh"
    `include "opw_tests_ecc.svh"
    `include "opw_tests_review.svh"

    task run_named_test(input string name);
      case (name)
        "test_ecc_corrected":            test_ecc_corrected();
        "test_ecc_uncorrectable":        test_ecc_uncorrectable();
        "test_sort_long_mixed_prefix":   test_sort_long_mixed_prefix();
        "test_dispatch_under_gather":    test_dispatch_under_gather();
        "test_abort_engine_reuse":       test_abort_engine_reuse();
        "test_filter_long_string_rate":  test_filter_long_string_rate();
        "test_all_queues_in_flight":     test_all_queues_in_flight();
        "test_random_mix_4",
        "test_random_mix_5",
        "test_random_mix_6",
        "test_random_mix_suspend_abort": test_random_mix();
        default:                         run_test(name);
      endcase
    endtask

    // =========================================================================
    // Main sequence
    // =========================================================================

    function new(virtual opw_tb_if vif);
      this.vif = vif;
    endfunction

    task finish_test();
      int errors;

      // A failed test skips the wait, because what it left in flight may never drain
      if (failures == 0) wait_quiet();
      errors = tb_final();
      failures += errors;
      $display("completions checked: %0d, scoreboard errors: %0d", tb_completions(), errors);
      $display("RESULT %s %s", test_name, failures == 0 ? "PASS" : "FAIL");
      $finish;
    endtask

    // State of every used queue when the run hangs, then the verdict
    task watchdog();
      logic [31:0] value;
      logic [31:0] rd_index;
      logic [31:0] fetch_index;
      logic [31:0] wr_index;
      while (vif.cycle < timeout_cycles) wait_cycles(1024);
      fail($sformatf(
           "watchdog expired: %0d packets in flight in the model, %0d bursts on the port",
           tb_model_pending(),
           tb_outstanding()
           ));
      reg_read(RegStatus, value);
      $display("  block STATUS 0x%08h, completions checked %0d", value, tb_completions());
      for (int q = 0; q < queues_used; q++) begin
        reg_read(queue_reg(q, QwStatus), value);
        reg_read(queue_reg(q, QwWrIndex), wr_index);
        reg_read(queue_reg(q, QwFetchIndex), fetch_index);
        reg_read(queue_reg(q, QwRdIndex), rd_index);
        $display("  queue %0d STATUS 0x%08h WR %0d FETCH %0d RD %0d, model RD %0d", q, value,
                 wr_index, fetch_index, rd_index, tb_model_queue(q, 3));
      end
      $display("RESULT %s FAIL", test_name);
      $fflush();
      $finish;
    endtask

    task main();
      int rd_latency;
      int wr_latency;
      int stall;
      axil_idle();
      axil_busy = 1'b0;
      failures = 0;
      doorbells_rung = 0;
      vif.fetch_cycle = -1;
      vif.watch_addr = -1;
      if (!$value$plusargs("test=%s", test_name)) test_name = "test_reset_idle";
      if (!$value$plusargs("cases=%s", case_dir)) case_dir = "build/verif/cases";
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("timeout=%d", timeout_cycles)) timeout_cycles = 2_000_000;
      if (!$value$plusargs("rd_latency=%d", rd_latency)) rd_latency = 300;
      if (!$value$plusargs("wr_latency=%d", wr_latency)) wr_latency = 300;
      if (!$value$plusargs("stall=%d", stall)) stall = 5;
      tb_init(seed, rd_latency, wr_latency, stall, 0);
      if ($test$plusargs("trace_axi")) tb_trace(1);
      $display("test %s seed %0d latency %0d/%0d stall %0d%%", test_name, seed, rd_latency,
               wr_latency, stall);
      fork
        watchdog();
      join_none
      wait_cycles(4);
      vif.rst_n = 1'b1;
      wait_cycles(8);
      run_named_test(test_name);
      finish_test();
    endtask

  endclass

endpackage
