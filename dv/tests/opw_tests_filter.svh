  // =============================================================================
  // opw_tests_filter.svh : Filter predicates, lists and trees on every command
  // =============================================================================

  // =============================================================================
  // Shared steps
  // =============================================================================

  localparam longint Float32NegZero = 64'h8000_0000;
  localparam longint Float32Nan     = 64'hFFC0_0001;
  localparam longint Float32NegInf  = 64'hFF80_0000;
  localparam longint Float32MinusOne = 64'hBF80_0000;
  localparam longint Float32One     = 64'h3F80_0000;
  localparam longint Float64NegZero = 64'h8000_0000_0000_0000;
  localparam longint Float64Nan     = 64'hFFF8_0000_0000_0001;
  localparam longint Float64NegInf  = 64'hFFF0_0000_0000_0000;
  localparam longint Float64PosInf  = 64'h7FF0_0000_0000_0000;
  localparam longint Float64MinusOne = 64'hBFF0_0000_0000_0000;
  localparam longint Float64One     = 64'h3FF0_0000_0000_0000;

  // Raw values of the predicate's kind, normalized into constants
  task value_constants(input int pasid, input longint dst, input int kind, input int width,
                       input longint values[], input bit sorted);
    longint raw = tb_alloc(pasid, 1024);
    foreach (values[i]) tb_host_write(pasid, raw + 8 * i, values[i], width);
    tb_filter_constants(pasid, dst, raw, 8, values.size(), kind, width, sorted);
  endtask

  // Values of the given rows of a column, normalized into constants
  task row_constants(input int pasid, input longint dst, input column_t column, input int kind,
                     input int rows[], input bit sorted);
    longint raw = tb_alloc(pasid, 2048);
    foreach (rows[i]) begin
      for (int b = 0; b < column.width; b++) begin
        tb_host_write(pasid, raw + 64 * i + b,
                      tb_host_read(pasid, column.base + longint'(rows[i]) * column.stride + b, 1), 1);
      end
    end
    tb_filter_constants(pasid, dst, raw, 64, rows.size(), kind, column.width, sorted);
  endtask

  function automatic int op_constant_count(input int op);
    return op == OpIn ? 16 : op == OpRange ? 2 : 1;
  endfunction

  // Row values as constants: EQ row 5, the order operators row 7, RANGE rows 3
  // and 11, IN rows 0 to 15
  task op_row_constants(input int pasid, input longint dst, input column_t column, input int kind,
                        input int op);
    case (op)
      OpEq:    row_constants(pasid, dst, column, kind, '{5}, 0);
      OpRange: row_constants(pasid, dst, column, kind, '{3, 11}, 1);
      OpIn:    row_constants(pasid, dst, column, kind, '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12,
                                                         13, 14, 15}, 1);
      default: row_constants(pasid, dst, column, kind, '{7}, 0);
    endcase
  endtask

  // One predicate alone in its own program
  task single_predicate(input int pasid, input int column, input int kind, input int op,
                        input int flags, input int count, output longint filter_program);
    filter_program = new_program(pasid);
    write_predicate(pasid, filter_program, 0, column, kind, op, flags, count, 64);
  endtask

  task filtered_sort(input int q, input table_t table_value, input key_t keys[4],
                     input int num_keys, input longint filter_program, input int count,
                     input int tree, inout job_t jobs[$], inout int queue_of[$]);
    job_t job;
    int   index;
    int   pasid = ring_pasid[q];
    prepare_sort(pasid, table_value, keys, num_keys,
                 table_value.rows * (key_bytes(table_value, keys, num_keys) + 8), job);
    attach_filter(pasid, job, filter_program, count, tree);
    submit(q, job_packet(PktSort, 0, job), 1, index);
    jobs.push_back(job);
    queue_of.push_back(q);
  endtask

  task filtered_partition(input int q, input string name, input int bits, input int mode,
                          input longint filter_program, input int count, input int tree,
                          inout job_t jobs[$], inout int queue_of[$]);
    job_t job;
    int   index;
    prepare_partition_case(q, name, bits, mode, 200_000, job);
    attach_filter(ring_pasid[q], job, filter_program, count, tree);
    submit(q, job_packet(PktPartition, 0, job), 1, index);
    jobs.push_back(job);
    queue_of.push_back(q);
  endtask

  task filtered_join(input int q, input string build_name, input string probe_name,
                     input int join_type, input longint filter_program, input int count,
                     input int tree, inout job_t jobs[$], inout int queue_of[$]);
    job_t job;
    int   index;
    prepare_join(q, build_name, probe_name, join_type, 1 << 20, job);
    attach_filter(ring_pasid[q], job, filter_program, count, tree);
    submit(q, job_packet(PktJoin, 0, job), 1, index);
    jobs.push_back(job);
    queue_of.push_back(q);
  endtask

  task finish_jobs(input job_t jobs[$], input int queue_of[$]);
    foreach (jobs[i]) expect_done(queue_of[i], jobs[i], 0);
    drain();
  endtask

  // =============================================================================
  // Operators on every integer width
  // =============================================================================

  // Unsigned and signed columns of 1, 2, 4 and 8 bytes, two of them nullable
  // and one holding dates as signed 32-bit day numbers, columns 0 to 3
  // unsigned and 4 to 7 signed. The LT, GT and RANGE predicates are negated.
  task test_filter_int_ops(input int first_column);
    table_t table_value;
    key_t   keys[4];
    int     num_keys;
    job_t   jobs[$];
    int     queue_of[$];
    longint filter_program;
    int     kinds[8] = '{0, 0, 0, 0, 1, 1, 1, 1};
    setup_queues(8, 4, 1);
    load_table("filter_ints", 1, table_value, keys, num_keys);
    for (int column = first_column; column < first_column + 4; column++) begin
      for (int op = OpEq; op <= OpIn; op++) begin
        single_predicate(1, column, kinds[column], op, op % 2, op == OpIn ? 16 : 0,
                         filter_program);
        op_row_constants(1, filter_program + 64, table_value.column[column], kinds[column], op);
        filtered_sort(column, table_value, keys, num_keys, filter_program, 1, 0, jobs, queue_of);
      end
    end
    finish_jobs(jobs, queue_of);
  endtask

  // =============================================================================
  // Operators on float and string columns
  // =============================================================================

  // Float constants are -0.0, +0.0, a NaN with a payload, -Inf and +-1.0, and
  // strings are 8, 12 and 64 bytes long with shared prefixes
  task test_filter_float_string_ops();
    table_t table_value;
    key_t   keys[4];
    int     num_keys;
    job_t   jobs[$];
    int     queue_of[$];
    longint filter_program;
    int     kinds[5] = '{KindFloat32, KindFloat64, KindString, KindString, KindString};
    setup_queues(5, 4, 1);
    load_table("filter_mixed", 1, table_value, keys, num_keys);
    for (int column = 0; column < 5; column++) begin
      int  kind = kinds[column];
      int  width = table_value.column[column].width;
      bit  wide = kind == KindFloat64;
      for (int op = OpEq; op <= OpIn; op++) begin
        longint dst;
        single_predicate(1, column, kind, op, op % 2, op == OpIn ? 16 : 0, filter_program);
        dst = filter_program + 64;
        if (kind == KindString || op == OpLt || op == OpIn) begin
          op_row_constants(1, dst, table_value.column[column], kind, op);
        end else begin
          case (op)
            OpEq:    value_constants(1, dst, kind, width, '{wide ? Float64NegZero : Float32NegZero}, 0);
            OpLe:    value_constants(1, dst, kind, width, '{0}, 0);
            OpGt:    value_constants(1, dst, kind, width, '{wide ? Float64Nan : Float32Nan}, 0);
            OpGe:    value_constants(1, dst, kind, width, '{wide ? Float64NegInf : Float32NegInf}, 0);
            default: value_constants(1, dst, kind, width, '{wide ? Float64MinusOne : Float32MinusOne,
                                                            wide ? Float64One : Float32One}, 1);
          endcase
        end
        filtered_sort(column, table_value, keys, num_keys, filter_program, 1, 0, jobs, queue_of);
      end
    end
    finish_jobs(jobs, queue_of);
  endtask

  // =============================================================================
  // In-lists
  // =============================================================================

  // Lists of 1, 2, 15 and 16 constants. Integer lists take every second or
  // sixth value of the column, so rows hit both ends of a list and fall
  // between its constants.
  task test_filter_in_lists();
    table_t ints;
    table_t mixed;
    key_t   int_keys[4];
    key_t   mixed_keys[4];
    int     int_num_keys;
    int     mixed_num_keys;
    job_t   jobs[$];
    int     queue_of[$];
    longint filter_program;
    longint even[] = new[16];
    longint odd[] = new[15];
    longint dates16[] = new[16];
    longint dates15[] = new[15];
    longint floats[] = '{Float64NegInf, Float64MinusOne, Float64NegZero, 0, Float64One,
                           Float64PosInf, 64'h7FF8_0000_0000_0000, Float64Nan,
                           64'h4000_0000_0000_0000, 64'hC000_0000_0000_0000,
                           64'h4049_0000_0000_0000, 64'hC049_0000_0000_0000,
                           64'h3FE0_0000_0000_0000, 64'hBFE0_0000_0000_0000,
                           64'h4059_0000_0000_0000, 64'hC059_0000_0000_0000};
    int     rows16[] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15};
    int     rows15[] = '{16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30};
    int     string_columns[2] = '{2, 4};
    setup_queues(4, 4, 1);
    load_table("filter_ints", 1, ints, int_keys, int_num_keys);
    load_table("filter_mixed", 1, mixed, mixed_keys, mixed_num_keys);
    for (int i = 0; i < 16; i++) even[i] = 2 * i;
    for (int i = 0; i < 15; i++) odd[i] = 2 * i + 3;
    for (int i = 0; i < 16; i++) dates16[i] = 6 * i - 45;
    for (int i = 0; i < 15; i++) dates15[i] = 6 * i - 42;

    // Unsigned bytes 0 to 39
    single_predicate(1, 0, KindUnsigned, OpIn, 0, 1, filter_program);
    value_constants(1, filter_program + 64, KindUnsigned, 1, '{39}, 1);
    filtered_sort(0, ints, int_keys, int_num_keys, filter_program, 1, 0, jobs, queue_of);
    single_predicate(1, 0, KindUnsigned, OpIn, 0, 2, filter_program);
    value_constants(1, filter_program + 64, KindUnsigned, 1, '{7, 9}, 1);
    filtered_sort(0, ints, int_keys, int_num_keys, filter_program, 1, 0, jobs, queue_of);
    single_predicate(1, 0, KindUnsigned, OpIn, 0, 15, filter_program);
    value_constants(1, filter_program + 64, KindUnsigned, 1, odd, 1);
    filtered_sort(0, ints, int_keys, int_num_keys, filter_program, 1, 0, jobs, queue_of);
    single_predicate(1, 0, KindUnsigned, OpIn, 0, 16, filter_program);
    value_constants(1, filter_program + 64, KindUnsigned, 1, even, 1);
    filtered_sort(0, ints, int_keys, int_num_keys, filter_program, 1, 0, jobs, queue_of);
    single_predicate(1, 0, KindUnsigned, OpIn, 1, 16, filter_program);
    value_constants(1, filter_program + 64, KindUnsigned, 1, even, 1);
    filtered_sort(0, ints, int_keys, int_num_keys, filter_program, 1, 0, jobs, queue_of);

    // Nullable 16-bit column, plain and negated
    single_predicate(1, 1, KindUnsigned, OpIn, 0, 16, filter_program);
    value_constants(1, filter_program + 64, KindUnsigned, 2, even, 1);
    filtered_sort(0, ints, int_keys, int_num_keys, filter_program, 1, 0, jobs, queue_of);
    single_predicate(1, 1, KindUnsigned, OpIn, 1, 15, filter_program);
    value_constants(1, filter_program + 64, KindUnsigned, 2, odd, 1);
    filtered_sort(0, ints, int_keys, int_num_keys, filter_program, 1, 0, jobs, queue_of);

    // Dates from -48 to 48 days
    single_predicate(1, 6, KindSigned, OpIn, 0, 1, filter_program);
    value_constants(1, filter_program + 64, KindSigned, 4, '{-48}, 1);
    filtered_sort(1, ints, int_keys, int_num_keys, filter_program, 1, 0, jobs, queue_of);
    single_predicate(1, 6, KindSigned, OpIn, 0, 2, filter_program);
    value_constants(1, filter_program + 64, KindSigned, 4, '{-1, 1}, 1);
    filtered_sort(1, ints, int_keys, int_num_keys, filter_program, 1, 0, jobs, queue_of);
    single_predicate(1, 6, KindSigned, OpIn, 0, 15, filter_program);
    value_constants(1, filter_program + 64, KindSigned, 4, dates15, 1);
    filtered_sort(1, ints, int_keys, int_num_keys, filter_program, 1, 0, jobs, queue_of);
    single_predicate(1, 6, KindSigned, OpIn, 0, 16, filter_program);
    value_constants(1, filter_program + 64, KindSigned, 4, dates16, 1);
    filtered_sort(1, ints, int_keys, int_num_keys, filter_program, 1, 0, jobs, queue_of);

    // Signed 64-bit values of the table's own rows
    single_predicate(1, 7, KindSigned, OpIn, 0, 1, filter_program);
    row_constants(1, filter_program + 64, ints.column[7], KindSigned, '{50}, 1);
    filtered_sort(1, ints, int_keys, int_num_keys, filter_program, 1, 0, jobs, queue_of);
    single_predicate(1, 7, KindSigned, OpIn, 0, 2, filter_program);
    row_constants(1, filter_program + 64, ints.column[7], KindSigned, '{40, 41}, 1);
    filtered_sort(1, ints, int_keys, int_num_keys, filter_program, 1, 0, jobs, queue_of);
    single_predicate(1, 7, KindSigned, OpIn, 0, 15, filter_program);
    row_constants(1, filter_program + 64, ints.column[7], KindSigned, rows15, 1);
    filtered_sort(1, ints, int_keys, int_num_keys, filter_program, 1, 0, jobs, queue_of);
    single_predicate(1, 7, KindSigned, OpIn, 0, 16, filter_program);
    row_constants(1, filter_program + 64, ints.column[7], KindSigned, rows16, 1);
    filtered_sort(1, ints, int_keys, int_num_keys, filter_program, 1, 0, jobs, queue_of);

    // Strings of 8 and 64 bytes
    foreach (string_columns[s]) begin
      int column = string_columns[s];
      single_predicate(1, column, KindString, OpIn, 0, 1, filter_program);
      row_constants(1, filter_program + 64, mixed.column[column], KindString, '{33}, 1);
      filtered_sort(2 + s, mixed, mixed_keys, mixed_num_keys, filter_program, 1, 0, jobs, queue_of);
      single_predicate(1, column, KindString, OpIn, 0, 2, filter_program);
      row_constants(1, filter_program + 64, mixed.column[column], KindString, '{31, 32}, 1);
      filtered_sort(2 + s, mixed, mixed_keys, mixed_num_keys, filter_program, 1, 0, jobs, queue_of);
      single_predicate(1, column, KindString, OpIn, 0, 15, filter_program);
      row_constants(1, filter_program + 64, mixed.column[column], KindString, rows15, 1);
      filtered_sort(2 + s, mixed, mixed_keys, mixed_num_keys, filter_program, 1, 0, jobs, queue_of);
      single_predicate(1, column, KindString, OpIn, 0, 16, filter_program);
      row_constants(1, filter_program + 64, mixed.column[column], KindString, rows16, 1);
      filtered_sort(2 + s, mixed, mixed_keys, mixed_num_keys, filter_program, 1, 0, jobs, queue_of);
    end

    // Floats: both NaNs and both zeros fold into one constant each
    single_predicate(1, 1, KindFloat64, OpIn, 0, 16, filter_program);
    value_constants(1, filter_program + 64, KindFloat64, 8, floats, 1);
    filtered_sort(2, mixed, mixed_keys, mixed_num_keys, filter_program, 1, 0, jobs, queue_of);
    single_predicate(1, 1, KindFloat64, OpIn, 0, 15, filter_program);
    row_constants(1, filter_program + 64, mixed.column[1], KindFloat64, rows15, 1);
    filtered_sort(2, mixed, mixed_keys, mixed_num_keys, filter_program, 1, 0, jobs, queue_of);
    single_predicate(1, 0, KindFloat32, OpIn, 0, 2, filter_program);
    value_constants(1, filter_program + 64, KindFloat32, 4, '{Float32NegZero, Float32Nan}, 1);
    filtered_sort(3, mixed, mixed_keys, mixed_num_keys, filter_program, 1, 0, jobs, queue_of);
    finish_jobs(jobs, queue_of);
  endtask

  // =============================================================================
  // Rows rejected at the edges of a beat
  // =============================================================================

  // A 4-byte column holds the row index modulo 16, so a 64-byte beat holds
  // values 0 to 15. The programs reject the first and last row of every beat
  // or of every group of four rows, or keep only those rows.
  task edge_programs(input int pasid, input int table_flag, input int kind, input longint offset,
                     output longint programs[4]);
    longint ends[] = new[8];
    for (int i = 0; i < 4; i++) begin
      ends[2 * i] = 4 * i + offset;
      ends[2 * i + 1] = 4 * i + 3 + offset;
    end
    for (int i = 0; i < 4; i++) programs[i] = new_program(pasid);
    write_predicate(pasid, programs[0], 0, 1, kind, OpRange, table_flag, 0, 64);
    value_constants(pasid, programs[0] + 64, kind, 4, '{1 + offset, 14 + offset}, 1);
    write_predicate(pasid, programs[1], 0, 1, kind, OpIn, table_flag, 2, 64);
    value_constants(pasid, programs[1] + 64, kind, 4, '{offset, 15 + offset}, 1);
    write_predicate(pasid, programs[2], 0, 1, kind, OpIn, table_flag | 1, 8, 64);
    value_constants(pasid, programs[2] + 64, kind, 4, ends, 1);
    write_predicate(pasid, programs[3], 0, 1, kind, OpIn, table_flag, 8, 64);
    value_constants(pasid, programs[3] + 64, kind, 4, ends, 1);
  endtask

  task test_filter_beat_edges();
    table_t ints;
    table_t mixed;
    key_t   int_keys[4];
    key_t   mixed_keys[4];
    int     int_num_keys;
    int     mixed_num_keys;
    job_t   jobs[$];
    int     queue_of[$];
    longint programs[4];
    longint join_programs[4];
    longint filter_program;
    longint wide_ends[] = new[16];
    setup_queues(4, 4, 1);
    load_table("filter_ints", 1, ints, int_keys, int_num_keys);
    load_table("filter_mixed", 1, mixed, mixed_keys, mixed_num_keys);

    // SORT on the 4-byte column, predicate column 1 is rewritten to column 2
    edge_programs(1, 0, KindUnsigned, 0, programs);
    foreach (programs[i]) begin
      tb_host_write(1, programs[i], 2, 1);
      filtered_sort(0, ints, int_keys, int_num_keys, programs[i], 1, 0, jobs, queue_of);
    end

    // 8-byte column of the row index modulo 64, eight rows a beat
    for (int i = 0; i < 8; i++) begin
      wide_ends[2 * i] = 8 * i;
      wide_ends[2 * i + 1] = 8 * i + 7;
    end
    single_predicate(1, 5, KindUnsigned, OpIn, 1, 16, filter_program);
    value_constants(1, filter_program + 64, KindUnsigned, 8, wide_ends, 1);
    filtered_sort(1, mixed, mixed_keys, mixed_num_keys, filter_program, 1, 0, jobs, queue_of);
    single_predicate(1, 5, KindUnsigned, OpRange, 0, 0, filter_program);
    value_constants(1, filter_program + 64, KindUnsigned, 8, '{1, 62}, 1);
    filtered_sort(1, mixed, mixed_keys, mixed_num_keys, filter_program, 1, 0, jobs, queue_of);

    // PARTITION in radix and hash mode
    filtered_partition(2, "filter_ints", 4, 0, programs[0], 1, 0, jobs, queue_of);
    filtered_partition(2, "filter_ints", 6, 1, programs[2], 1, 0, jobs, queue_of);
    filtered_partition(2, "filter_ints", 3, 1, programs[1], 1, 0, jobs, queue_of);

    // JOIN on signed values -8 to 7, both sides at once
    edge_programs(1, 0, KindSigned, -8, join_programs);
    edge_programs(1, 2, KindSigned, -8, programs);
    foreach (programs[i]) begin
      for (int b = 0; b < 8; b++) begin
        tb_host_write(1, join_programs[i] + 8 + b, tb_host_read(1, programs[i] + b, 1), 1);
      end
      tb_host_write(1, join_programs[i] + 14, 128, 2);
      for (int b = 0; b < 128; b++) begin
        tb_host_write(1, join_programs[i] + 128 + b, tb_host_read(1, programs[i] + 64 + b, 1), 1);
      end
    end
    for (int t = 0; t < 5; t++) begin
      filtered_join(3, "filter_join_build", "filter_join_probe", t, join_programs[0], 2, 0, jobs,
                    queue_of);
      filtered_join(3, "filter_join_build", "filter_join_probe", t, join_programs[2], 2, 0, jobs,
                    queue_of);
    end
    finish_jobs(jobs, queue_of);
  endtask

  // =============================================================================
  // AND/OR trees of eight predicates
  // =============================================================================

  // One predicate on each column of the integer table, then the same program
  // under several tree shapes and with fewer predicates present
  task eight_predicates(input int pasid, input table_t table_value, input longint filter_program);
    int kinds[8] = '{0, 0, 0, 0, 1, 1, 1, 1};
    int ops  [8] = '{OpLt, OpGe, OpIn, OpGt, OpLe, OpEq, OpRange, OpLt};
    int flags[8] = '{0, 0, 0, 0, 0, 1, 0, 1};
    for (int p = 0; p < 8; p++) begin
      longint dst = filter_program + 64 + 64 * p;
      write_predicate(pasid, filter_program, p, p, kinds[p], ops[p], flags[p],
                      ops[p] == OpIn ? 8 : 0, 64 + 64 * p);
      case (p)
        0: row_constants(pasid, dst, table_value.column[0], 0, '{7}, 0);
        1: row_constants(pasid, dst, table_value.column[1], 0, '{3}, 0);
        2: value_constants(pasid, dst, 0, 4, '{1, 2, 5, 6, 9, 10, 13, 14}, 1);
        3: row_constants(pasid, dst, table_value.column[3], 0, '{9}, 0);
        4: row_constants(pasid, dst, table_value.column[4], 1, '{2}, 0);
        5: row_constants(pasid, dst, table_value.column[5], 1, '{4}, 0);
        6: row_constants(pasid, dst, table_value.column[6], 1, '{10, 30}, 1);
        default: row_constants(pasid, dst, table_value.column[7], 1, '{11}, 0);
      endcase
    end
  endtask

  task test_filter_trees();
    table_t table_value;
    key_t   keys[4];
    int     num_keys;
    job_t   jobs[$];
    int     queue_of[$];
    longint filter_program;
    int     trees [9] = '{8'h00, 8'h7F, 8'h0F, 8'h70, 8'h55, 8'h2A, 8'h19, 8'h66, 8'hB3};
    int     counts[6] = '{2, 3, 4, 5, 6, 7};
    int     partial_trees[6] = '{8'h01, 8'h02, 8'h13, 8'h36, 8'h4B, 8'h25};
    setup_queues(3, 4, 1);
    load_table("filter_ints", 1, table_value, keys, num_keys);
    filter_program = new_program(1);
    eight_predicates(1, table_value, filter_program);
    foreach (trees[i]) begin
      filtered_sort(i % 2, table_value, keys, num_keys, filter_program, 8, trees[i], jobs,
                    queue_of);
    end
    foreach (counts[i]) begin
      filtered_sort(2, table_value, keys, num_keys, filter_program, counts[i], partial_trees[i],
                    jobs, queue_of);
    end
    finish_jobs(jobs, queue_of);
  endtask

  // =============================================================================
  // All, none and a tree on every command
  // =============================================================================

  // Programs for a JOIN: build side rejected whole, probe side rejected whole,
  // nothing rejected, and eight predicates that alternate between the sides
  task join_programs(input int pasid, input table_t build, input table_t probe,
                     output longint programs[4]);
    foreach (programs[i]) programs[i] = new_program(pasid);
    write_predicate(pasid, programs[0], 0, 0, KindUnsigned, OpLt, 0, 0, 64);
    write_predicate(pasid, programs[1], 0, 0, KindUnsigned, OpLt, 2, 0, 64);
    write_predicate(pasid, programs[2], 0, 0, KindUnsigned, OpGe, 0, 0, 64);
    write_predicate(pasid, programs[2], 1, 0, KindUnsigned, OpGe, 2, 0, 64);

    write_predicate(pasid, programs[3], 0, 2, KindFloat64, OpGe, 0, 0, 64);
    value_constants(pasid, programs[3] + 64, KindFloat64, 8, '{Float64NegZero}, 0);
    write_predicate(pasid, programs[3], 1, 2, KindFloat64, OpLt, 2, 0, 72);
    value_constants(pasid, programs[3] + 72, KindFloat64, 8, '{Float64One}, 0);
    write_predicate(pasid, programs[3], 2, 3, KindString, OpLe, 0, 0, 80);
    row_constants(pasid, programs[3] + 80, build.column[3], KindString, '{5}, 0);
    write_predicate(pasid, programs[3], 3, 3, KindString, OpGt, 2, 0, 96);
    row_constants(pasid, programs[3] + 96, probe.column[3], KindString, '{5}, 0);
    write_predicate(pasid, programs[3], 4, 1, KindSigned, OpIn, 0, 4, 112);
    value_constants(pasid, programs[3] + 112, KindSigned, 4, '{-8, -1, 0, 7}, 1);
    write_predicate(pasid, programs[3], 5, 1, KindSigned, OpRange, 2, 0, 144);
    value_constants(pasid, programs[3] + 144, KindSigned, 4, '{-4, 4}, 1);
    write_predicate(pasid, programs[3], 6, 0, KindUnsigned, OpLt, 0, 0, 160);
    value_constants(pasid, programs[3] + 160, KindUnsigned, 8, '{60}, 0);
    write_predicate(pasid, programs[3], 7, 0, KindUnsigned, OpGe, 3, 0, 168);
    value_constants(pasid, programs[3] + 168, KindUnsigned, 8, '{20}, 0);
  endtask

  task test_filter_commands();
    table_t ints;
    table_t build;
    table_t probe;
    key_t   keys[4];
    key_t   other_keys[4];
    int     num_keys;
    int     other_num_keys;
    job_t   jobs[$];
    int     queue_of[$];
    longint none_pass;
    longint all_pass;
    longint tree_program;
    longint programs[4];
    int     join_counts[4] = '{1, 1, 2, 8};
    int     join_trees [4] = '{8'h00, 8'h00, 8'h00, 8'h33};
    setup_queues(4, 4, 1);
    load_table("filter_ints", 1, ints, keys, num_keys);

    // Nothing passes a 64-bit value below 0, everything passes a byte at most 255
    single_predicate(1, 3, KindUnsigned, OpLt, 0, 0, none_pass);
    single_predicate(1, 0, KindUnsigned, OpLe, 0, 0, all_pass);
    value_constants(1, all_pass + 64, KindUnsigned, 1, '{255}, 0);
    tree_program = new_program(1);
    eight_predicates(1, ints, tree_program);

    filtered_sort(0, ints, keys, num_keys, none_pass, 1, 0, jobs, queue_of);
    filtered_sort(0, ints, keys, num_keys, all_pass, 1, 0, jobs, queue_of);
    filtered_partition(1, "filter_ints", 4, 0, none_pass, 1, 0, jobs, queue_of);
    filtered_partition(1, "filter_ints", 4, 0, all_pass, 1, 0, jobs, queue_of);
    filtered_partition(1, "filter_ints", 4, 0, tree_program, 8, 8'h2A, jobs, queue_of);
    filtered_partition(1, "filter_ints", 7, 1, none_pass, 1, 0, jobs, queue_of);
    filtered_partition(1, "filter_ints", 7, 1, all_pass, 1, 0, jobs, queue_of);
    filtered_partition(1, "filter_ints", 7, 1, tree_program, 8, 8'h55, jobs, queue_of);

    load_table("filter_join_build", 1, build, other_keys, other_num_keys);
    load_table("filter_join_probe", 1, probe, other_keys, other_num_keys);
    join_programs(1, build, probe, programs);
    for (int t = 0; t < 5; t++) begin
      foreach (programs[i]) begin
        filtered_join(2 + t % 2, "filter_join_build", "filter_join_probe", t, programs[i],
                      join_counts[i], join_trees[i], jobs, queue_of);
      end
    end
    finish_jobs(jobs, queue_of);
  endtask
