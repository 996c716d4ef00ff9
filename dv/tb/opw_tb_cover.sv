// =============================================================================
// opw_tb_cover.sv : Functional coverage of commands and completions
// =============================================================================

module opw_tb_cover (
    input logic   clk_i,
    input logic   rst_ni,
    input longint ecc_single_reads_i,
    input longint ecc_double_reads_i
);

  import opw_tb_pkg::*;

  // ===========================================================================
  // Event fields
  // ===========================================================================

  localparam int EventCommand = 1;
  localparam int EventLaunch = 2;
  localparam int EventCompletion = 3;
  localparam int EventError = 4;
  localparam int EventAbort = 5;

  // Normalized key bytes in the bins of the test plan
  function automatic int length_bin(input int key_bytes);
    if (key_bytes <= 4) return 0;
    if (key_bytes <= 8) return 1;
    if (key_bytes <= 16) return 2;
    if (key_bytes <= 32) return 3;
    if (key_bytes <= 63) return 4;
    return 5;
  endfunction

  // ===========================================================================
  // Covergroups
  // ===========================================================================

  // MALFORMED_PACKET and BAD_DOORBELL never reach a completion record
  covergroup cg_outcome with function sample (int kind, int code);
    cp_kind: coverpoint kind {
      bins sort = {1}; bins partition = {2}; bins join_op = {3}; bins resume = {4};
      bins barrier_and = {5}; bins barrier_or = {6};
    }
    cp_code: coverpoint code {
      bins ok = {0}; bins suspended = {1}; bins invalid_descriptor = {2};
      bins memory_error = {3}; bins scratch_overflow = {4}; bins ecc_error = {5};
      bins aborted = {6}; bins barrier_failed = {8}; bins queue_error = {9};
    }
    x_kind_code: cross cp_kind, cp_code;
  endgroup

  covergroup cg_key with function sample (int kind, int descending, int nulls_last, int nullable);
    cp_kind: coverpoint kind {
      bins unsigned_int = {0}; bins signed_int = {1}; bins binary32 = {2}; bins binary64 = {3};
      bins string_key = {4};
    }
    cp_direction: coverpoint descending {bins ascending = {0}; bins descending = {1};}
    cp_nulls: coverpoint nulls_last {bins nulls_first = {0}; bins nulls_last = {1};}
    cp_nullable: coverpoint nullable {bins not_nullable = {0}; bins nullable = {1};}
    x_kind_direction_nulls: cross cp_kind, cp_direction, cp_nulls;
    x_kind_nullable: cross cp_kind, cp_nullable;
  endgroup

  covergroup cg_key_length with function sample (int op, int bin_index);
    cp_op: coverpoint op {bins sort = {1}; bins partition = {2}; bins join_op = {3};}
    cp_length: coverpoint bin_index {
      bins bytes_4 = {0}; bins bytes_5_8 = {1}; bins bytes_9_16 = {2}; bins bytes_17_32 = {3};
      bins bytes_33_63 = {4}; bins bytes_64_up = {5};
    }
    x_op_length: cross cp_op, cp_length;
  endgroup

  covergroup cg_join with function sample (int join_type, int placement, int bin_index);
    cp_type: coverpoint join_type {
      bins inner = {0}; bins left_outer = {1}; bins right_outer = {2}; bins semi = {3};
      bins anti = {4};
    }
    cp_placement: coverpoint placement {
      bins on_chip = {0}; bins chain_on_chip = {1}; bins chain_in_memory = {2};
      bins partitioned = {3};
    }
    cp_length: coverpoint bin_index {
      bins bytes_4 = {0}; bins bytes_5_8 = {1}; bins bytes_9_16 = {2}; bins bytes_17_32 = {3};
      bins bytes_33_63 = {4}; bins bytes_64_up = {5};
    }
    x_type_placement_length: cross cp_type, cp_placement, cp_length;
  endgroup

  covergroup cg_filter with function sample (int op, int kind, int list_size, int predicates);
    cp_op: coverpoint op {
      bins eq = {0}; bins lt = {1}; bins le = {2}; bins gt = {3}; bins ge = {4}; bins range = {5};
      bins in_list = {6};
    }
    cp_kind: coverpoint kind {
      bins unsigned_int = {0}; bins signed_int = {1}; bins binary32 = {2}; bins binary64 = {3};
      bins string_value = {4};
    }
    cp_list: coverpoint list_size {bins one = {1}; bins some = {[2 : 15]}; bins full = {16};}
    cp_predicates: coverpoint predicates {
      bins one = {1}; bins two_to_four = {[2 : 4]}; bins five_to_seven = {[5 : 7]};
      bins eight = {8};
    }
    x_op_kind_predicates: cross cp_op, cp_kind, cp_predicates;
    x_list_kind: cross cp_list, cp_kind;
  endgroup

  covergroup cg_barrier with function sample (int kind, int signals, int code);
    cp_kind: coverpoint kind {bins barrier_and = {5}; bins barrier_or = {6};}
    cp_signals: coverpoint signals {
      bins none = {0}; bins one = {1}; bins two = {2}; bins three = {3}; bins four = {4};
      bins five = {5};
    }
    cp_code: coverpoint code {
      bins ok = {0}; bins memory_error = {3}; bins aborted = {6}; bins barrier_failed = {8};
      bins queue_error = {9};
    }
    x_kind_signals_code: cross cp_kind, cp_signals, cp_code;
  endgroup

  // The barrier bit is sampled per packet kind, fences per scope
  covergroup cg_fence with function sample (int kind, int barrier, int acquire_scope, int release_scope);
    cp_kind: coverpoint kind {
      bins sort = {1}; bins partition = {2}; bins join_op = {3}; bins resume = {4};
      bins barrier_and = {5}; bins barrier_or = {6};
    }
    cp_barrier_bit: coverpoint barrier {bins clear = {0}; bins set = {1};}
    cp_acquire: coverpoint acquire_scope {bins scope[] = {[0 : 3]};}
    cp_release: coverpoint release_scope {bins scope[] = {[0 : 3]};}
    x_kind_barrier_bit: cross cp_kind, cp_barrier_bit;
    x_acquire_release: cross cp_acquire, cp_release;
  endgroup

  covergroup cg_suspend with function sample (int event_kind, int pass_kind);
    cp_event: coverpoint event_kind {bins suspended = {0}; bins resumed = {1};}
    cp_pass: coverpoint pass_kind {
      bins sort_merge = {1}; bins join_probe = {2}; bins join_unmatched = {3};
      bins private_pass = {0, [4 : $]};
    }
    x_event_pass: cross cp_event, cp_pass;
  endgroup

  covergroup cg_abort with function sample (int kind, int phase);
    cp_kind: coverpoint kind {
      bins sort = {1}; bins partition = {2}; bins join_op = {3}; bins resume = {4};
      bins barrier = {[5 : 6]};
    }
    cp_phase: coverpoint phase {
      bins setup = {0}; bins scan = {1}; bins scratch_write = {2}; bins scratch_read = {3};
      bins output_write = {4}; bins barrier_wait = {5};
    }
    x_kind_phase: cross cp_kind, cp_phase;
  endgroup

  covergroup cg_load with function sample (int queues, int jobs);
    cp_queues: coverpoint queues {bins one = {1}; bins few = {[2 : 8]}; bins many = {[9 : 63]}; bins all = {64};}
    cp_jobs: coverpoint jobs {bins one = {1}; bins some = {[2 : 15]}; bins full = {16};}
  endgroup

  covergroup cg_error with function sample (int client);
    cp_client: coverpoint client {
      bins packet_fetch = {0}; bins signal_read = {1}; bins descriptor = {2}; bins scan = {3};
      bins refill = {4}; bins chain = {5}; bins write = {6}; bins completion_record = {7};
    }
  endgroup

  covergroup cg_ecc with function sample (int bits);
    cp_bits: coverpoint bits {bins single_bit = {1}; bins double_bit = {2};}
  endgroup

  cg_outcome    outcome_cg = new;
  cg_key        key_cg = new;
  cg_key_length key_length_cg = new;
  cg_join       join_cg = new;
  cg_filter     filter_cg = new;
  cg_barrier    barrier_cg = new;
  cg_fence      fence_cg = new;
  cg_suspend    suspend_cg = new;
  cg_abort      abort_cg = new;
  cg_load       load_cg = new;
  cg_error      error_cg = new;
  cg_ecc        ecc_cg = new;

  // ===========================================================================
  // Sampling
  // ===========================================================================

  function automatic void sample_command(input bit [31:0] word[32]);
    int kind = int'(word[2]);
    int op = int'(word[6]);
    int predicates = int'(word[11]);
    fence_cg.sample(kind, int'(word[3]), int'(word[4]), int'(word[5]));
    if (kind < 1 || kind > 3) return;
    for (int k = 0; k < 4; k++) begin
      if (word[14+k][7]) begin
        key_cg.sample(int'(word[14+k][3:0]), int'(word[14+k][4]), int'(word[14+k][5]),
                      int'(word[14+k][6]));
      end
    end
    if (word[14][7]) key_length_cg.sample(op, length_bin(int'(word[8])));
    for (int i = 0; i < 8; i++) begin
      if (word[18+i][16]) begin
        filter_cg.sample(int'(word[18+i][3:0]), int'(word[18+i][7:4]),
                         word[18+i][3:0] == 6 ? int'(word[18+i][15:8]) : 0, predicates);
      end
    end
  endfunction

  function automatic void sample_completion(input bit [31:0] word[32]);
    int kind = int'(word[1]);
    int code = int'(word[2]);
    outcome_cg.sample(kind, code);
    if (kind >= 5) barrier_cg.sample(kind, int'(word[9]), code);
    if (word[10] != 0 && word[3] == 3 && kind != 4) begin
      join_cg.sample(int'(word[4]), int'(word[5]), length_bin(int'(word[6])));
    end
    if (code == CodeSuspended) suspend_cg.sample(0, int'(word[7]));
    if (kind == 4 && word[10] != 0) suspend_cg.sample(1, int'(word[8]));
  endfunction

  initial tb_cover_enable(1);

  always @(posedge clk_i) begin
    bit [1023:0] words;
    bit [  31:0] word   [32];
    while (tb_cover_next(words) != 0) begin
      foreach (word[i]) word[i] = words[32*i+:32];
      case (int'(word[0]))
        EventCommand:    sample_command(word);
        EventLaunch:     load_cg.sample(int'(word[1]), int'(word[2]));
        EventCompletion: sample_completion(word);
        EventError:      error_cg.sample(int'(word[1]));
        EventAbort:      abort_cg.sample(int'(word[1]), int'(word[2]));
        default:         ;
      endcase
    end
  end

  // Reads of a flipped scratchpad word, as counted by the fault injection
  longint single_seen = 0;
  longint double_seen = 0;

  always @(posedge clk_i) begin
    if (ecc_single_reads_i > single_seen) ecc_cg.sample(1);
    if (ecc_double_reads_i > double_seen) ecc_cg.sample(2);
    single_seen = ecc_single_reads_i;
    double_seen = ecc_double_reads_i;
  end

endmodule
