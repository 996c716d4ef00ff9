// =============================================================================
// opw_tb_progress.sv : Periodic AXI traffic report of a running test
// =============================================================================

module opw_tb_progress
  import opw_pkg::*;
#(
    parameter int unsigned ChainId = 3
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input longint                  cycle_i,
    input logic                    arvalid_i,
    input logic                    arready_i,
    input logic   [AxiIdWidth-1:0] arid_i,
    input logic                    rvalid_i,
    input logic                    rready_i,
    input logic   [AxiIdWidth-1:0] rid_i,
    input logic                    rlast_i,
    input logic                    awvalid_i,
    input logic                    awready_i,
    input logic   [AxiIdWidth-1:0] awid_i,
    input logic                    wvalid_i,
    input logic                    wready_i,
    input logic                    bvalid_i,
    input logic                    bready_i,
    input logic   [AxiIdWidth-1:0] bid_i
);

  localparam int unsigned Ids = 1 << AxiIdWidth;

  longint interval;
  longint idle_limit;
  string  test_name;
  longint reads_issued;
  longint reads_done;
  longint chain_issued;
  longint chain_done;
  longint writes_issued;
  longint writes_done;
  longint write_beats;
  longint last_read_cycle;
  longint last_write_cycle;
  int     read_open        [Ids];
  int     write_open       [Ids];

  initial begin
    if (!$value$plusargs("progress=%d", interval)) interval = 0;
    if (!$value$plusargs("idle=%d", idle_limit)) idle_limit = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "test_reset_idle";
  end

  // ===========================================================================
  // Counts
  // ===========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_issued     = 0;
      reads_done       = 0;
      chain_issued     = 0;
      chain_done       = 0;
      writes_issued    = 0;
      writes_done      = 0;
      write_beats      = 0;
      last_read_cycle  = cycle_i;
      last_write_cycle = cycle_i;
      foreach (read_open[i]) read_open[i] = 0;
      foreach (write_open[i]) write_open[i] = 0;
    end else begin
      if (arvalid_i && arready_i) begin
        last_read_cycle = cycle_i;
        reads_issued++;
        read_open[arid_i]++;
        if (arid_i == AxiIdWidth'(ChainId)) chain_issued++;
      end
      if (rvalid_i && rready_i) begin
        last_read_cycle = cycle_i;
        if (rlast_i) begin
          reads_done++;
          read_open[rid_i]--;
          if (rid_i == AxiIdWidth'(ChainId)) chain_done++;
        end
      end
      if (awvalid_i && awready_i) begin
        last_write_cycle = cycle_i;
        writes_issued++;
        write_open[awid_i]++;
      end
      if (wvalid_i && wready_i) begin
        write_beats++;
        last_write_cycle = cycle_i;
      end
      if (bvalid_i && bready_i) begin
        writes_done++;
        write_open[bid_i]--;
      end
    end
  end

  // ===========================================================================
  // Report
  // ===========================================================================

  function automatic string open_ids(input int open[Ids]);
    string text = "";
    foreach (open[i]) begin
      if (open[i] != 0) text = {text, $sformatf(" %0d:%0d", i, open[i])};
    end
    return (text == "") ? " none" : text;
  endfunction

  always @(posedge clk_i) begin
    if (interval > 0 && rst_ni && cycle_i > 0 && cycle_i % interval == 0) begin
      $display("PROGRESS [%0d] reads %0d/%0d chain %0d/%0d writes %0d/%0d beats %0d", cycle_i,
               reads_done, reads_issued, chain_done, chain_issued, writes_done, writes_issued,
               write_beats);
      $display("PROGRESS [%0d] last R %0d last W %0d open AR%s open AW%s", cycle_i,
               last_read_cycle, last_write_cycle, open_ids(read_open), open_ids(write_open));

      // The log is read after a wall-clock kill, so it must not sit in a buffer
      $fflush();
    end
  end

  // ===========================================================================
  // Idle watchdog
  // ===========================================================================

  // A hang that leaves the port quiet ends here, long before the cycle
  // watchdog, because a stopped design simulates no faster than a busy one
  always @(posedge clk_i) begin
    if (idle_limit > 0 && rst_ni &&
        cycle_i - ((last_read_cycle > last_write_cycle) ? last_read_cycle : last_write_cycle)
        > idle_limit) begin
      $display("FAIL [%0d]: no AXI transfer for %0d cycles in %s (last R %0d, last W %0d)",
               cycle_i, idle_limit, test_name, last_read_cycle, last_write_cycle);
      $display("PROGRESS [%0d] reads %0d/%0d chain %0d/%0d writes %0d/%0d open AR%s open AW%s",
               cycle_i, reads_done, reads_issued, chain_done, chain_issued, writes_done,
               writes_issued, open_ids(read_open), open_ids(write_open));
      $display("RESULT %s FAIL", test_name);
      $fflush();
      $finish;
    end
  end

endmodule
