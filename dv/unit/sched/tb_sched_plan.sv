// =============================================================================
// tb_sched_plan.sv : Pass plans at the full and layout scratchpad sizes
// =============================================================================

module tb_sched_plan;
  import opw_pkg::*;
  import opw_sched_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int                errors = 0;
  int                checks = 0;

  // ===========================================================================
  // One plan unit a configuration
  // ===========================================================================

  logic              start;
  pkt_type_e         kind;
  desc_job_t         job;
  desc_table_t       build_table;
  desc_table_t       probe_table;
  desc_cols_t  [1:0] cols;
  plan_t             plan        [2];
  logic              done        [2];

  opw_sched_plan #(
      .Cfg(OpwDefaultCfg)
  ) u_full (
      .clk_i        (clk),
      .rst_sync_ni  (rst_n),
      .start_i      (start),
      .recount_i    (1'b0),
      .rows_i       (build_table.row_count),
      .kind_i       (kind),
      .resume_i     (1'b0),
      .cont_pass_i  ('0),
      .cont_level_i ('0),
      .job_i        (job),
      .table_i      (build_table),
      .cols_i       (cols),
      .probe_table_i(probe_table),
      .probe_cols_i (cols),
      .plan_o       (plan[0]),
      .done_o       (done[0])
  );

  opw_sched_plan #(
      .Cfg(OpwLayoutCfg)
  ) u_layout (
      .clk_i        (clk),
      .rst_sync_ni  (rst_n),
      .start_i      (start),
      .recount_i    (1'b0),
      .rows_i       (build_table.row_count),
      .kind_i       (kind),
      .resume_i     (1'b0),
      .cont_pass_i  ('0),
      .cont_level_i ('0),
      .job_i        (job),
      .table_i      (build_table),
      .cols_i       (cols),
      .probe_table_i(probe_table),
      .probe_cols_i (cols),
      .plan_o       (plan[1]),
      .done_o       (done[1])
  );

  task automatic check(logic condition, string what);
    checks++;
    if (!condition) begin
      $display("ERROR: %s", what);
      errors++;
    end
  endtask

  // One string key of the given width on column 0, both tables alike
  task automatic run_plan(pkt_type_e op, int width, longint rows, longint probe_rows,
                          longint scratch);
    job                         = '0;
    build_table                 = '0;
    cols                        = '0;
    job.op                      = op;
    job.num_keys                = 8'd1;
    job.scratch_size            = scratch;
    job.key[0].kind             = KeyString;
    job.key[0].width            = 8'(width);
    build_table.row_count       = rows;
    build_table.num_columns     = 8'd1;
    build_table.shape[0].width  = 8'(width);
    build_table.shape[0].stride = 16'(width);
    probe_table                 = build_table;
    probe_table.row_count       = probe_rows;
    kind                        = op;
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    while (!done[0] || !done[1]) @(posedge clk);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  int slot_units[5] = '{1, 2, 3, 4, 5};
  int key_width[5] = '{8, 24, 40, 56, 64};
  int full_blocks[5] = '{32, 16, 10, 8, 6};
  int layout_blocks[5] = '{4, 2, 1, 1, 0};

  initial begin
    start = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // SORT of 100,000 rows with a scratch region large enough for any plan
    for (int i = 0; i < 5; i++) begin
      longint runs;
      run_plan(PktSort, key_width[i], 100000, 0, 64'h1000_0000);
      check(plan[0].shape.slot_bytes == 8'(16 * slot_units[i]), $sformatf(
            "slot of a %0d-byte key", key_width[i]));
      check(plan[0].status == StatusOk && plan[0].blocks == 6'(full_blocks[i]), $sformatf(
            "full size, %0d-byte key: %0d blocks a run", key_width[i], plan[0].blocks));
      runs = (100000 + 1024 * full_blocks[i] - 1) / (1024 * full_blocks[i]);
      check(plan[0].runs == runs, $sformatf("full size runs %0d, expected %0d", plan[0].runs, runs
            ));
      if (layout_blocks[i] == 0) begin
        check(plan[1].status == StatusScratchOverflow,
              "an 80-byte slot cannot generate runs in 256 KiB");
      end else begin
        check(plan[1].status == StatusOk && plan[1].blocks == 6'(layout_blocks[i]), $sformatf(
              "layout, %0d-byte key: status %0d and %0d blocks a run",
              key_width[i],
              plan[1].status,
              plan[1].blocks
              ));
        runs = (100000 + 1024 * layout_blocks[i] - 1) / (1024 * layout_blocks[i]);
        check(plan[1].runs == runs, $sformatf("layout runs %0d, expected %0d", plan[1].runs, runs));
      end
    end

    // Run-generation spans: 17 or 18 segments of 32, 3 or 4 of 4
    check(rungen_area_segments(32, 1'b0) == 17 && rungen_area_segments(32, 1'b1) == 18,
          "full-size spans");
    check(rungen_area_segments(4, 1'b0) == 3 && rungen_area_segments(4, 1'b1) == 4, "layout spans");

    // JOIN limit C: 65,536 and 8,192 build tuples of an 8-byte key
    run_plan(PktJoin, 8, 65536, 1000, 65536 * 16);
    check(plan[0].status == StatusOk && !plan[0].split && plan[0].capacity == 65536,
          "65,536 build tuples fit on chip at full size");
    check(plan[1].split && plan[1].capacity == 8192, "but not in 256 KiB");
    run_plan(PktJoin, 8, 65537, 1000, 2 * (65537 + 1000) * 16 + 65537 * 24);
    check(plan[0].status == StatusOk && plan[0].split, "one more is partitioned");
    run_plan(PktJoin, 8, 65537, 1000, 2 * (65537 + 1000) * 16 + 65537 * 24 - 1);
    check(plan[0].status == StatusScratchOverflow,
          "partitioned join needs 2 (Nb + Np) S + Nb max(S, 24)");
    run_plan(PktJoin, 64, 13108, 2, (3 * 13108 + 2 * 2) * 80);
    check(plan[0].split && plan[0].capacity == 13107, "C of an 80-byte slot is 13,107");

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("PASS tb_sched_plan");
    else $display("FAIL tb_sched_plan");
    $display("%0d passed, %0d failed", errors == 0, errors != 0);
    if (errors != 0) $fatal(1, "tb_sched_plan failed");
    $finish;
  end

  initial begin
    #200000;
    $display("ERROR: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
