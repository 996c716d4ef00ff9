// =============================================================================
// opw_tb_top.sv : Top-level testbench of opw_top
// =============================================================================

`timescale 1ns / 100ps

module opw_tb_top;

  import opw_pkg::*;
  import opw_tb_pkg::*;

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================

  localparam int unsigned HalfPeriod = 5;

  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
  end

  always #(HalfPeriod) clk = ~clk;

  always_ff @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic [AxilAddrWidth-1:0] s_axil_awaddr;
  logic                     s_axil_awvalid;
  logic                     s_axil_awready;
  logic [AxilDataWidth-1:0] s_axil_wdata;
  logic [AxilStrbWidth-1:0] s_axil_wstrb;
  logic                     s_axil_wvalid;
  logic                     s_axil_wready;
  logic [              1:0] s_axil_bresp;
  logic                     s_axil_bvalid;
  logic                     s_axil_bready;
  logic [AxilAddrWidth-1:0] s_axil_araddr;
  logic                     s_axil_arvalid;
  logic                     s_axil_arready;
  logic [AxilDataWidth-1:0] s_axil_rdata;
  logic [              1:0] s_axil_rresp;
  logic                     s_axil_rvalid;
  logic                     s_axil_rready;

  logic [   AxiIdWidth-1:0] m_axi_awid;
  logic [ AxiAddrWidth-1:0] m_axi_awaddr;
  logic [              7:0] m_axi_awlen;
  logic [              2:0] m_axi_awsize;
  logic [              1:0] m_axi_awburst;
  logic [   PasidWidth-1:0] m_axi_awuser;
  logic                     m_axi_awvalid;
  logic                     m_axi_awready;
  logic [ AxiDataWidth-1:0] m_axi_wdata;
  logic [ AxiStrbWidth-1:0] m_axi_wstrb;
  logic                     m_axi_wlast;
  logic                     m_axi_wvalid;
  logic                     m_axi_wready;
  logic [   AxiIdWidth-1:0] m_axi_bid;
  logic [              1:0] m_axi_bresp;
  logic                     m_axi_bvalid;
  logic                     m_axi_bready;
  logic [   AxiIdWidth-1:0] m_axi_arid;
  logic [ AxiAddrWidth-1:0] m_axi_araddr;
  logic [              7:0] m_axi_arlen;
  logic [              2:0] m_axi_arsize;
  logic [              1:0] m_axi_arburst;
  logic [   PasidWidth-1:0] m_axi_aruser;
  logic                     m_axi_arvalid;
  logic                     m_axi_arready;
  logic [   AxiIdWidth-1:0] m_axi_rid;
  logic [ AxiDataWidth-1:0] m_axi_rdata;
  logic [              1:0] m_axi_rresp;
  logic                     m_axi_rlast;
  logic                     m_axi_rvalid;
  logic                     m_axi_rready;
  logic                     irq;

  opw_top #(
      .Cfg(OpwDefaultCfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awuser  (m_axi_awuser),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_aruser  (m_axi_aruser),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .irq_o         (irq)
  );

  opw_tb_mem u_mem (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .cycle_i(cycle),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awuser (m_axi_awuser),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .aruser (m_axi_aruser),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  // ===========================================================================
  // Test state
  // ===========================================================================

  string  test_name;
  string  case_dir;
  int     seed;
  longint timeout_cycles;
  int     failures;

  // Host view of each queue
  longint ring_va        [MaxQueues];
  longint rdidx_va       [MaxQueues];
  int     ring_log2      [MaxQueues];
  int     ring_pasid     [MaxQueues];
  int     next_index     [MaxQueues];

  // Dispatch measurement
  longint doorbell_cycle;
  longint watch_addr;
  longint fetch_cycle;

  always_ff @(posedge clk) begin
    if (rst_n && m_axi_arvalid && m_axi_arid == '0 && fetch_cycle < 0 &&
        longint'(m_axi_araddr) == watch_addr) begin
      fetch_cycle <= cycle;
    end
  end

  task automatic fail(input string message);
    failures++;
    $display("FAIL [%0d]: %s", cycle, message);
  endtask

  task automatic expect_equal(input string what, input longint seen, input longint expected);
    if (seen != expected) begin
      fail($sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
    end
  endtask

  // ===========================================================================
  // Cycle helpers
  // ===========================================================================

  // Inputs change one unit after the edge and are sampled two units after it,
  // so every handshake decision sees settled values.
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) step();
  endtask

  task automatic reset_block(input int cycles);
    rst_n = 1'b0;
    wait_cycles(cycles);
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // AXI4-Lite host driver
  // ===========================================================================

  logic   axil_busy;
  longint write_handshake_cycle;

  task automatic axil_idle();
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b0;
    s_axil_awaddr  = '0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_araddr  = '0;
  endtask

  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            output logic [1:0] resp);
    bit aw_done = 0;
    bit w_done = 0;
    int guard = 0;
    while (axil_busy) step();
    axil_busy = 1'b1;
    s_axil_awaddr = addr;
    s_axil_awvalid = 1'b1;
    s_axil_wdata = data;
    s_axil_wstrb = 4'hF;
    s_axil_wvalid = 1'b1;
    s_axil_bready = 1'b1;
    while (!(aw_done && w_done)) begin
      #1;
      if (s_axil_awvalid && s_axil_awready) aw_done = 1;
      if (s_axil_wvalid && s_axil_wready) w_done = 1;
      @(posedge clk);
      write_handshake_cycle = cycle;
      #1;
      if (aw_done) s_axil_awvalid = 1'b0;
      if (w_done) s_axil_wvalid = 1'b0;
      if (++guard > 1000) begin
        fail($sformatf("AXI4-Lite write to 0x%04h not accepted", addr));
        break;
      end
    end
    guard = 0;
    forever begin
      #1;
      if (s_axil_bvalid) begin
        resp = s_axil_bresp;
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
    s_axil_bready = 1'b0;
    axil_busy = 1'b0;
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    int guard = 0;
    while (axil_busy) step();
    axil_busy = 1'b1;
    s_axil_araddr = addr;
    s_axil_arvalid = 1'b1;
    s_axil_rready = 1'b1;
    forever begin
      #1;
      if (s_axil_arready) begin
        step();
        break;
      end
      step();
      if (++guard > 1000) begin
        fail($sformatf("AXI4-Lite read of 0x%04h not accepted", addr));
        break;
      end
    end
    s_axil_arvalid = 1'b0;
    guard = 0;
    forever begin
      #1;
      if (s_axil_rvalid) begin
        data = s_axil_rdata;
        resp = s_axil_rresp;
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
    s_axil_rready = 1'b0;
    axil_busy = 1'b0;
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    axil_write(addr, data, resp);
    if (resp != 2'b00) fail($sformatf("write 0x%08h to 0x%04h returned %0d", data, addr, resp));
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    if (resp != 2'b00) fail($sformatf("read of 0x%04h returned %0d", addr, resp));
  endtask

  // ===========================================================================
  // Host model
  // ===========================================================================

  task automatic queue_setup(input int q, input int size_log2, input int pasid);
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

  task automatic block_enable();
    reg_write(RegCtrl, 1);
  endtask

  function automatic longint slot_va(input int q, input int index);
    return ring_va[q] + 64 * longint'(index & ((1 << ring_log2[q]) - 1));
  endfunction

  // Waits until the block has released the slot of this index
  task automatic wait_slot_free(input int q, input int index);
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

  task automatic ring_doorbell(input int q, input int index);
    logic [1:0] resp;
    tb_doorbell(q, index);
    axil_write(doorbell_reg(q), index, resp);
    doorbell_cycle = write_handshake_cycle;
    if (resp != 2'b00) fail($sformatf("doorbell of queue %0d returned %0d", q, resp));
  endtask

  // Claims the next index, writes body then header, rings the doorbell
  task automatic submit(input int q, input bit [511:0] packet, input bit ring, output int index);
    index = next_index[q]++;
    wait_slot_free(q, index);
    tb_write_packet(q, ring_pasid[q], slot_va(q, index), index, packet, 1);
    if (ring) ring_doorbell(q, index + 1);
  endtask

  task automatic new_completion(input int pasid, output longint va);
    va = tb_alloc(pasid, 64);
    tb_host_fill(pasid, va, 64, 0);
    tb_host_write(pasid, va, 1, 8);
  endtask

  task automatic wait_signal(input int pasid, input longint va, output longint value);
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
  task automatic wait_quiet();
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

  task automatic write_table(input int pasid, input longint va, input table_t table_value);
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

  task automatic write_descriptor(input int pasid, input longint va, input pkt_type_e op,
                                  input int num_keys, input key_t keys[4], input table_t build,
                                  input table_t probe, input longint scratch_base,
                                  input longint scratch_size, input int join_type,
                                  input int partition_bits, input int partition_mode);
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
  task automatic load_table(input string name, input int pasid, output table_t table_value,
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
        if (tb_load_file(pasid, table_value.column[c].base, path) < 0) fail({"cannot load ", path});
        if (table_value.column[c].has_nulls) begin
          table_value.column[c].nulls = tb_alloc(pasid, table_value.rows / 8 + 64);
          path = $sformatf("%s/%s/nulls%0d.bin", case_dir, name, c);
          if (tb_load_file(pasid, table_value.column[c].nulls, path) < 0) begin
            fail({"cannot load ", path});
          end
        end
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
  function automatic int key_bytes(input table_t table_value, input key_t keys[4],
                                   input int num_keys);
    int total = 0;
    for (int k = 0; k < num_keys; k++) begin
      total += keys[k].width + int'(table_value.column[keys[k].column].has_nulls);
    end
    return total;
  endfunction

  // Scratch needed by a SORT, from the run rule of the specification
  function automatic longint sort_scratch(input longint rows, input int kb);
    int     slot = (((kb + 7) / 8 * 8 + 8) + 15) / 16 * 16;
    longint blocks = 524288 / (1024 * slot);
    longint run_records;
    longint runs;
    if (blocks > 32) blocks = 32;
    run_records = 1024 * blocks;
    runs = (rows + run_records - 1) / run_records;
    return runs <= 1 ? 0 : runs <= 32 ? rows * slot : 2 * rows * slot;
  endfunction

  // One SORT job: descriptor, regions and packet
  typedef struct {
    longint descriptor;
    longint output_base;
    longint output_size;
    longint scratch;
    longint continuation;
    longint completion;
  } job_t;

  task automatic prepare_sort(input int pasid, input table_t table_value, input key_t keys[4],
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
    write_descriptor(pasid, job.descriptor, PktSort, num_keys, keys, table_value, none, job.scratch,
                     scratch_size, 0, 0, 0);
  endtask

  function automatic bit [511:0] job_packet(input pkt_type_e kind, input bit barrier,
                                            input job_t job);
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

  // ===========================================================================
  // Tests
  // ===========================================================================

  `include "opw_tests.svh"

  // ===========================================================================
  // Watchdog and main sequence
  // ===========================================================================

  always @(posedge clk) begin
    if (timeout_cycles > 0 && cycle > timeout_cycles) begin
      $display("FAIL [%0d]: watchdog expired in %s", cycle, test_name);
      $display("RESULT %s FAIL", test_name);
      $finish;
    end
  end

  task automatic finish_test();
    int errors;
    wait_quiet();
    errors = tb_final();
    failures += errors;
    $display("completions checked: %0d, scoreboard errors: %0d", tb_completions(), errors);
    $display("RESULT %s %s", test_name, failures == 0 ? "PASS" : "FAIL");
    $finish;
  endtask

  initial begin
    int rd_latency;
    int wr_latency;
    int stall;
    axil_idle();
    axil_busy = 1'b0;
    failures = 0;
    fetch_cycle = -1;
    watch_addr = -1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "test_reset_idle";
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "build/verif/cases";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("timeout=%d", timeout_cycles)) timeout_cycles = 2_000_000;
    if (!$value$plusargs("rd_latency=%d", rd_latency)) rd_latency = 300;
    if (!$value$plusargs("wr_latency=%d", wr_latency)) wr_latency = 300;
    if (!$value$plusargs("stall=%d", stall)) stall = 5;
    tb_init(seed, rd_latency, wr_latency, stall, 0);
    $display("test %s seed %0d latency %0d/%0d stall %0d%%", test_name, seed, rd_latency,
             wr_latency, stall);
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(8);
    run_test(test_name);
    finish_test();
  end

  // ===========================================================================
  // Port rules
  // ===========================================================================

`ifndef SYNTHESIS
  // Nothing is issued or accepted while the block is in reset
  assert property (@(posedge clk) !rst_n |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid &&
                   !m_axi_rready && !m_axi_bready && !s_axil_awready && !s_axil_wready &&
                   !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !irq)
  else fail("a port is active while rst_ni is low");

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
                   $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_aruser}
  ))
  else fail("AR changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
                   $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awuser}
  ))
  else fail("AW changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
                   $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else fail("W changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else fail("AXI4-Lite B changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid &&
                   $stable(
      {s_axil_rdata, s_axil_rresp}
  ))
  else fail("AXI4-Lite R changed before its handshake");
`endif

endmodule
