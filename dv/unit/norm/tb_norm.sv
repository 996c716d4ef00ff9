// =============================================================================
// tb_norm.sv : Key normalizer unit testbench with a reference encoder
// =============================================================================

module tb_norm;
  import opw_pkg::*;

  localparam int unsigned Watchdog = 2000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  norm_cmd_t    cmd;
  logic         cmd_valid;
  logic         cmd_ready;
  engine_done_t done;
  logic         done_valid;
  col_beat_t    col;
  logic         col_valid;
  logic         col_ready;
  slot_beat_t   rec;
  logic         rec_valid;
  logic         rec_ready;
  job_mask_t    job_kill;

  opw_norm #(
      .Cfg(OpwDefaultCfg)
  ) dut (
      .clk_i          (clk),
      .rst_sync_ni    (rst_n),
      .cmd_i          (cmd),
      .cmd_valid_i    (cmd_valid),
      .cmd_ready_o    (cmd_ready),
      .done_o         (done),
      .done_valid_o   (done_valid),
      .col_i          (col),
      .col_valid_i    (col_valid),
      .col_ready_o    (col_ready),
      .rec_o          (rec),
      .rec_valid_o    (rec_valid),
      .rec_ready_i    (rec_ready),
      .job_kill_next_i(job_kill)
  );

  longint cycle = 0;
  always_ff @(posedge clk) cycle <= cycle + 1;

  int errors = 0;
  int tests_passed = 0;
  int tests_failed = 0;

  // ===========================================================================
  // Test description
  // ===========================================================================

  typedef struct {
    int        num_keys;
    key_type_e kind[4];
    int        width[4];
    bit        nullable[4];
    bit        descending[4];
    bit        nulls_last[4];
    int        rows;
    bit        gather;
    longint    row_start;
    int        in_gap;         // percent of cycles without a column beat
    int        out_stall;      // percent of cycles with rec_ready low
  } pass_t;

  // Column data of the pass: value bytes as stored, null flags, row IDs
  byte unsigned values [4] [$] [$];
  bit           nulls  [4] [$];
  longint       row_ids[$];

  function automatic int key_bytes(pass_t p);
    int total = 0;
    for (int k = 0; k < p.num_keys; k++) total += p.width[k] + int'(p.nullable[k]);
    return total;
  endfunction

  function automatic int slot_bytes(pass_t p);
    return ((key_bytes(p) + 7) / 8 * 8 + 8 + 15) / 16 * 16;
  endfunction

  // ===========================================================================
  // Reference encoder, one byte at a time
  // ===========================================================================

  function automatic void reference_record(pass_t p, int row, output byte unsigned record[$]);
    record = {};
    for (int k = 0; k < p.num_keys; k++) begin
      byte unsigned column  [$];
      bit           is_null;
      is_null = nulls[k][row];
      column  = {};
      if (p.nullable[k]) begin
        if (p.nulls_last[k]) record.push_back(is_null ? 8'h01 : 8'h00);
        else record.push_back(is_null ? 8'h00 : 8'h01);
      end
      if (p.kind[k] == KeyString) begin
        for (int b = 0; b < p.width[k]; b++) column.push_back(values[k][row][b]);
      end else begin
        longint unsigned bits;
        bits = 0;
        for (int b = p.width[k] - 1; b >= 0; b--) bits = (bits << 8) | values[k][row][b];
        case (p.kind[k])
          KeySint: bits ^= 64'd1 << (8 * p.width[k] - 1);
          KeyFloat32: begin
            if (bits == 64'h8000_0000) bits = 0;
            if (bits[30:23] == 8'hFF && bits[22:0] != 0) bits = 64'h7FC0_0000;
            if (bits[31]) bits = ~bits & 64'hFFFF_FFFF;
            else bits ^= 64'h8000_0000;
          end
          KeyFloat64: begin
            if (bits == 64'h8000_0000_0000_0000) bits = 0;
            if (bits[62:52] == 11'h7FF && bits[51:0] != 0) bits = 64'h7FF8_0000_0000_0000;
            if (bits[63]) bits = ~bits;
            else bits ^= 64'h8000_0000_0000_0000;
          end
          default: ;
        endcase
        for (int b = p.width[k] - 1; b >= 0; b--) column.push_back(8'(bits >> (8 * b)));
      end
      foreach (column[b]) begin
        byte unsigned value_byte;
        value_byte = p.descending[k] ? ~column[b] : column[b];
        record.push_back(is_null ? 8'h00 : value_byte);
      end
    end
    while (record.size() < slot_bytes(p) - 8) record.push_back(8'h00);
    for (int b = 0; b < 8; b++) record.push_back(8'(row_ids[row] >> (8 * b)));
  endfunction

  // ===========================================================================
  // Column data
  // ===========================================================================

  function automatic byte unsigned random_byte();
    return 8'($urandom);
  endfunction

  // Floats lean towards the values that need canonical forms
  function automatic void fill_value(key_type_e kind, int width, output byte unsigned bytes[$]);
    longint unsigned bits;
    int              pick;
    bytes = {};
    pick  = $urandom % 10;
    bits  = {$urandom, $urandom};
    if (kind == KeyFloat32) begin
      case (pick)
        0: bits = 64'h8000_0000;
        1: bits = 64'h0000_0000;
        2: bits = 64'h7F80_0000 | 64'($urandom % 8 + 1);
        3: bits = 64'hFF80_0000 | 64'($urandom % 8 + 1);
        4: bits = 64'h7F80_0000;
        5: bits = 64'hFF80_0000;
        default: ;
      endcase
    end else if (kind == KeyFloat64) begin
      case (pick)
        0: bits = 64'h8000_0000_0000_0000;
        1: bits = 64'h0;
        2: bits = 64'h7FF0_0000_0000_0000 | 64'($urandom % 8 + 1);
        3: bits = 64'hFFF0_0000_0000_0000 | 64'($urandom % 8 + 1);
        4: bits = 64'hFFF0_0000_0000_0000;
        default: ;
      endcase
    end else if (pick < 3) begin
      bits = 64'(pick);  // repeated small values
    end
    for (int b = 0; b < width; b++) begin
      bytes.push_back((kind == KeyString || b >= 8) ? random_byte() : 8'(bits >> (8 * b)));
    end
  endfunction

  function automatic void make_data(pass_t p);
    for (int k = 0; k < 4; k++) begin
      values[k].delete();
      nulls[k].delete();
    end
    row_ids.delete();
    for (int r = 0; r < p.rows; r++) begin
      for (int k = 0; k < p.num_keys; k++) begin
        byte unsigned bytes[$];
        fill_value(p.kind[k], p.width[k], bytes);
        values[k].push_back(bytes);
        nulls[k].push_back(p.nullable[k] && ($urandom % 5 == 0));
      end
      row_ids.push_back(p.gather ? longint'({$urandom, $urandom}) : p.row_start + r);
    end
  endfunction

  // Beats as the scan delivers them: per tile of 64 rows the row IDs of a
  // gather first, then every column in turn, value i of a beat at i*width
  col_beat_t beats[$];

  function automatic void make_beats(pass_t p);
    beats.delete();
    if (p.rows == 0) begin
      col_beat_t beat;
      beat           = '0;
      beat.job       = 4'd3;
      beat.row       = p.row_start;
      beat.tile_last = 1'b1;
      beat.scan_last = 1'b1;
      beats.push_back(beat);
      return;
    end
    for (int tile = 0; tile < p.rows; tile += 64) begin
      int tile_rows;
      tile_rows = (p.rows - tile < 64) ? p.rows - tile : 64;
      for (int column = -1; column < p.num_keys; column++) begin
        int width;
        int per_beat;
        if (column < 0 && !p.gather) continue;
        width    = (column < 0) ? 8 : p.width[column];
        per_beat = 64 / width;
        for (int first = 0; first < tile_rows; first += per_beat) begin
          col_beat_t beat;
          int        count;
          count       = (tile_rows - first < per_beat) ? tile_rows - first : per_beat;
          beat        = '0;
          beat.job    = 4'd3;
          beat.column = (column < 0) ? 4'd8 : 4'(column);
          beat.count  = 7'(count);
          beat.row    = p.row_start + tile + first;
          for (int i = 0; i < count; i++) begin
            int row;
            row = tile + first + i;
            if (column < 0) begin
              beat.data[64*i+:64] = row_ids[row];
            end else begin
              for (int b = 0; b < width; b++) beat.data[8*(i*width+b)+:8] = values[column][row][b];
              beat.nulls[i] = nulls[column][row];
            end
          end
          beat.tile_last = (first + count == tile_rows);
          beat.scan_last = beat.tile_last && (column == p.num_keys - 1) &&
              (tile + tile_rows == p.rows);
          beats.push_back(beat);
        end
      end
    end
  endfunction

  // ===========================================================================
  // Drivers and monitor
  // ===========================================================================

  byte unsigned lanes_seen        [$];
  int           eop_count;
  int           beats_out;
  longint       first_out;
  longint       last_out;
  int           out_stall = 0;
  int           in_gap = 0;
  logic         stop_input = 1'b0;

  always_ff @(posedge clk) begin
    rec_ready <= rst_n && ($urandom % 100 >= out_stall);
    if (rec_valid && rec_ready) begin
      for (int l = 0; l < int'(rec.lanes); l++) begin
        for (int b = 0; b < 16; b++) lanes_seen.push_back(rec.data[8*(16*l+b)+:8]);
      end
      if (rec.lanes != 3'd4 && !rec.eop) begin
        $display("ERROR: partial beat without eop");
        errors++;
      end
      if (rec.eop) eop_count <= eop_count + 1;
      if (beats_out == 0) first_out <= cycle;
      last_out  <= cycle;
      beats_out <= beats_out + 1;
    end
  end

  task automatic drive_beats();
    int index;
    index = 0;
    while (index < beats.size() && !stop_input) begin
      col_valid <= ($urandom % 100 >= in_gap);
      col       <= beats[index];
      @(negedge clk);
      if (col_valid && col_ready) index++;
      @(posedge clk);
    end
    col_valid <= 1'b0;
  endtask

  task automatic send_cmd(pass_t p);
    cmd           <= '0;
    cmd.job       <= 4'd3;
    cmd.num_keys  <= 3'(p.num_keys);
    cmd.row_count <= p.rows;
    cmd.shape     <= '{key_bytes: 8'(key_bytes(p)), slot_bytes: 8'(slot_bytes(p))};
    for (int k = 0; k < 4; k++) begin
      cmd.key[k] <= '{
          column: 8'(k),
          kind: p.kind[k],
          width: 8'(p.width[k]),
          nullable: p.nullable[k],
          descending: p.descending[k],
          nulls_last: p.nulls_last[k]
      };
    end
    cmd_valid <= 1'b1;
    @(negedge clk);
    while (!cmd_ready) @(negedge clk);
    @(posedge clk);
    cmd_valid <= 1'b0;
  endtask

  // ===========================================================================
  // One pass against the reference
  // ===========================================================================

  task automatic run_pass(string name, pass_t p, real min_rate = 0.0);
    int  start_errors;
    int  slot;
    int  guard;
    int  dones;
    real rate;
    start_errors = errors;
    slot         = slot_bytes(p);
    make_data(p);
    make_beats(p);
    lanes_seen.delete();
    eop_count = 0;
    beats_out = 0;
    out_stall = p.out_stall;
    in_gap    = p.in_gap;
    dones     = 0;

    send_cmd(p);
    fork
      drive_beats();
      begin
        guard = 0;
        while (dones == 0 && guard < 200000) begin
          @(posedge clk);
          if (done_valid) dones++;
          guard++;
        end
      end
    join

    if (dones == 0) begin
      $display("ERROR: %s: no done", name);
      errors++;
    end
    if (eop_count != 1) begin
      $display("ERROR: %s: %0d eop beats", name, eop_count);
      errors++;
    end
    if (lanes_seen.size() != p.rows * slot) begin
      $display("ERROR: %s: %0d bytes out, expected %0d", name, lanes_seen.size(), p.rows * slot);
      errors++;
    end else begin
      for (int r = 0; r < p.rows; r++) begin
        byte unsigned expected[$];
        reference_record(p, r, expected);
        for (int b = 0; b < slot; b++) begin
          if (lanes_seen[r*slot+b] !== expected[b]) begin
            if (errors - start_errors < 5) begin
              $display("ERROR: %s: row %0d byte %0d is %02x, expected %02x", name, r, b,
                       lanes_seen[r*slot+b], expected[b]);
            end
            errors++;
          end
        end
      end
    end

    rate = (beats_out > 1) ? real'(p.rows) / real'(last_out - first_out + 1) : 0.0;
    if (min_rate > 0.0) begin
      $display("RATE %s: %0d rows in %0d cycles, %.2f rows a cycle", name, p.rows,
               last_out - first_out + 1, rate);
      if (rate < min_rate) begin
        $display("ERROR: %s: %.2f rows a cycle is below %.2f", name, rate, min_rate);
        errors++;
      end
    end

    if (errors == start_errors) begin
      tests_passed++;
      $display("PASS %s", name);
    end else begin
      tests_failed++;
      $display("FAIL %s", name);
    end
    repeat (5) @(posedge clk);
  endtask

  // ===========================================================================
  // Passes
  // ===========================================================================

  function automatic pass_t integer_pass(int rows, int width, key_type_e kind);
    pass_t p;
    p.num_keys   = 1;
    p.kind       = '{kind, KeyUint, KeyUint, KeyUint};
    p.width      = '{width, 1, 1, 1};
    p.nullable   = '{0, 0, 0, 0};
    p.descending = '{0, 0, 0, 0};
    p.nulls_last = '{0, 0, 0, 0};
    p.rows       = rows;
    p.gather     = 1'b0;
    p.row_start  = 1000;
    p.in_gap     = 20;
    p.out_stall  = 20;
    return p;
  endfunction

  function automatic pass_t random_pass(int rows, bit allow_strings);
    pass_t p;
    int    total;
    p = integer_pass(rows, 8, KeyUint);
    p.num_keys = 1 + $urandom % 4;
    do begin
      total = 0;
      for (int k = 0; k < 4; k++) begin
        int pick;
        pick = $urandom % (allow_strings ? 5 : 4);
        p.kind[k] = key_type_e'(pick);
        case (p.kind[k])
          KeyFloat32: p.width[k] = 4;
          KeyFloat64: p.width[k] = 8;
          KeyString:  p.width[k] = 1 + $urandom % ((p.num_keys == 1) ? 64 : 20);
          default:    p.width[k] = 1 << ($urandom % 4);
        endcase
        p.nullable[k]   = $urandom % 2;
        p.descending[k] = $urandom % 2;
        p.nulls_last[k] = $urandom % 2;
        if (k < p.num_keys) total += p.width[k] + int'(p.nullable[k]);
      end
    end while (total < 4 || total > 68);
    p.gather    = ($urandom % 3 == 0);
    p.row_start = $urandom % 100000;
    return p;
  endfunction

  initial begin
    pass_t p;
    int    seed;
    int    long_widths[3] = '{33, 40, 64};
    cmd_valid = 1'b0;
    col_valid = 1'b0;
    job_kill  = '0;
    cmd       = '0;
    col       = '0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // Directed shapes
    run_pass("uint8_one_row", integer_pass(1, 8, KeyUint));
    run_pass("empty_pass", integer_pass(0, 8, KeyUint));
    run_pass("uint4_odd_rows", integer_pass(131, 4, KeyUint));
    p = integer_pass(300, 8, KeySint);
    p.descending[0] = 1'b1;
    run_pass("sint8_descending", p);
    p          = integer_pass(200, 2, KeySint);
    p.num_keys = 2;
    p.kind     = '{KeySint, KeyUint, KeyUint, KeyUint};
    p.width    = '{2, 2, 1, 1};
    p.nullable = '{1, 0, 0, 0};
    run_pass("two_short_keys_nullable", p);
    p = integer_pass(257, 8, KeyFloat64);
    p.nullable = '{1, 0, 0, 0};
    p.nulls_last = '{1, 0, 0, 0};
    run_pass("float64_nulls_last", p);
    p = integer_pass(190, 4, KeyFloat32);
    p.descending = '{1, 0, 0, 0};
    run_pass("float32_descending", p);
    p = integer_pass(150, 64, KeyString);
    p.nullable = '{1, 0, 0, 0};
    run_pass("string64_nullable", p);
    p = integer_pass(99, 8, KeyUint);
    p.gather = 1'b1;
    run_pass("gather_row_ids", p);
    p          = integer_pass(140, 16, KeyString);
    p.num_keys = 4;
    p.kind     = '{KeyString, KeyString, KeyString, KeyString};
    p.width    = '{16, 16, 16, 16};
    p.nullable = '{1, 1, 1, 1};
    run_pass("four_strings_68_bytes", p);

    // A string of 33 to 64 bytes fills every beat of its tile half, and the
    // next key column still has beats to write
    foreach (long_widths[i]) begin
      int width;
      width      = long_widths[i];
      p          = integer_pass(64, width, KeyString);
      p.num_keys = 2;
      p.kind     = '{KeyString, KeyUint, KeyUint, KeyUint};
      p.width    = '{width, 4, 1, 1};
      run_pass($sformatf("string%0d_then_uint4_full_tile", width), p);
    end
    p          = integer_pass(200, 40, KeyString);
    p.num_keys = 2;
    p.kind     = '{KeyString, KeyUint, KeyUint, KeyUint};
    p.width    = '{40, 4, 1, 1};
    p.gather   = 1'b1;
    run_pass("string40_then_uint4_gather", p);

    // Random shapes with stalls on both sides
    for (int i = 0; i < 40; i++) begin
      p = random_pass(1 + $urandom % 400, 1'b1);
      run_pass($sformatf("random_%0d", i), p);
    end

    // Throughput without stalls: four rows a cycle for 16-byte slots
    p = integer_pass(8192, 8, KeyUint);
    p.in_gap    = 0;
    p.out_stall = 0;
    run_pass("rate_uint8", p, 3.9);
    p           = integer_pass(8192, 2, KeySint);
    p.num_keys  = 4;
    p.width     = '{2, 2, 2, 2};
    p.in_gap    = 0;
    p.out_stall = 0;
    run_pass("rate_four_int16", p, 3.9);
    p           = integer_pass(4096, 8, KeyUint);
    p.num_keys  = 2;
    p.width     = '{8, 8, 1, 1};
    p.in_gap    = 0;
    p.out_stall = 0;
    run_pass("rate_two_uint8", p, 1.9);

    // Kill in mid-pass, then a clean pass
    begin
      int start_errors;
      int dones;
      start_errors = errors;
      p = integer_pass(2000, 8, KeyUint);
      make_data(p);
      make_beats(p);
      send_cmd(p);
      fork
        drive_beats();
        begin
          repeat (200) @(posedge clk);
          job_kill[3] <= 1'b1;
          dones = 0;
          repeat (50) begin
            @(posedge clk);
            if (done_valid) dones++;
          end
          // The scan stops for a killed job as well
          stop_input <= 1'b1;
          repeat (2) @(posedge clk);
        end
      join
      job_kill[3] <= 1'b0;
      stop_input  <= 1'b0;
      if (dones != 1 || !cmd_ready) begin
        $display("ERROR: kill: %0d dones, cmd_ready %0d", dones, cmd_ready);
        errors++;
      end
      if (errors == start_errors) begin
        tests_passed++;
        $display("PASS kill_mid_pass");
      end else begin
        tests_failed++;
        $display("FAIL kill_mid_pass");
      end
      repeat (5) @(posedge clk);
    end
    run_pass("after_kill", random_pass(300, 1'b1));

    // Reset in mid-pass, then a command in the first cycle after reset
    begin
      int start_errors;
      start_errors = errors;
      p = integer_pass(3000, 4, KeySint);
      make_data(p);
      make_beats(p);
      send_cmd(p);
      fork
        drive_beats();
        begin
          repeat (150) @(posedge clk);
          stop_input <= 1'b1;
          rst_n      <= 1'b0;
          repeat (3) @(posedge clk);
          if (rec_valid || cmd_ready || col_ready || done_valid) begin
            $display("ERROR: reset: a port is active while in reset");
            errors++;
          end
        end
      join
      stop_input <= 1'b0;
      rst_n      <= 1'b1;
      if (errors == start_errors) begin
        tests_passed++;
        $display("PASS reset_mid_pass");
      end else begin
        tests_failed++;
        $display("FAIL reset_mid_pass");
      end
    end
    run_pass("first_cycle_after_reset", random_pass(200, 1'b1));

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "tb_norm failed");
    $finish;
  end

  initial begin
    #(2 * Watchdog);
    $display("ERROR: watchdog");
    $display("%0d passed, %0d failed", tests_passed, tests_failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
