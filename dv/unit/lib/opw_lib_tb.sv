// =============================================================================
// opw_lib_tb.sv : Self-checking testbench of the common library
// =============================================================================

module opw_lib_tb;

  import opw_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned ResetAt = 9000;

  typedef struct packed {
    logic [31:0] tag;
    logic [95:0] payload;
  } wide_t;

  logic clk;
  logic rst_n;
  logic rst_sync_n;
  logic run;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Units under test
  // ===========================================================================

  int fifo_errors   [6];
  int fifo_transfers[6];
  int fifo_phases   [6];
  int arb_errors;
  int arb_transfers;
  int secded_errors;
  int secded_checks;
  bit secded_done;
  int ram_errors    [4];
  int ram_reads     [4];
  int ram_collisions[2];

  lib_fifo_check #(
      .T    (logic [7:0]),
      .Depth(1),
      .Name ("fifo depth 1")
  ) u_fifo_depth1 (
      .clk_i             (clk),
      .rst_ni            (rst_sync_n),
      .run_i             (run),
      .errors_o          (fifo_errors[0]),
      .transfers_o       (fifo_transfers[0]),
      .full_rate_phases_o(fifo_phases[0])
  );

  lib_fifo_check #(
      .T    (logic [7:0]),
      .Depth(2),
      .Name ("fifo depth 2")
  ) u_fifo_depth2 (
      .clk_i             (clk),
      .rst_ni            (rst_sync_n),
      .run_i             (run),
      .errors_o          (fifo_errors[1]),
      .transfers_o       (fifo_transfers[1]),
      .full_rate_phases_o(fifo_phases[1])
  );

  lib_fifo_check #(
      .T    (doorbell_t),
      .Depth(5),
      .Name ("fifo depth 5")
  ) u_fifo_depth5 (
      .clk_i             (clk),
      .rst_ni            (rst_sync_n),
      .run_i             (run),
      .errors_o          (fifo_errors[2]),
      .transfers_o       (fifo_transfers[2]),
      .full_rate_phases_o(fifo_phases[2])
  );

  lib_fifo_check #(
      .T    (logic [63:0]),
      .Depth(64),
      .Name ("fifo depth 64 flops")
  ) u_fifo_depth64 (
      .clk_i             (clk),
      .rst_ni            (rst_sync_n),
      .run_i             (run),
      .errors_o          (fifo_errors[3]),
      .transfers_o       (fifo_transfers[3]),
      .full_rate_phases_o(fifo_phases[3])
  );

  lib_fifo_check #(
      .T    (wide_t),
      .Depth(40),
      .Name ("fifo depth 40 ram")
  ) u_fifo_ram40 (
      .clk_i             (clk),
      .rst_ni            (rst_sync_n),
      .run_i             (run),
      .errors_o          (fifo_errors[4]),
      .transfers_o       (fifo_transfers[4]),
      .full_rate_phases_o(fifo_phases[4])
  );

  lib_fifo_check #(
      .T    (logic [511:0]),
      .Depth(16),
      .Name ("fifo depth 16 ram")
  ) u_fifo_ram16 (
      .clk_i             (clk),
      .rst_ni            (rst_sync_n),
      .run_i             (run),
      .errors_o          (fifo_errors[5]),
      .transfers_o       (fifo_transfers[5]),
      .full_rate_phases_o(fifo_phases[5])
  );

  lib_arb_check #(
      .N(5)
  ) u_arb (
      .clk_i      (clk),
      .rst_ni     (rst_sync_n),
      .run_i      (run),
      .errors_o   (arb_errors),
      .transfers_o(arb_transfers)
  );

  lib_secded_check u_secded (
      .errors_o(secded_errors),
      .checks_o(secded_checks),
      .done_o  (secded_done)
  );

  lib_ram_sp_check #(
      .Depth(2048),
      .Width(39)
  ) u_ram_sp_bank (
      .clk_i   (clk),
      .run_i   (run),
      .errors_o(ram_errors[0]),
      .reads_o (ram_reads[0])
  );

  lib_ram_sp_check #(
      .Depth(300),
      .Width(100)
  ) u_ram_sp_odd (
      .clk_i   (clk),
      .run_i   (run),
      .errors_o(ram_errors[1]),
      .reads_o (ram_reads[1])
  );

  lib_ram_1r1w_check #(
      .Depth(1024),
      .Width(512)
  ) u_ram_1r1w_rob (
      .clk_i       (clk),
      .run_i       (run),
      .errors_o    (ram_errors[2]),
      .reads_o     (ram_reads[2]),
      .collisions_o(ram_collisions[0])
  );

  lib_ram_1r1w_check #(
      .Depth(200),
      .Width(50)
  ) u_ram_1r1w_odd (
      .clk_i       (clk),
      .run_i       (run),
      .errors_o    (ram_errors[3]),
      .reads_o     (ram_reads[3]),
      .collisions_o(ram_collisions[1])
  );

  opw_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  // ===========================================================================
  // Reset synchronizer
  // ===========================================================================

  int rst_errors;
  int edges_since_release;

  initial begin
    rst_errors = 0;
    edges_since_release = -1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_since_release <= -1;
    end else begin
      edges_since_release <= (edges_since_release < 0) ? 1 : edges_since_release + 1;
    end
  end

  // Output must be low in reset and for exactly two edges after release
  always @(negedge clk) begin
    if (rst_sync_n !== (rst_n && edges_since_release >= 2)) begin
      rst_errors++;
      $display("rst_sync: output %b, %0d edges after release", rst_sync_n, edges_since_release);
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int total_errors;

  initial begin
    rst_n = 1'b0;
    run   = 1'b0;
    repeat (3) @(posedge clk);
    #3 rst_n = 1'b1;
    repeat (4) @(posedge clk);
    run = 1'b1;

    // Reset in mid-traffic, asserted between clock edges
    repeat (ResetAt) @(posedge clk);
    #2 rst_n = 1'b0;
    #1;
    if (rst_sync_n !== 1'b0) begin
      rst_errors++;
      $display("rst_sync: assert did not reach the output at once");
    end
    repeat (5) @(posedge clk);
    #4 rst_n = 1'b1;

    repeat (Cycles - ResetAt) @(posedge clk);
    run = 1'b0;
    wait (secded_done);
    repeat (2) @(posedge clk);

    total_errors = arb_errors + secded_errors + rst_errors;
    foreach (fifo_errors[i]) begin
      total_errors += fifo_errors[i];
      $display("fifo %0d: %0d transfers, %0d full-rate phases, %0d errors", i, fifo_transfers[i],
               fifo_phases[i], fifo_errors[i]);
      if (fifo_transfers[i] < 1000 || fifo_phases[i] < 5) begin
        total_errors++;
        $display("fifo %0d: too few transfers", i);
      end
    end
    foreach (ram_errors[i]) begin
      total_errors += ram_errors[i];
      $display("ram %0d: %0d reads checked, %0d errors", i, ram_reads[i], ram_errors[i]);
      if (ram_reads[i] < 1000) begin
        total_errors++;
        $display("ram %0d: too few reads checked", i);
      end
    end
    foreach (ram_collisions[i]) begin
      if (ram_collisions[i] == 0) begin
        total_errors++;
        $display("ram_1r1w %0d: no read of the address being written", i);
      end
    end
    $display("arbiter: %0d transfers, %0d errors", arb_transfers, arb_errors);
    $display("secded: %0d decodes, %0d errors", secded_checks, secded_errors);
    $display("rst_sync: %0d errors", rst_errors);

    if (total_errors == 0 && arb_transfers > 1000) begin
      $display("PASS opw_lib_tb");
    end else begin
      $display("FAIL opw_lib_tb: %0d errors", total_errors);
    end
    $finish;
  end

endmodule
