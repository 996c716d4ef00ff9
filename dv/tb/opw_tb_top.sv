// =============================================================================
// opw_tb_top.sv : Top-level testbench of opw_top
// =============================================================================

`timescale 1ns / 100ps
`include "dv/tb/opw_tb_stalls.sv"
`include "dv/tb/opw_tb_progress.sv"
`include "dv/tb/opw_tb_reset.sv"
`include "dv/tb/opw_tb_stages.sv"
`ifdef OPW_TB_COVER
`include "dv/tb/opw_tb_cover.sv"
`endif

module opw_tb_top;

  import opw_pkg::*;
  import opw_tb_pkg::*;
  import opw_tb_env_pkg::*;

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================

  localparam int unsigned HalfPeriod = 5;

  logic   clk;
  logic   rst_n;
  longint cycle;

  opw_tb_if tb_if (.clk(clk));

  assign rst_n = tb_if.rst_n;
  assign cycle = tb_if.cycle;

  initial begin
    clk = 1'b0;
    tb_if.rst_n = 1'b1;
    tb_if.cycle = 0;
    tb_if.probe_pass_cycles = 0;

    // An edge on rst_ni is needed for the asynchronous reset to take hold
    #1;
    tb_if.rst_n = 1'b0;
  end

  always #(HalfPeriod) clk = ~clk;

  always_ff @(posedge clk) tb_if.cycle <= tb_if.cycle + 1;

  // ===========================================================================
  // Design under test
  // ===========================================================================


  logic [  AxiIdWidth-1:0] m_axi_awid;
  logic [AxiAddrWidth-1:0] m_axi_awaddr;
  logic [             7:0] m_axi_awlen;
  logic [             2:0] m_axi_awsize;
  logic [             1:0] m_axi_awburst;
  logic [  PasidWidth-1:0] m_axi_awuser;
  logic                    m_axi_awvalid;
  logic                    m_axi_awready;
  logic [AxiDataWidth-1:0] m_axi_wdata;
  logic [AxiStrbWidth-1:0] m_axi_wstrb;
  logic                    m_axi_wlast;
  logic                    m_axi_wvalid;
  logic                    m_axi_wready;
  logic [  AxiIdWidth-1:0] m_axi_bid;
  logic [             1:0] m_axi_bresp;
  logic                    m_axi_bvalid;
  logic                    m_axi_bready;
  logic [  AxiIdWidth-1:0] m_axi_arid;
  logic [AxiAddrWidth-1:0] m_axi_araddr;
  logic [             7:0] m_axi_arlen;
  logic [             2:0] m_axi_arsize;
  logic [             1:0] m_axi_arburst;
  logic [  PasidWidth-1:0] m_axi_aruser;
  logic                    m_axi_arvalid;
  logic                    m_axi_arready;
  logic [  AxiIdWidth-1:0] m_axi_rid;
  logic [AxiDataWidth-1:0] m_axi_rdata;
  logic [             1:0] m_axi_rresp;
  logic                    m_axi_rlast;
  logic                    m_axi_rvalid;
  logic                    m_axi_rready;

  opw_top #(
      .Cfg(OpwDefaultCfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .s_axil_awaddr (tb_if.s_axil_awaddr),
      .s_axil_awvalid(tb_if.s_axil_awvalid),
      .s_axil_awready(tb_if.s_axil_awready),
      .s_axil_wdata  (tb_if.s_axil_wdata),
      .s_axil_wstrb  (tb_if.s_axil_wstrb),
      .s_axil_wvalid (tb_if.s_axil_wvalid),
      .s_axil_wready (tb_if.s_axil_wready),
      .s_axil_bresp  (tb_if.s_axil_bresp),
      .s_axil_bvalid (tb_if.s_axil_bvalid),
      .s_axil_bready (tb_if.s_axil_bready),
      .s_axil_araddr (tb_if.s_axil_araddr),
      .s_axil_arvalid(tb_if.s_axil_arvalid),
      .s_axil_arready(tb_if.s_axil_arready),
      .s_axil_rdata  (tb_if.s_axil_rdata),
      .s_axil_rresp  (tb_if.s_axil_rresp),
      .s_axil_rvalid (tb_if.s_axil_rvalid),
      .s_axil_rready (tb_if.s_axil_rready),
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
      .irq_o         (tb_if.irq)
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


  opw_tb_progress u_progress (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .arvalid_i(m_axi_arvalid),
      .arready_i(m_axi_arready),
      .arid_i   (m_axi_arid),
      .rvalid_i (m_axi_rvalid),
      .rready_i (m_axi_rready),
      .rid_i    (m_axi_rid),
      .rlast_i  (m_axi_rlast),
      .awvalid_i(m_axi_awvalid),
      .awready_i(m_axi_awready),
      .awid_i   (m_axi_awid),
      .wvalid_i (m_axi_wvalid),
      .wready_i (m_axi_wready),
      .bvalid_i (m_axi_bvalid),
      .bready_i (m_axi_bready),
      .bid_i    (m_axi_bid)
  );

`ifdef OPW_TB_COVER
  opw_tb_cover u_cover (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .ecc_single_reads_i(tb_if.ecc_single_reads),
      .ecc_double_reads_i(tb_if.ecc_double_reads)
  );
`endif

  // ===========================================================================
  // Reset release
  // ===========================================================================

  // Every unit pipeline must leave reset in the same cycle, two synchronizer
  // stages and the pipeline stages after rst_ni rises
  bind opw_rst_pipe opw_tb_reset #(
      .Stages(2 + opw_pkg::RstPipeStages)
  ) u_release_check (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_no)
  );

  // ===========================================================================
  // Engine state report
  // ===========================================================================

  // Printed with each progress line, so that a quiet port can be traced to the
  // unit that waits
  longint state_interval;

  initial if (!$value$plusargs("progress=%d", state_interval)) state_interval = 0;

  always @(posedge clk) begin
    if (state_interval > 0 && rst_n && cycle > 0 && cycle % state_interval == 0) begin
      string jobs;
      jobs = "";
      for (int j = 0; j < OpwDefaultCfg.NumJobs; j++) begin
        if (u_dut.u_sched.u_table.phase_q[j] != opw_sched_pkg::PhFree) begin
          jobs = {jobs, $sformatf(" %0d:%s/%s", j, u_dut.u_sched.u_table.phase_q[j].name(),
                                  u_dut.u_sched.u_table.pass_q[j].name())};
        end
      end
      $display("STATE [%0d] jobs%s", cycle, jobs);
      $display("STATE [%0d] segments %h front %0d/%0d hjoin %0d/%0d pass %s", cycle,
               u_dut.u_sched.u_res.seg_used_q, u_dut.u_sched.u_res.front_busy_q,
               u_dut.u_sched.u_res.front_owner_q, u_dut.u_sched.u_res.hjoin_busy_q,
               u_dut.u_sched.u_res.hjoin_owner_q, u_dut.u_hjoin.pass_q.name());
      $display("STATE [%0d] build %s in %0d/%0d writes %0d chain %0d/%0d owed %0d overflow %0d/%0d memory %0d/%0d",
               cycle, u_dut.u_hjoin.u_build.u_write.phase_q.name(),
               u_dut.u_hjoin.u_build.in_valid_i, u_dut.u_hjoin.u_build.in_ready_o,
               u_dut.u_hjoin.u_build.write_count, u_dut.u_hjoin.u_build.chain_wr_req_valid_o,
               u_dut.u_hjoin.u_build.chain_wr_req_ready_i, u_dut.u_hjoin.u_build.u_write.owed_q,
               u_dut.u_hjoin.u_build.u_slot.overflow_used_q, u_dut.u_hjoin.u_build.layout_i.overflow_lines,
               u_dut.u_hjoin.u_build.u_slot.memory_used_q, u_dut.u_hjoin.u_build.layout_i.memory_lines);
    end
  end

  // ===========================================================================
  // Scratchpad fault injection
  // ===========================================================================

  // Each bank holds one single-port RAM per 32-bit word of a line, each entry
  // a SECDED codeword. A flip is placed on a word just written, in the
  // following half cycle, and at most one word of a bank line is flipped at a
  // time, so a read of the line meets exactly one bad codeword.
  localparam int unsigned SpmRamDepth = OpwDefaultCfg.SpmBankLines;
  localparam int unsigned SpmCodeWidth = 32 + SpmEccWidth;

  int                      flip_word[SpmBanks][SpmRamDepth];
  logic [SpmCodeWidth-1:0] flip_mask[SpmBanks][SpmRamDepth];

  initial begin
    foreach (flip_word[b, line]) flip_word[b][line] = -1;
    tb_if.ecc_flips_left   = 0;
    tb_if.ecc_flip_bits    = 1;
    tb_if.ecc_flip_every   = 1;
    tb_if.ecc_word_writes  = 0;
    tb_if.ecc_flips_placed = 0;
    tb_if.ecc_single_reads = 0;
    tb_if.ecc_double_reads = 0;
    tb_if.ecc_fail_queue   = -1;
    tb_if.ecc_fail_index   = 0;
  end

  function automatic logic [SpmCodeWidth-1:0] flip_pattern(input int bits);
    int first = $urandom_range(0, SpmCodeWidth - 1);
    int second = (first + $urandom_range(1, SpmCodeWidth - 1)) % SpmCodeWidth;
    logic [SpmCodeWidth-1:0] mask = '0;
    mask[first] = 1'b1;
    if (bits > 1) mask[second] = 1'b1;
    return mask;
  endfunction

  for (genvar b = 0; b < SpmBanks; b++) begin : g_fault_bank
    for (genvar w = 0; w < SpmWords; w++) begin : g_fault_word
      logic                               req;
      logic                               we;
      logic [$clog2(SpmRamDepth)-1:0]     addr;
      bit                                 pending;
      int                                 pending_line;

      assign req  = u_dut.u_spm.g_bank[b].u_bank.g_word[w].u_ram.req_i;
      assign we   = u_dut.u_spm.g_bank[b].u_bank.g_word[w].u_ram.we_i;
      assign addr = u_dut.u_spm.g_bank[b].u_bank.g_word[w].u_ram.addr_i;

      initial pending = 0;

      // Writes clear or place a flip, reads of a flipped word are counted
      always @(posedge clk) begin
        if (rst_n && req && we) begin
          tb_if.ecc_word_writes++;
          if (flip_word[b][addr] == w) flip_word[b][addr] = -1;
          if (tb_if.ecc_flips_left > 0 && flip_word[b][addr] < 0 &&
              tb_if.ecc_word_writes % tb_if.ecc_flip_every == 0) begin
            flip_word[b][addr] = w;
            flip_mask[b][addr] = flip_pattern(tb_if.ecc_flip_bits);
            tb_if.ecc_flips_left--;
            tb_if.ecc_flips_placed++;
            pending      = 1;
            pending_line = int'(addr);
          end
        end else if (rst_n && req && flip_word[b][addr] == w) begin
          if ($countones(flip_mask[b][addr]) == 1) begin
            tb_if.ecc_single_reads++;
          end else begin
            tb_if.ecc_double_reads++;
            if (tb_if.ecc_fail_queue >= 0) begin
              void'(tb_fail_job(tb_if.ecc_fail_queue, tb_if.ecc_fail_index, CodeEccError));
              tb_if.ecc_fail_queue = -1;
            end
          end
        end
      end

      always @(negedge clk) begin
        if (pending) begin
          u_dut.u_spm.g_bank[b].u_bank.g_word[w].u_ram.g_model.mem_q[pending_line] ^=
              flip_mask[b][pending_line];
          pending = 0;
        end
      end
    end
  end

  // ===========================================================================
  // Dispatch probe, watchdog and test
  // ===========================================================================

  // Cycles in which the hash-join engine runs a probe pass
  always_ff @(posedge clk) begin
    if (u_dut.u_hjoin.u_probe.running_q) tb_if.probe_pass_cycles <= tb_if.probe_pass_cycles + 1;
  end

  always_ff @(posedge clk) begin
    if (rst_n && m_axi_arvalid && m_axi_arid == '0 && tb_if.fetch_cycle < 0 &&
        longint'(m_axi_araddr) == tb_if.watch_addr) begin
      tb_if.fetch_cycle <= cycle;
    end
  end

  longint watchdog_cycles;
  string  watchdog_test;

  initial begin
    if (!$value$plusargs("timeout=%d", watchdog_cycles)) watchdog_cycles = 2_000_000;
    if (!$value$plusargs("test=%s", watchdog_test)) watchdog_test = "test_reset_idle";
  end

  always @(posedge clk) begin
    if (watchdog_cycles > 0 && cycle > watchdog_cycles + 100_000) begin
      $display("FAIL [%0d]: watchdog expired in %s", cycle, watchdog_test);
      $display("RESULT %s FAIL", watchdog_test);
      $fflush();
      $finish;
    end
  end

  opw_env env;
  int     port_errors;

  initial begin
    port_errors = 0;
    env = new(tb_if);
    env.main();
  end

  // ===========================================================================
  // Port rules
  // ===========================================================================

  function automatic void port_error(input string message);
    $display("FAIL [%0d]: %s", cycle, message);
    env.failures++;
  endfunction

`ifndef SYNTHESIS
  // Nothing is issued or accepted while the block is in reset. The first two
  // edges are skipped because a randomly initialized synchronizer may already
  // read as asserted at time 0 and then gives the flops no reset edge.

  assert property (@(posedge clk) !rst_n && cycle >= 2 |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid &&
                   !m_axi_rready && !m_axi_bready && !tb_if.s_axil_awready && !tb_if.s_axil_wready &&
                   !tb_if.s_axil_arready && !tb_if.s_axil_bvalid && !tb_if.s_axil_rvalid && !tb_if.irq)
  else
    port_error($sformatf(
               "a port is active while rst_ni is low: ar %b aw %b w %b r %b b %b lite %b%b%b%b%b irq %b",
               m_axi_arvalid,
               m_axi_awvalid,
               m_axi_wvalid,
               m_axi_rready,
               m_axi_bready,
               tb_if.s_axil_awready,
               tb_if.s_axil_wready,
               tb_if.s_axil_arready,
               tb_if.s_axil_bvalid,
               tb_if.s_axil_rvalid,
               tb_if.irq
               ));

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
                   $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_aruser}
  ))
  else port_error("AR changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
                   $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awuser}
  ))
  else port_error("AW changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
                   $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else port_error("W changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
                   tb_if.s_axil_bvalid && !tb_if.s_axil_bready |=> tb_if.s_axil_bvalid && $stable(
      tb_if.s_axil_bresp
  ))
  else port_error("AXI4-Lite B changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
                   tb_if.s_axil_rvalid && !tb_if.s_axil_rready |=> tb_if.s_axil_rvalid &&
                   $stable(
      {tb_if.s_axil_rdata, tb_if.s_axil_rresp}
  ))
  else port_error("AXI4-Lite R changed before its handshake");
`endif

endmodule
