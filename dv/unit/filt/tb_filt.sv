// =============================================================================
// tb_filt.sv : Row filter unit testbench behind the real normalizer
// =============================================================================

module tb_filt;
  import opw_pkg::*;

  localparam int unsigned Watchdog = 4000000;
  localparam logic [3:0] Job = 4'd5;
  localparam longint unsigned PageCross = 64'h0002_0E00;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // Device and record source
  // ===========================================================================

  filt_cmd_t          filt_cmd;
  logic               filt_cmd_valid;
  logic               filt_cmd_ready;
  engine_done_t       filt_done;
  logic               filt_done_valid;
  rd_ctrl_req_t       rd_req;
  logic               rd_req_valid;
  logic               rd_req_ready;
  rd_ctrl_rsp_t       rd_rsp;
  logic               rd_rsp_valid;
  logic               rd_rsp_ready;
  col_beat_t          col;
  logic               col_valid;
  logic               col_ready;
  col_beat_t          norm_col;
  logic               norm_col_valid;
  logic               norm_col_ready;
  slot_beat_t         norm_rec;
  logic               norm_rec_valid;
  logic               norm_rec_ready;
  slot_beat_t         rec;
  logic               rec_valid;
  logic               rec_ready;
  job_mask_t          job_kill;
  norm_cmd_t          norm_cmd;
  logic               norm_cmd_valid;
  logic               norm_cmd_ready;
  engine_done_t       norm_done;
  logic               norm_done_valid;

  // The testbench takes the record path of run generation
  logic         [1:0] filt_col_valid;
  logic         [1:0] filt_rec_ready;
  logic         [2:0] engine_rec_valid;

  assign norm_col_valid = filt_col_valid[0];
  assign norm_rec_ready = filt_rec_ready[0];
  assign rec_valid      = engine_rec_valid[RecToBsort];

  opw_filt #(
      .Cfg(OpwDefaultCfg)
  ) dut (
      .clk_i          (clk),
      .rst_sync_ni    (rst_n),
      .cmd_i          (filt_cmd),
      .cmd_valid_i    (filt_cmd_valid),
      .cmd_ready_o    (filt_cmd_ready),
      .done_o         (filt_done),
      .done_valid_o   (filt_done_valid),
      .rd_req_o       (rd_req),
      .rd_req_valid_o (rd_req_valid),
      .rd_req_ready_i (rd_req_ready),
      .rd_rsp_i       (rd_rsp),
      .rd_rsp_valid_i (rd_rsp_valid),
      .rd_rsp_ready_o (rd_rsp_ready),
      .dest_i         (RecToBsort),
      .raw_i          (1'b0),
      .col_i          (col),
      .col_valid_i    (col_valid),
      .col_ready_o    (col_ready),
      .col_o          (norm_col),
      .col_valid_o    (filt_col_valid),
      .col_ready_i    ({1'b0, norm_col_ready}),
      .rec_i          ({slot_beat_t'(0), norm_rec}),
      .rec_valid_i    ({1'b0, norm_rec_valid}),
      .rec_ready_o    (filt_rec_ready),
      .rec_o          (rec),
      .rec_valid_o    (engine_rec_valid),
      .rec_ready_i    ({2'b0, rec_ready} << RecToBsort),
      .job_kill_next_i(job_kill)
  );

  opw_norm #(
      .Cfg(OpwDefaultCfg)
  ) u_norm (
      .clk_i          (clk),
      .rst_sync_ni    (rst_n),
      .cmd_i          (norm_cmd),
      .cmd_valid_i    (norm_cmd_valid),
      .cmd_ready_o    (norm_cmd_ready),
      .done_o         (norm_done),
      .done_valid_o   (norm_done_valid),
      .col_i          (norm_col),
      .col_valid_i    (norm_col_valid),
      .col_ready_o    (norm_col_ready),
      .rec_o          (norm_rec),
      .rec_valid_o    (norm_rec_valid),
      .rec_ready_i    (norm_rec_ready),
      .job_kill_next_i(job_kill)
  );

  longint cycle = 0;
  always_ff @(posedge clk) cycle <= cycle + 1;

  int errors = 0;
  int monitor_errors = 0;
  int read_errors = 0;
  int tests_passed = 0;
  int tests_failed = 0;

  // ===========================================================================
  // Test description
  // ===========================================================================

  typedef struct {
    int kind;
    int width;
    bit has_nulls;
    bit basic_ok;
    bit aligned;
  } column_t;

  typedef struct {
    int           column;
    int           kind;
    int           op;
    bit           negate;
    bit           table_flag;
    int           count;
    int           offset;
    int           constants;
    byte unsigned value[16][64];  // normalized, width bytes each
  } pred_desc_t;

  typedef struct {
    int      num_columns[2];
    column_t col[2][8];
    int      table_sel;
    bit      is_join;
    int      rows;
    bit      gather;
    int      num_predicates;
    int      tree;
    longint  program_addr;
    bit      check_only;
    int      in_gap;
    int      out_stall;
    int      rd_stall;
    int      null_percent;
    bit      shared_prefix;
  } pass_t;

  pred_desc_t   preds    [8];
  byte unsigned values   [8]                [$] [$];
  bit           nulls    [8]                [$];
  longint       row_ids  [$];
  byte unsigned memory   [longint unsigned];
  bit           bad_beat [longint unsigned];
  byte unsigned raw_entry[8]                [8];

  function automatic int key_bytes(pass_t p);
    return p.col[p.table_sel][0].width + int'(p.col[p.table_sel][0].has_nulls);
  endfunction

  function automatic int slot_bytes(pass_t p);
    return ((key_bytes(p) + 7) / 8 * 8 + 8 + 15) / 16 * 16;
  endfunction

  function automatic int constants_of(int op, int count);
    if (op == 6) return count;
    if (op == 5) return 2;
    return 1;
  endfunction

  // ===========================================================================
  // Reference filter, written from the program rules
  // ===========================================================================

  // Value bytes for the kind, ascending, without a null byte
  function automatic void normalize(int kind, int width, byte unsigned raw[$],
                                    output byte unsigned value[$]);
    longint unsigned bits;
    value = {};
    if (kind == 4) begin
      for (int b = 0; b < width; b++) value.push_back(raw[b]);
      return;
    end
    bits = 0;
    for (int b = width - 1; b >= 0; b--) bits = (bits << 8) | raw[b];
    if (kind == 1) bits ^= 64'd1 << (8 * width - 1);
    if (kind == 2) begin
      if (bits == 64'h8000_0000) bits = 0;
      if (bits[30:23] == 8'hFF && bits[22:0] != 0) bits = 64'h7FC0_0000;
      bits = bits[31] ? (~bits & 64'hFFFF_FFFF) : (bits ^ 64'h8000_0000);
    end
    if (kind == 3) begin
      if (bits == 64'h8000_0000_0000_0000) bits = 0;
      if (bits[62:52] == 11'h7FF && bits[51:0] != 0) bits = 64'h7FF8_0000_0000_0000;
      bits = bits[63] ? ~bits : (bits ^ 64'h8000_0000_0000_0000);
    end
    for (int b = width - 1; b >= 0; b--) value.push_back(8'(bits >> (8 * b)));
  endfunction

  function automatic int compare(byte unsigned a[$], byte unsigned b[64], int width);
    for (int i = 0; i < width; i++) begin
      if (a[i] < b[i]) return -1;
      if (a[i] > b[i]) return 1;
    end
    return 0;
  endfunction

  function automatic int compare_constants(byte unsigned a[64], byte unsigned b[64], int width);
    for (int i = 0; i < width; i++) begin
      if (a[i] < b[i]) return -1;
      if (a[i] > b[i]) return 1;
    end
    return 0;
  endfunction

  // 0 false, 1 true, 2 absent
  function automatic int predicate(pass_t p, int i, int row);
    pred_desc_t   d;
    byte unsigned value  [$];
    int           width;
    int           c0;
    int           result;
    d = preds[i];
    if (i >= p.num_predicates || d.table_flag != p.table_sel) return 2;
    if (nulls[d.column][row]) return 0;
    width = p.col[p.table_sel][d.column].width;
    normalize(d.kind, width, values[d.column][row], value);
    c0 = compare(value, d.value[0], width);
    case (d.op)
      0: result = (c0 == 0);
      1: result = (c0 < 0);
      2: result = (c0 <= 0);
      3: result = (c0 > 0);
      4: result = (c0 >= 0);
      5: result = (c0 >= 0) && (compare(value, d.value[1], width) <= 0);
      default: begin
        result = 0;
        for (int c = 0; c < d.count; c++) if (compare(value, d.value[c], width) == 0) result = 1;
      end
    endcase
    return result ^ int'(d.negate);
  endfunction

  function automatic int combine(int a, int b, bit is_or);
    if (a == 2) return b;
    if (b == 2) return a;
    return is_or ? (a | b) : (a & b);
  endfunction

  function automatic bit row_passes(pass_t p, int row);
    int leaf[8];
    int node[7];
    if (p.num_predicates == 0) return 1'b1;
    for (int i = 0; i < 8; i++) leaf[i] = predicate(p, i, row);
    for (int n = 0; n < 4; n++) node[n] = combine(leaf[2*n], leaf[2*n+1], p.tree[n]);
    node[4] = combine(node[0], node[1], p.tree[4]);
    node[5] = combine(node[2], node[3], p.tree[5]);
    node[6] = combine(node[4], node[5], p.tree[6]);
    return node[6] != 0;
  endfunction

  function automatic bit width_ok(int kind, int width);
    case (kind)
      0, 1: return width == 1 || width == 2 || width == 4 || width == 8;
      2: return width == 4;
      3: return width == 8;
      4: return width >= 1 && width <= 64;
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit range_readable(longint unsigned first, longint unsigned bytes);
    for (longint unsigned beat = first & ~64'h3F; beat < first + bytes; beat += 64) begin
      if (bad_beat.exists(beat)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Program status as the checks define it, predicate by predicate
  function automatic status_e expected_status(pass_t p);
    if (p.num_predicates == 0) return StatusOk;
    if (p.num_predicates > 8 || p.program_addr == 0 || p.program_addr % 64 != 0) begin
      return StatusInvalidDescriptor;
    end
    if (!range_readable(p.program_addr, 64)) return StatusMemoryError;
    for (int i = 0; i < p.num_predicates; i++) begin
      int      t;
      int      op;
      int      count;
      int      column;
      int      kind;
      int      offset;
      int      width;
      int      stride;
      column_t c;
      op     = raw_entry[i][2];
      count  = raw_entry[i][4];
      column = raw_entry[i][0];
      kind   = raw_entry[i][1];
      t      = raw_entry[i][3][1];
      offset = {raw_entry[i][7], raw_entry[i][6]};
      if (op > 6 || (op == 6 && (count < 1 || count > 16))) return StatusInvalidDescriptor;
      if (t == 1 && !p.is_join) return StatusInvalidDescriptor;
      if (column >= p.num_columns[t]) return StatusInvalidDescriptor;
      c = p.col[t][column];
      if (kind > 4 || !width_ok(kind, c.width)) return StatusInvalidDescriptor;
      if (!c.basic_ok || (kind != 4 && !c.aligned)) return StatusInvalidDescriptor;
      if (offset % 8 != 0 || offset < 64) return StatusInvalidDescriptor;
      width  = c.width;
      stride = (width + 7) / 8 * 8;
      if (!range_readable(p.program_addr + offset, constants_of(op, count) * stride)) begin
        return StatusMemoryError;
      end
      if (op == 6) begin
        for (int k = 1; k < count; k++) begin
          if (compare_constants(preds[i].value[k-1], preds[i].value[k], width) > 0) begin
            return StatusInvalidDescriptor;
          end
        end
      end
    end
    return StatusOk;
  endfunction

  // ===========================================================================
  // Table and program data
  // ===========================================================================

  function automatic void fill_value(int kind, int width, output byte unsigned bytes[$]);
    longint unsigned bits;
    int              pick;
    bytes = {};
    pick  = $urandom % 10;
    bits  = {$urandom, $urandom};
    if (kind == 2) begin
      case (pick)
        0: bits = 64'h8000_0000;
        1: bits = 64'h0000_0000;
        2: bits = 64'h7F80_0000 | 64'($urandom % 8 + 1);
        3: bits = 64'hFF80_0000 | 64'($urandom % 8 + 1);
        4: bits = 64'h7FC0_0000;
        5: bits = 64'hFF80_0000;
        default: ;
      endcase
    end else if (kind == 3) begin
      case (pick)
        0: bits = 64'h8000_0000_0000_0000;
        1: bits = 64'h0;
        2: bits = 64'h7FF0_0000_0000_0000 | 64'($urandom % 8 + 1);
        3: bits = 64'hFFF0_0000_0000_0000 | 64'($urandom % 8 + 1);
        4: bits = 64'h7FF8_0000_0000_0000;
        default: ;
      endcase
    end else if (pick < 4) begin
      bits = 64'(pick);
    end
    for (int b = 0; b < width; b++) begin
      if (kind == 4) bytes.push_back((pick < 4 && b > 0) ? 8'h00 : 8'($urandom % 4 + 8'h41));
      else bytes.push_back(b >= 8 ? 8'h00 : 8'(bits >> (8 * b)));
    end
  endfunction

  function automatic void make_table(pass_t p);
    column_t c;
    for (int k = 0; k < 8; k++) begin
      values[k].delete();
      nulls[k].delete();
    end
    row_ids.delete();
    for (int r = 0; r < p.rows; r++) begin
      for (int k = 0; k < p.num_columns[p.table_sel]; k++) begin
        byte unsigned bytes[$];
        c = p.col[p.table_sel][k];
        fill_value(c.kind, c.width, bytes);
        // Strings that agree up to a random length, so that every chunk of
        // a long compare gets to decide
        if (p.shared_prefix && c.kind == 4) begin
          int agree;
          agree = $urandom % (c.width + 1);
          for (int b = 0; b < agree; b++) bytes[b] = 8'h41 + 8'(b % 3);
        end
        values[k].push_back(bytes);
        nulls[k].push_back(c.has_nulls && ($urandom % 100 < p.null_percent));
      end
      row_ids.push_back(p.gather ? longint'({$urandom, $urandom}) : 64'(r));
    end
  endfunction

  // Constants drawn from the table so that predicates hit, IN lists sorted
  function automatic void pick_constants(pass_t p, int i);
    int width;
    int kind;
    width = p.col[preds[i].table_flag][preds[i].column].width;
    kind = preds[i].kind;
    preds[i].constants = constants_of(preds[i].op, preds[i].count);
    for (int k = 0; k < preds[i].constants; k++) begin
      byte unsigned raw  [$];
      byte unsigned value[$];
      if (p.rows > 0 && preds[i].table_flag == p.table_sel && $urandom % 4 != 0) begin
        raw = values[preds[i].column][$urandom%p.rows];
      end else begin
        fill_value(kind == 4 ? 4 : kind, width, raw);
      end
      normalize(kind, width, raw, value);
      for (int b = 0; b < 64; b++) preds[i].value[k][b] = (b < width) ? value[b] : 8'h00;
    end
    if (preds[i].op == 6 || preds[i].op == 5) begin
      for (int a = 0; a < preds[i].constants; a++) begin
        for (int b = a + 1; b < preds[i].constants; b++) begin
          if (compare_constants(preds[i].value[a], preds[i].value[b], width) > 0) begin
            byte unsigned swap[64];
            swap              = preds[i].value[a];
            preds[i].value[a] = preds[i].value[b];
            preds[i].value[b] = swap;
          end
        end
      end
    end
  endfunction

  function automatic void write_program(pass_t p);
    memory.delete();
    for (int i = 0; i < 8; i++) begin
      int width;
      int stride;
      for (int b = 0; b < 8; b++) memory[p.program_addr+8*i+b] = raw_entry[i][b];
      if (i >= p.num_predicates || preds[i].column >= 8) continue;
      width  = p.col[preds[i].table_flag][preds[i].column].width;
      stride = (width + 7) / 8 * 8;
      for (int k = 0; k < preds[i].constants; k++) begin
        for (int b = 0; b < stride; b++) begin
          memory[p.program_addr+preds[i].offset+k*stride+b] = (b < width) ?
              preds[i].value[k][b] : 8'h00;
        end
      end
    end
  endfunction

  function automatic void encode_entries(pass_t p);
    for (int i = 0; i < 8; i++) begin
      raw_entry[i][0] = 8'(preds[i].column);
      raw_entry[i][1] = 8'(preds[i].kind);
      raw_entry[i][2] = 8'(preds[i].op);
      raw_entry[i][3] = {6'd0, preds[i].table_flag, preds[i].negate};
      raw_entry[i][4] = 8'(preds[i].count);
      raw_entry[i][5] = 8'($urandom);
      raw_entry[i][6] = 8'(preds[i].offset);
      raw_entry[i][7] = 8'(preds[i].offset >> 8);
    end
  endfunction

  // Constants placed one after another behind beat 0 with random gaps
  function automatic void place_constants(pass_t p);
    int next;
    next = 64 + 8 * ($urandom % 4);
    for (int i = 0; i < 8; i++) begin
      int width;
      width = (preds[i].column < 8) ? p.col[preds[i].table_flag][preds[i].column].width : 8;
      preds[i].offset = next;
      next += constants_of(
          preds[i].op, preds[i].count
      ) * ((width + 7) / 8 * 8) + 8 * ($urandom % 3);
    end
  endfunction

  function automatic column_t plain_column(int kind, int width, bit has_nulls);
    column_t c;
    c.kind      = kind;
    c.width     = width;
    c.has_nulls = has_nulls;
    c.basic_ok  = 1'b1;
    c.aligned   = 1'b1;
    return c;
  endfunction

  function automatic int random_width(int kind);
    case (kind)
      2: return 4;
      3: return 8;
      4: return 1 + $urandom % 64;
      default: return 1 << ($urandom % 4);
    endcase
  endfunction

  function automatic pass_t base_pass(int rows);
    pass_t p;
    p.num_columns = '{1, 1};
    for (int t = 0; t < 2; t++) begin
      for (int k = 0; k < 8; k++) p.col[t][k] = plain_column(0, 8, 1'b0);
    end
    p.table_sel      = 0;
    p.is_join        = 1'b0;
    p.rows           = rows;
    p.gather         = 1'b0;
    p.num_predicates = 0;
    p.tree           = 0;
    p.program_addr   = 64'h0001_0000;
    p.check_only     = 1'b0;
    p.in_gap         = 10;
    p.out_stall      = 10;
    p.rd_stall       = 20;
    p.null_percent   = 15;
    p.shared_prefix  = 1'b0;
    return p;
  endfunction

  function automatic void clear_preds();
    for (int i = 0; i < 8; i++) begin
      preds[i].column     = 0;
      preds[i].kind       = 0;
      preds[i].op         = 0;
      preds[i].negate     = 1'b0;
      preds[i].table_flag = 1'b0;
      preds[i].count      = 1;
      preds[i].offset     = 64;
      preds[i].constants  = 1;
    end
  endfunction

  function automatic void set_pred(int i, int column, int kind, int op, bit negate = 1'b0,
                                   int count = 1, bit table_flag = 1'b0);
    preds[i].column     = column;
    preds[i].kind       = kind;
    preds[i].op         = op;
    preds[i].negate     = negate;
    preds[i].count      = count;
    preds[i].table_flag = table_flag;
  endfunction

  // ===========================================================================
  // Program read responder with latency and error beats
  // ===========================================================================

  typedef struct {
    longint unsigned addr;
    int              beats;
    longint          due;
  } read_t;

  read_t reads             [$];
  int    rd_stall = 0;
  int    read_requests = 0;
  int    rsp_beat = 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      rd_rsp_valid <= 1'b0;
      reads.delete();
      rsp_beat <= 0;
    end else begin
      rd_req_ready <= ($urandom % 100 >= rd_stall);
      if (rd_req_valid && rd_req_ready) begin
        read_t r;
        read_requests <= read_requests + 1;
        if (rd_req.addr[5:0] != 0 || rd_req.beats == 0 || rd_req.beats > 16 ||
            int'(rd_req.addr[11:6]) + int'(rd_req.beats) > 64 || rd_req.job != Job ||
            rd_req.pasid != 20'h3A5A5) begin
          $display("ERROR: bad program read %h beats %0d", rd_req.addr, rd_req.beats);
          read_errors <= read_errors + 1;
        end
        r.addr  = rd_req.addr;
        r.beats = int'(rd_req.beats);
        r.due   = cycle + 4 + $urandom % 40;
        reads.push_back(r);
      end

      if (rd_rsp_valid && rd_rsp_ready) begin
        rd_rsp_valid <= 1'b0;
        if (rsp_beat + 1 == reads[0].beats) begin
          void'(reads.pop_front());
          rsp_beat <= 0;
        end else begin
          rsp_beat <= rsp_beat + 1;
        end
      end else if (!rd_rsp_valid && reads.size() != 0 && cycle >= reads[0].due &&
                   $urandom % 100 >= rd_stall) begin
        longint unsigned addr;
        addr = reads[0].addr + 64 * rsp_beat;
        for (int b = 0; b < 64; b++) begin
          rd_rsp.data[8*b+:8] <= memory.exists(addr + b) ? memory[addr+b] : 8'($urandom);
        end
        rd_rsp.tag   <= '0;
        rd_rsp.last  <= (rsp_beat + 1 == reads[0].beats);
        rd_rsp.error <= bad_beat.exists(addr);
        rd_rsp_valid <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Column driver, record monitor and done monitor
  // ===========================================================================

  col_beat_t    beats         [$];
  byte unsigned lanes_seen    [$];
  int           eop_count;
  int           out_stall = 0;
  int           in_gap = 0;
  bit           stop_input;
  longint       first_in;
  longint       last_out;
  bit           input_started;
  engine_done_t filt_dones    [$];

  function automatic void make_beats(pass_t p);
    beats.delete();
    if (p.rows == 0) begin
      col_beat_t beat;
      beat           = '0;
      beat.job       = Job;
      beat.tile_last = 1'b1;
      beat.scan_last = 1'b1;
      beats.push_back(beat);
      return;
    end
    for (int tile = 0; tile < p.rows; tile += 64) begin
      int tile_rows;
      tile_rows = (p.rows - tile < 64) ? p.rows - tile : 64;
      for (int column = -1; column < p.num_columns[p.table_sel]; column++) begin
        int width;
        int per_beat;
        if (column < 0 && !p.gather) continue;
        width    = (column < 0) ? 8 : p.col[p.table_sel][column].width;
        per_beat = 64 / width;
        for (int first = 0; first < tile_rows; first += per_beat) begin
          col_beat_t beat;
          int        count;
          count       = (tile_rows - first < per_beat) ? tile_rows - first : per_beat;
          beat        = '0;
          beat.job    = Job;
          beat.column = (column < 0) ? 4'd8 : 4'(column);
          beat.count  = 7'(count);
          beat.row    = 64'(tile + first);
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
          beat.scan_last = beat.tile_last && (column == p.num_columns[p.table_sel] - 1) &&
              (tile + tile_rows == p.rows);
          beats.push_back(beat);
        end
      end
    end
  endfunction

  // The program load reports to the front end only out of reset, at the
  // first reset and at every reset in mid-pass
  always @(negedge clk) begin
    if (!rst_n && dut.u_front.load_done) begin
      $display("ERROR: the program load signals done in reset");
      monitor_errors++;
    end
  end

  always_ff @(posedge clk) begin
    rec_ready <= rst_n && ($urandom % 100 >= out_stall);
    if (rst_n && filt_done_valid) filt_dones.push_back(filt_done);
    if (rst_n && rec_valid && rec_ready) begin
      for (int l = 0; l < int'(rec.lanes); l++) begin
        for (int b = 0; b < 16; b++) lanes_seen.push_back(rec.data[8*(16*l+b)+:8]);
      end
      if (rec.lanes != 3'd4 && !rec.eop) begin
        $display("ERROR: partial record beat without eop");
        monitor_errors <= monitor_errors + 1;
      end
      if (rec.eop) eop_count <= eop_count + 1;
      last_out <= cycle;
    end
    if (col_valid && col_ready && !input_started) begin
      input_started <= 1'b1;
      first_in      <= cycle;
    end
  end

  task automatic drive_beats();
    int index;
    bit hold;
    index = 0;
    hold  = 1'b0;
    while (index < beats.size() && !stop_input) begin
      col_valid <= hold || ($urandom % 100 >= in_gap);
      col       <= beats[index];
      @(negedge clk);
      if (col_valid && col_ready) begin
        index++;
        hold = 1'b0;
      end else begin
        hold = col_valid;
      end
      @(posedge clk);
    end
    col_valid <= 1'b0;
  endtask

  function automatic filt_cmd_t make_filt_cmd(pass_t p);
    filt_cmd_t c;
    c                = '0;
    c.job            = Job;
    c.pasid          = 20'h3A5A5;
    c.program_addr   = p.program_addr;
    c.num_predicates = 4'(p.num_predicates);
    c.tree           = 8'(p.tree);
    c.is_join        = p.is_join;
    c.table_sel      = 1'(p.table_sel);
    c.check_only     = p.check_only;
    c.slot_bytes     = 8'(slot_bytes(p));
    for (int t = 0; t < 2; t++) begin
      c.num_columns[t] = 4'(p.num_columns[t]);
      for (int k = 0; k < 8; k++) begin
        c.col[t][k].width    = 8'(p.col[t][k].width);
        c.col[t][k].basic_ok = p.col[t][k].basic_ok;
        c.col[t][k].aligned  = p.col[t][k].aligned;
      end
    end
    return c;
  endfunction

  task automatic send_cmds(pass_t p);
    column_t key;
    key = p.col[p.table_sel][0];
    filt_cmd <= make_filt_cmd(p);
    filt_cmd_valid <= 1'b1;
    norm_cmd <= '0;
    norm_cmd.job <= Job;
    norm_cmd.num_keys <= 3'd1;
    norm_cmd.row_count <= 64'(p.rows);
    norm_cmd.shape <= '{key_bytes: 8'(key_bytes(p)), slot_bytes: 8'(slot_bytes(p))};
    norm_cmd.key[0] <= '{
        column: 8'd0,
        kind: key_type_e'(key.kind),
        width: 8'(key.width),
        nullable: key.has_nulls,
        descending: 1'b0,
        nulls_last: 1'b0
    };
    norm_cmd_valid <= !p.check_only;
    fork
      begin
        @(negedge clk);
        while (!filt_cmd_ready) @(negedge clk);
        @(posedge clk);
        filt_cmd_valid <= 1'b0;
      end
      begin
        if (!p.check_only) begin
          @(negedge clk);
          while (!norm_cmd_ready) @(negedge clk);
          @(posedge clk);
          norm_cmd_valid <= 1'b0;
        end
      end
    join
  endtask

  task automatic wait_done(string name, int limit);
    int guard;
    guard = 0;
    while (filt_dones.size() == 0 && guard < limit) begin
      @(posedge clk);
      guard++;
    end
    if (filt_dones.size() == 0) begin
      $display("ERROR: %s: no done from the filter", name);
      errors++;
    end
  endtask

  // Builds data, program and beats from the program fields of preds
  function automatic void prepare(pass_t p);
    make_table(p);
    place_constants(p);
    for (int i = 0; i < 8; i++) begin
      if (preds[i].column < 8 && preds[i].column < p.num_columns[preds[i].table_flag]) begin
        pick_constants(p, i);
      end
    end
    encode_entries(p);
    write_program(p);
    make_beats(p);
  endfunction

  // ===========================================================================
  // Test list
  // ===========================================================================

  localparam int SpecialNone = 0;
  localparam int SpecialKill = 1;
  localparam int SpecialReset = 2;

  // Faults applied to a prepared program: 1 to 15 break one check, 20 and 21
  // inject a read error, 30 and 31 force constants that keep or drop every row
  typedef struct {
    string      name;
    pass_t      p;
    pred_desc_t preds[8];
    int         fault;
    int         special;
    real        min_rate;
    bit         report;
  } test_t;

  test_t tests[$];
  int    rate_sizes[4] = '{1, 2, 4, 8};

  function automatic void add(string name, pass_t p, int fault = 0, int special = SpecialNone,
                              real min_rate = 0.0, bit report = 1'b0);
    test_t t;
    t.name     = name;
    t.p        = p;
    t.preds    = preds;
    t.fault    = fault;
    t.special  = special;
    t.min_rate = min_rate;
    t.report   = report;
    tests.push_back(t);
  endfunction

  // One predicate on column 1, the key on column 0
  function automatic void add_single(string name, int kind, int width, int op, bit negate = 1'b0,
                                     int count = 1, int rows = 150, int special = SpecialNone);
    pass_t p;
    p                = base_pass(rows);
    p.num_columns[0] = 2;
    p.col[0][0]      = plain_column(0, 8, 1'b0);
    p.col[0][1]      = plain_column(kind, width, 1'b1);
    p.num_predicates = 1;
    clear_preds();
    set_pred(0, 1, kind, op, negate, count);
    add(name, p, 0, special);
  endfunction

  function automatic void add_operators_and_kinds();
    int widths[5][$];
    widths[0] = '{1, 2, 4, 8};
    widths[1] = '{1, 2, 4, 8};
    widths[2] = '{4};
    widths[3] = '{8};
    widths[4] = '{1, 3, 7, 8, 9, 15, 16, 33, 64};
    for (int kind = 0; kind < 5; kind++) begin
      foreach (widths[kind][w]) begin
        for (int op = 0; op < 7; op++) begin
          add_single($sformatf("op%0d_kind%0d_width%0d", op, kind, widths[kind][w]), kind,
                     widths[kind][w], op, 1'($urandom % 2), 1 + $urandom % 16);
        end
      end
    end
  endfunction

  // Long strings with shared prefixes of every length, against each operator
  function automatic void add_long_prefixes();
    int widths[9] = '{9, 16, 24, 33, 40, 47, 56, 63, 64};
    foreach (widths[w]) begin
      for (int op = 0; op < 7; op++) begin
        pass_t p;
        p                = base_pass(200);
        p.num_columns[0] = 2;
        p.col[0][1]      = plain_column(4, widths[w], 1'b1);
        p.shared_prefix  = 1'b1;
        p.num_predicates = 1;
        clear_preds();
        set_pred(0, 1, 4, op, 1'($urandom % 2), 1 + $urandom % 16);
        add($sformatf("long_prefix_op%0d_width%0d", op, widths[w]), p);
      end
    end
  endfunction

  function automatic void add_tree_shapes();
    for (int n = 1; n <= 8; n++) begin
      for (int trial = 0; trial < 3; trial++) begin
        pass_t p;
        p             = base_pass(200);
        p.is_join     = (trial != 0);
        p.table_sel   = (trial == 2);
        p.num_columns = '{4, 3};
        for (int t = 0; t < 2; t++) begin
          for (int k = 0; k < 4; k++) begin
            int kind;
            kind = $urandom % 5;
            p.col[t][k] = plain_column(kind, (kind == 4) ? 1 + $urandom % 12 : random_width(kind),
                                       1'($urandom % 2));
          end
          p.col[t][0] = plain_column(0, 4, 1'b0);
        end
        p.num_predicates = n;
        p.tree           = $urandom % 256;
        clear_preds();
        for (int i = 0; i < n; i++) begin
          bit t;
          int column;
          t      = p.is_join ? 1'($urandom % 2) : 1'b0;
          column = $urandom % p.num_columns[t];
          set_pred(i, column, p.col[t][column].kind, $urandom % 7, 1'($urandom % 2),
                   1 + $urandom % 16, t);
        end
        add($sformatf("tree_n%0d_trial%0d", n, trial), p);
      end
    end
  endfunction

  function automatic void add_check_failures();
    string names[15];
    names = '{
        "op_7",
        "in_count_0",
        "in_count_17",
        "table_flag_not_join",
        "column_range",
        "kind_5",
        "width_for_kind",
        "stride_or_bitmap",
        "alignment",
        "offset_not_8",
        "offset_below_64",
        "in_unsorted",
        "too_many_predicates",
        "program_addr_0",
        "program_addr_unaligned"
    };
    for (int which = 0; which < 15; which++) begin
      for (int check_only = 0; check_only < 2; check_only++) begin
        pass_t p;
        p                = base_pass(70);
        p.check_only     = check_only;
        p.num_columns[0] = 3;
        p.col[0][1]      = plain_column(1, 4, 1'b0);
        p.col[0][2]      = plain_column(4, 12, 1'b1);
        p.num_predicates = 3;
        clear_preds();
        set_pred(0, 1, 1, 3);
        set_pred(1, 2, 4, 6, 1'b0, 5);
        set_pred(2, 0, 0, 5);
        add($sformatf("check_%s_%s", names[which], check_only ? "only" : "pass"), p, which + 1);
      end
    end
  endfunction

  function automatic void add_read_errors();
    for (int which = 0; which < 3; which++) begin
      pass_t p;
      p                = base_pass(80);
      p.check_only     = (which == 2);
      p.num_columns[0] = 2;
      p.col[0][1]      = plain_column(4, 40, 1'b0);
      p.num_predicates = 2;
      p.program_addr   = PageCross;
      clear_preds();
      set_pred(0, 0, 0, 4);
      set_pred(1, 1, 4, 6, 1'b0, 16);
      add($sformatf("read_error_%0d", which), p, (which == 0) ? 20 : 21);
    end
  endfunction

  function automatic void add_random(int number);
    for (int n = 0; n < number; n++) begin
      pass_t p;
      p              = base_pass($urandom % 300);
      p.gather       = ($urandom % 3 == 0);
      p.is_join      = 1'($urandom % 2);
      p.table_sel    = p.is_join ? $urandom % 2 : 0;
      p.in_gap       = $urandom % 50;
      p.out_stall    = $urandom % 50;
      p.rd_stall     = $urandom % 50;
      p.program_addr = ($urandom % 2) ? PageCross : 64'h0001_0000 + 64 * ($urandom % 60);
      for (int t = 0; t < 2; t++) begin
        p.num_columns[t] = 1 + $urandom % 8;
        for (int k = 0; k < 8; k++) begin
          int kind;
          kind = $urandom % 5;
          p.col[t][k] = plain_column(kind, random_width(kind), 1'($urandom % 2));
        end
        if (p.col[t][0].width + int'(p.col[t][0].has_nulls) < 4) p.col[t][0].width = 8;
      end
      p.num_predicates = $urandom % 9;
      p.tree           = $urandom % 256;
      clear_preds();
      for (int i = 0; i < p.num_predicates; i++) begin
        bit t;
        int column;
        t      = p.is_join ? 1'($urandom % 2) : 1'b0;
        column = $urandom % p.num_columns[t];
        set_pred(i, column, p.col[t][column].kind, $urandom % 7, 1'($urandom % 2),
                 1 + $urandom % 16, t);
      end
      add($sformatf("random_%0d", n), p);
    end
  endfunction

  // k predicates of mixed operators on 8-byte columns, either all on the
  // key column or one a column. The scan bound is one beat a cycle.
  function automatic void add_rate(int k, bit same_column);
    pass_t p;
    int    ops[8] = '{5, 0, 6, 2, 4, 6, 1, 3};
    real   bound;
    p                = base_pass(4096);
    p.in_gap         = 0;
    p.out_stall      = 0;
    p.num_columns[0] = same_column ? 1 : k;
    p.num_predicates = k;
    p.tree           = 8'hAA;
    clear_preds();
    for (int i = 0; i < k; i++) begin
      set_pred(i, same_column ? 0 : i, 0, ops[i], 1'(i % 3 == 2), 16);
    end
    bound = 8.0 / real'(p.num_columns[0]);
    if (bound > 4.0) bound = 4.0;
    add($sformatf("rate_%0d_predicates_%s", k, same_column ? "same_column" : "own_columns"), p, 0,
        SpecialNone, 0.9 * bound, 1'b1);
  endfunction

  function automatic void build_list();
    pass_t p;

    // Rates of 1, 2, 4 and 8 predicates against the bound of the scan
    foreach (rate_sizes[n]) begin
      add_rate(rate_sizes[n], 1'b1);
      add_rate(rate_sizes[n], 1'b0);
    end

    // Eight predicates on the key and seven 1-byte columns, 15 beats a tile
    p                = base_pass(4096);
    p.in_gap         = 0;
    p.out_stall      = 0;
    p.num_columns[0] = 8;
    for (int k = 1; k < 8; k++) p.col[0][k] = plain_column(k % 2, 1, 1'b1);
    p.num_predicates = 8;
    p.tree           = 8'h35;
    clear_preds();
    set_pred(0, 0, 0, 5);
    for (int i = 1; i < 8; i++) set_pred(i, i, i % 2, (i * 3) % 7, 1'(i % 2), 1 + i * 2);
    add("rate_8_predicates_narrow_columns", p, 0, SpecialNone, 3.5, 1'b1);

    // Rates: no program, one predicate, two predicates, a long string
    p           = base_pass(4096);
    p.in_gap    = 0;
    p.out_stall = 0;
    clear_preds();
    add("rate_no_filter", p, 0, SpecialNone, 3.5);
    p.num_predicates = 1;
    set_pred(0, 0, 0, 1);
    add("rate_one_predicate", p, 0, SpecialNone, 3.5);
    p.num_columns[0] = 2;
    p.col[0][1]      = plain_column(1, 4, 1'b1);
    p.num_predicates = 2;
    set_pred(0, 0, 0, 6, 1'b0, 12);
    set_pred(1, 1, 1, 5);
    add("rate_two_predicates", p, 0, SpecialNone, 0.0, 1'b1);
    p.rows           = 1024;
    p.col[0][1]      = plain_column(4, 64, 1'b0);
    p.num_predicates = 1;
    clear_preds();
    set_pred(0, 1, 4, 2);
    add("rate_string64", p, 0, SpecialNone, 0.0, 1'b1);

    // Zero-row passes
    p = base_pass(0);
    clear_preds();
    add("zero_rows_no_filter", p);
    p.num_predicates = 2;
    set_pred(0, 0, 0, 6, 1'b0, 16);
    set_pred(1, 0, 0, 3, 1'b1);
    add("zero_rows_filter", p);

    add_operators_and_kinds();

    // Negate, special floats, long lists
    add_single("negate_eq", 0, 4, 0, 1'b1);
    add_single("negate_in", 4, 20, 6, 1'b1, 16);
    add_single("negate_range", 1, 8, 5, 1'b1);
    add_single("float32_in", 2, 4, 6, 1'b0, 16, 400);
    add_single("float64_in", 3, 8, 6, 1'b0, 16, 400);
    add_single("float64_eq", 3, 8, 0, 1'b0, 1, 400);
    add_single("string64_in16", 4, 64, 6, 1'b0, 16, 200);
    add_single("uint8_in16", 0, 1, 6, 1'b0, 16, 500);
    add_long_prefixes();

    // Everything kept, everything dropped
    p                = base_pass(300);
    p.num_columns[0] = 2;
    p.col[0][1]      = plain_column(0, 8, 1'b0);
    p.num_predicates = 1;
    clear_preds();
    set_pred(0, 1, 0, 4);
    add("none_rejected", p, 30);
    set_pred(0, 1, 0, 3);
    add("all_rejected", p, 31);

    add_tree_shapes();
    add_check_failures();
    add_read_errors();

    // Heavy backpressure on every port
    p                = base_pass(700);
    p.num_columns[0] = 3;
    p.col[0][1]      = plain_column(4, 6, 1'b1);
    p.col[0][2]      = plain_column(2, 4, 1'b1);
    p.num_predicates = 3;
    p.tree           = 8'h02;
    p.in_gap         = 70;
    p.out_stall      = 70;
    p.rd_stall       = 70;
    clear_preds();
    set_pred(0, 1, 4, 2);
    set_pred(1, 2, 2, 6, 1'b0, 7);
    set_pred(2, 0, 0, 5);
    add("backpressure", p);

    // Kill and reset in mid-pass, each followed by an ordinary pass
    p                = base_pass(2000);
    p.num_columns[0] = 2;
    p.col[0][1]      = plain_column(0, 2, 1'b1);
    p.num_predicates = 1;
    p.in_gap         = 0;
    p.out_stall      = 30;
    clear_preds();
    set_pred(0, 1, 0, 1);
    add("kill_mid_pass", p, 0, SpecialKill);
    add_single("after_kill", 0, 8, 2);
    p.col[0][1]      = plain_column(3, 8, 1'b1);
    p.num_predicates = 2;
    set_pred(0, 1, 3, 4);
    set_pred(1, 0, 0, 6, 1'b1, 9);
    add("reset_mid_pass", p, 0, SpecialReset);
    add_single("first_after_reset", 1, 4, 5, 1'b0, 1, 100);

    add_random(60);
  endfunction

  // ===========================================================================
  // One pass against the reference
  // ===========================================================================

  function automatic void apply_fault(int fault, inout pass_t p);
    int bad;
    bad = $urandom % 3;
    case (fault)
      1: raw_entry[bad][2] = 8'd7;
      2: raw_entry[1][4] = 8'd0;
      3: raw_entry[1][4] = 8'd17;
      4: raw_entry[bad][3][1] = 1'b1;
      5: raw_entry[bad][0] = 8'd3 + 8'($urandom % 200);
      6: raw_entry[bad][1] = 8'd5 + 8'($urandom % 3);
      7: raw_entry[0][1] = 8'd3;
      8: begin
        if ($urandom % 2) p.col[0][2].basic_ok = 1'b0;
        else p.col[0][1].basic_ok = 1'b0;
      end
      9: p.col[0][1].aligned = 1'b0;
      10: raw_entry[bad][6] = raw_entry[bad][6] + 8'd4;
      11: begin
        raw_entry[bad][6] = 8'd56;
        raw_entry[bad][7] = 8'd0;
      end
      12: preds[1].value[0][0] = 8'hFF;
      13: p.num_predicates = 9 + $urandom % 7;
      14: p.program_addr = 0;
      15: p.program_addr = 64'h0001_0008;
      20: bad_beat[p.program_addr] = 1'b1;
      21: bad_beat[(p.program_addr+preds[1].offset+40*8)&~64'h3F] = 1'b1;
      30: for (int b = 0; b < 8; b++) preds[0].value[0][b] = 8'h00;
      31: for (int b = 0; b < 8; b++) preds[0].value[0][b] = 8'hFF;
      default: ;
    endcase
    if (fault != 0 && fault < 13 || fault >= 30) write_program(p);
  endfunction

  task automatic run_pass(test_t t);
    pass_t   p;
    int      start_errors;
    int      slot;
    int      expected_rows[$];
    status_e status;
    real     rate;
    p            = t.p;
    start_errors = errors + monitor_errors + read_errors;
    preds        = t.preds;
    bad_beat.delete();
    prepare(p);
    apply_fault(t.fault, p);
    slot   = slot_bytes(p);
    status = expected_status(p);
    lanes_seen.delete();
    filt_dones.delete();
    eop_count     = 0;
    out_stall     = p.out_stall;
    in_gap        = p.in_gap;
    rd_stall      = p.rd_stall;
    stop_input    = 1'b0;
    input_started = 1'b0;
    read_requests = 0;

    for (int r = 0; r < p.rows; r++) begin
      if (status == StatusOk && row_passes(p, r)) expected_rows.push_back(r);
    end

    send_cmds(p);
    if (p.check_only) begin
      wait_done(t.name, 20000);
    end else if (t.special == SpecialNone) begin
      fork
        drive_beats();
        wait_done(t.name, 400000);
      join
      repeat (4) @(posedge clk);
    end else begin
      fork
        drive_beats();
        begin
          repeat (300) @(posedge clk);
          if (t.special == SpecialKill) begin
            job_kill[Job] <= 1'b1;
            repeat (20) @(posedge clk);
            stop_input = 1'b1;
            repeat (20) @(posedge clk);
            job_kill[Job] <= 1'b0;
          end else begin
            stop_input = 1'b1;
            rst_n <= 1'b0;
            repeat (2) @(posedge clk);
            for (int c = 0; c < 6; c++) begin
              @(negedge clk);
              if (filt_cmd_ready || col_ready || norm_rec_ready || rd_rsp_ready || rd_req_valid ||
                  rec_valid || filt_done_valid) begin
                $display("ERROR: %s: a port is open during reset", t.name);
                errors++;
              end
            end
            @(posedge clk);
            rst_n <= 1'b1;
          end
        end
      join
      repeat (20) @(posedge clk);
    end

    if (t.special == SpecialKill) begin
      if (filt_dones.size() != 1 || filt_dones[0].status != StatusAborted) begin
        $display("ERROR: %s: %0d dones, no ABORTED status", t.name, filt_dones.size());
        errors++;
      end
      if (eop_count != 0 || rec_valid) begin
        $display("ERROR: %s: records after the kill", t.name);
        errors++;
      end
    end else if (t.special == SpecialNone) begin
      if (filt_dones.size() != 1) begin
        $display("ERROR: %s: %0d filter dones", t.name, filt_dones.size());
        errors++;
      end else if (filt_dones[0].status != status || filt_dones[0].job != Job) begin
        $display("ERROR: %s: status %0d, expected %0d", t.name, filt_dones[0].status, status);
        errors++;
      end
      if (p.num_predicates == 0 && read_requests != 0) begin
        $display("ERROR: %s: %0d program reads without a program", t.name, read_requests);
        errors++;
      end
    end

    if (!p.check_only && t.special == SpecialNone) begin
      if (eop_count != 1) begin
        $display("ERROR: %s: %0d eop beats", t.name, eop_count);
        errors++;
      end
      if (lanes_seen.size() != expected_rows.size() * slot) begin
        $display("ERROR: %s: %0d records out, expected %0d", t.name, lanes_seen.size() / slot,
                 expected_rows.size());
        errors++;
      end else begin
        foreach (expected_rows[n]) begin
          longint id;
          id = 0;
          for (int b = 7; b >= 0; b--) id = (id << 8) | lanes_seen[n*slot+slot-8+b];
          if (id != row_ids[expected_rows[n]]) begin
            if (errors + monitor_errors + read_errors - start_errors < 5) begin
              $display("ERROR: %s: record %0d has row ID %0d, expected %0d", t.name, n, id,
                       row_ids[expected_rows[n]]);
            end
            errors++;
          end
        end
      end
      if (t.min_rate > 0.0 || t.report) begin
        rate = real'(p.rows) / real'(last_out - first_in + 1);
        $display("RATE %s: %0d rows in %0d cycles, %.2f rows a cycle", t.name, p.rows,
                 last_out - first_in + 1, rate);
        if (t.min_rate > 0.0 && rate < t.min_rate) begin
          $display("ERROR: %s: %.2f rows a cycle is below %.2f", t.name, rate, t.min_rate);
          errors++;
        end
      end
    end

    if (errors + monitor_errors + read_errors == start_errors) begin
      tests_passed++;
      $display("PASS %s (%0d of %0d rows kept)", t.name, expected_rows.size(), p.rows);
    end else begin
      tests_failed++;
      $display("FAIL %s", t.name);
    end
    repeat (3) @(posedge clk);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int seed;
    filt_cmd_valid = 1'b0;
    norm_cmd_valid = 1'b0;
    col_valid      = 1'b0;
    job_kill       = '0;
    filt_cmd       = '0;
    norm_cmd       = '0;
    col            = '0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    build_list();
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    foreach (tests[n]) run_pass(tests[n]);

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0 || errors + monitor_errors + read_errors != 0)
      $fatal(1, "filter tests failed");
    $finish;
  end

  initial begin
    #(2 * Watchdog);
    $display("ERROR: watchdog");
    $display("%0d passed, %0d failed", tests_passed, tests_failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
