// =============================================================================
// opw_sched_plan.sv : Descriptor check and SORT pass plan
// =============================================================================

module opw_sched_plan
  import opw_pkg::*;
  import opw_sched_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg
) (
    input  logic                            clk_i,
    input  logic                            rst_sync_ni,
    input  logic                            start_i,
    input  logic                            recount_i,      // runs of rows_i only
    input  logic        [             63:0] rows_i,         // records that form the runs
    input  pkt_type_e                       kind_i,         // packet type
    input  logic                            resume_i,
    input  logic        [             31:0] cont_pass_i,    // from the continuation
    input  logic        [RunLevelWidth-1:0] cont_level_i,
    // Descriptor beats come whole and only the checked fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  desc_job_t                       job_i,
    input  desc_table_t                     table_i,
    input  desc_cols_t  [              1:0] cols_i,
    input  desc_table_t                     probe_table_i,
    input  desc_cols_t  [              1:0] probe_cols_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output plan_t                           plan_o,
    output logic                            done_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned TotalSegments = SpmBanks * Cfg.SpmBankLines / SpmSegLines;
  localparam int unsigned NarrowRunGenSegments = rungen_area_segments(TotalSegments, 1'b0);
  localparam int unsigned WideRunGenSegments = rungen_area_segments(TotalSegments, 1'b1);
  localparam int unsigned DivSteps = 64;
  localparam int unsigned MaxSegClass = $clog2(TotalSegments);

  typedef enum logic [2:0] {
    PlanIdle,
    PlanCheck,
    PlanDivide,
    PlanArea,
    PlanWeight,
    PlanResume,
    PlanDone
  } plan_state_e;

  plan_state_e state_q;

  // ===========================================================================
  // Per-key checks
  // ===========================================================================

  logic [MaxKeyCols-1:0] key_used;
  logic [MaxKeyCols-1:0] key_ok;
  logic [MaxKeyCols-1:0] probe_ok;
  logic [MaxKeyCols-1:0][7:0] key_encoded;
  logic is_join;

  assign is_join = (job_i.op == PktJoin);

  // Check 5 of a column used by a key, reading only the fields it checks
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic column_ok(desc_table_t tbl, desc_cols_t [1:0] cols, logic [7:0] column,
                                     key_def_t key);
    col_shape_t       shape;
    col_addr_t        addr;
    logic       [6:0] align_mask;
    shape      = tbl.shape[column[2:0]];
    addr       = cols[column[2]].col[column[1:0]];
    align_mask = (key.kind == KeyString) ? 7'd0 : 7'(key.width - 8'd1);
    return (column < tbl.num_columns) && (shape.width == key.width) &&
        (shape.stride >= 16'(key.width)) && ((addr.base[6:0] & align_mask) == '0) &&
        ((shape.stride[6:0] & align_mask) == '0) && !(shape.has_nulls && addr.null_bitmap == '0);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int k = 0; k < MaxKeyCols; k++) begin
      probe_ok[k] = column_ok(probe_table_i, probe_cols_i, job_i.key[k].probe_column, job_i.key[k]);
    end
  end

  always_comb begin
    for (int k = 0; k < MaxKeyCols; k++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      key_def_t         key;
      col_shape_t       shape;
      addr_t            base;
      addr_t            null_bitmap;
      /* verilator lint_on UNUSEDSIGNAL */
      logic             width_ok;
      logic             numeric;
      logic       [6:0] align_mask;

      key         = job_i.key[k];
      shape       = table_i.shape[key.column[2:0]];
      base        = cols_i[key.column[2]].col[key.column[1:0]].base;
      null_bitmap = cols_i[key.column[2]].col[key.column[1:0]].null_bitmap;

      unique case (key.kind)
        KeyUint, KeySint: begin
          width_ok = (key.width == 8'd1) || (key.width == 8'd2) || (key.width == 8'd4) ||
              (key.width == 8'd8);
          numeric = 1'b1;
        end
        KeyFloat32: begin
          width_ok = (key.width == 8'd4);
          numeric  = 1'b1;
        end
        KeyFloat64: begin
          width_ok = (key.width == 8'd8);
          numeric  = 1'b1;
        end
        KeyString: begin
          width_ok = (key.width >= 8'd1) && (key.width <= 8'd64);
          numeric  = 1'b0;
        end
        default: begin
          width_ok = 1'b0;
          numeric  = 1'b0;
        end
      endcase

      align_mask = numeric ? 7'(key.width - 8'd1) : 7'd0;

      key_used[k] = (3'(k) < job_i.num_keys[2:0]);
      key_encoded[k] = key.width + 8'(shape.has_nulls ||
          is_join && probe_table_i.shape[key.probe_column[2:0]].has_nulls);
      key_ok[k] = width_ok && (key.column < table_i.num_columns) && (shape.width == key.width) &&
          (shape.stride >= 16'(key.width)) && ((base[6:0] & align_mask) == '0) &&
          ((shape.stride[6:0] & align_mask) == '0) && !(shape.has_nulls && null_bitmap == '0);
    end
  end

  logic [8:0] key_bytes;
  logic       op_ok;
  logic       desc_ok;

  always_comb begin
    key_bytes = '0;
    for (int k = 0; k < MaxKeyCols; k++) begin
      if (key_used[k]) key_bytes = key_bytes + 9'(key_encoded[k]);
    end

    if (resume_i) begin
      op_ok = (job_i.op == PktSort) || (job_i.op == PktPartition) || (job_i.op == PktJoin);
    end else begin
      op_ok = (job_i.op == kind_i);
    end

    desc_ok = op_ok && (job_i.num_keys >= 8'd1) && (job_i.num_keys <= 8'(MaxKeyCols)) &&
        (table_i.num_columns >= 8'd1) && (table_i.num_columns <= 8'(MaxColumns)) &&
        (&(key_ok | ~key_used)) && (key_bytes >= 9'd4) && (key_bytes <= 9'(MaxKeyBytes)) &&
        (job_i.partition_bits <= 8'd10) && (job_i.partition_mode <= 8'd1) &&
        (job_i.join_type <= JoinAnti) && (table_i.rowid_list[2:0] == '0) &&
        (job_i.scratch_base[5:0] == '0) && (job_i.num_predicates <= 8'(MaxPredicates)) &&
        ((job_i.num_predicates == '0) ||
         ((job_i.filter_addr != '0) && (job_i.filter_addr[5:0] == '0))) &&
        (!is_join || (probe_table_i.num_columns >= 8'd1) &&
         (probe_table_i.num_columns <= 8'(MaxColumns)) &&
         (probe_table_i.rowid_list[2:0] == '0) && (&(probe_ok | ~key_used)));
  end

  // ===========================================================================
  // Record shape
  // ===========================================================================

  // Slot multiple u = S/16 and the blocks a run, 0 where the scratchpad
  // cannot hold the run-generation areas of one block
  logic [8:0] key_padded;
  logic [2:0] slot_units;
  logic [5:0] blocks;

  always_comb begin
    key_padded = (key_bytes + 9'd7) & ~9'd7;
    slot_units = 3'((key_padded + 9'd8 + 9'd15) >> 4);
    unique case (slot_units)
      3'd1:    blocks = 6'(run_blocks(TotalSegments, 1));
      3'd2:    blocks = 6'(run_blocks(TotalSegments, 2));
      3'd3:    blocks = 6'(run_blocks(TotalSegments, 3));
      3'd4:    blocks = 6'(run_blocks(TotalSegments, 4));
      default: blocks = 6'(run_blocks(TotalSegments, 5));
    endcase
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  logic [63:0] dividend_q;
  logic [6:0] remainder_q;
  logic [6:0] remainder_shift;
  logic [63:0] quotient_q;
  logic [6:0] step_q;
  logic [63:0] runs_q;
  logic [63:0] times_units_q;
  logic [63:0] required_q;
  logic [63:0] level_runs;
  logic [63:0] level_round;
  logic [7:0] level_shift;
  logic [63:0] weight_q;
  logic [63:0] probe_low_q;
  logic [63:0] probe_high_q;
  logic [63:0] probe_bytes_q;
  logic [63:0] split_q;
  logic [SegClassWidth-1:0] join_class;
  logic [SegClassWidth-1:0] partition_class;

  assign remainder_shift = {remainder_q[5:0], dividend_q[63]};
  assign level_shift     = 8'(cont_level_i) * 8'd5;
  assign level_round     = (64'd1 << level_shift) - 64'd1;
  assign level_runs      = (runs_q + level_round) >> level_shift;

  // pass_kind checks of a RESUME, registered a state ahead of their use
  // because the level shift would otherwise end on the status flops
  logic refused;
  logic refused_q;

  always_comb begin
    unique case (job_i.op)
      PktPartition: refused = (cont_pass_i != ContPassPartition);
      PktJoin:      refused = !(cont_pass_i inside {ContPassProbe, ContPassUnmatched});
      default: begin
        if (cont_pass_i == ContPassRunGen) begin
          refused = (runs_q > 64'd1);
        end else if (cont_pass_i == ContPassMerge) begin
          // A filtered SORT can be left with one run to merge
          refused = (level_runs == '0 || level_runs > 64'd32 || level_shift >= 8'd64);
        end else begin
          refused = 1'b1;
        end
      end
    endcase
    refused &= resume_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= PlanIdle;
      plan_o    <= '0;
      done_o    <= 1'b0;
      step_q    <= '0;
      runs_q    <= '0;
      refused_q <= 1'b0;
    end else begin
      done_o <= 1'b0;
      unique case (state_q)
        PlanIdle: begin
          if (start_i) state_q <= PlanCheck;
        end

        // Check, shape and run count setup
        PlanCheck: begin
          if (!recount_i) begin
            plan_o                  <= '0;
            plan_o.status           <= desc_ok ? StatusOk : StatusInvalidDescriptor;
            plan_o.op               <= job_i.op;
            plan_o.filtered         <= (job_i.num_predicates != '0);
            plan_o.shape.key_bytes  <= key_bytes[7:0];
            plan_o.shape.slot_bytes <= {1'b0, slot_units, 4'd0};
            plan_o.out_bytes        <= key_bytes[7:0] + 8'd8;
            plan_o.blocks           <= blocks;
            plan_o.wide_rungen      <= (slot_units >= 3'd4);
          end
          step_q  <= '0;
          state_q <= desc_ok ? PlanDivide : PlanDone;
        end

        // Runs = ceil(ceil(N / 1024) / B), one quotient bit a cycle
        PlanDivide: begin
          step_q <= step_q + 7'd1;
          if (step_q == 7'(DivSteps)) begin
            runs_q  <= quotient_q + 64'(remainder_q != '0);
            state_q <= PlanArea;
          end
        end

        PlanArea: begin
          plan_o.runs <= runs_q;
          if (!recount_i) plan_o.area_bytes <= times_units_q << 4;
          state_q <= recount_i ? PlanDone : PlanWeight;
        end

        PlanWeight: begin
          refused_q <= refused;
          state_q   <= PlanResume;
        end

        PlanResume: begin
          unique case (job_i.op)
            PktPartition: begin
              plan_o.seg_class <= partition_class;
            end

            // A build side above C is partitioned in the scratch region
            PktJoin: begin
              plan_o.seg_class <= join_class;
              plan_o.capacity  <= join_capacity(weight_units(plan_o.shape), MaxSegClass);
              if (weight_q > 64'(TotalSegments) * 64'(SegWeightBytes)) begin
                plan_o.split <= 1'b1;
                if (split_q > job_i.scratch_size) plan_o.status <= StatusScratchOverflow;
              end else if (required_q > job_i.scratch_size) begin
                plan_o.status <= StatusScratchOverflow;
              end
            end

            default: begin
              if ((runs_q <= 64'd1) ? 1'b0 : (runs_q <= 64'd32) ?
                  (required_q > job_i.scratch_size) :
                  ({required_q, 1'b0} > {1'b0, job_i.scratch_size})) begin
                plan_o.status <= StatusScratchOverflow;
              end
              if (plan_o.blocks == '0 ||
                  (plan_o.wide_rungen ? WideRunGenSegments : NarrowRunGenSegments) >
                  TotalSegments) begin
                plan_o.status <= StatusScratchOverflow;
              end
            end
          endcase

          // A refused continuation ends the RESUME whatever else was found
          if (refused_q) begin
            plan_o.status       <= StatusInvalidDescriptor;
            plan_o.cont_refused <= 1'b1;
          end
          state_q <= PlanDone;
        end

        PlanDone: begin
          done_o  <= 1'b1;
          state_q <= PlanIdle;
        end

        default: state_q <= PlanIdle;
      endcase
    end
  end

  // Divider and area datapath. The slot multiple is registered in the check
  // step and the row products start a step later, to keep the key sum off
  // the 64-bit adds.
  logic [2:0] slot_units_q;

  always_ff @(posedge clk_i) begin
    if (state_q == PlanCheck) begin
      slot_units_q <= slot_units;
      dividend_q   <= (rows_i >> 10) + 64'(rows_i[9:0] != '0);
      remainder_q  <= '0;
      quotient_q   <= '0;
    end else if (state_q == PlanDivide && step_q != 7'(DivSteps)) begin
      dividend_q <= dividend_q << 1;
      quotient_q <= {quotient_q[62:0], remainder_shift >= {1'b0, plan_o.blocks}};
      remainder_q <= (remainder_shift >= {1'b0, plan_o.blocks}) ?
          remainder_shift - {1'b0, plan_o.blocks} : remainder_shift;
      if (step_q == '0) begin
        times_units_q <= (slot_units_q[0] ? table_i.row_count : 64'd0) +
            (slot_units_q[1] ? table_i.row_count << 1 : 64'd0);
        required_q <= slot_units_q[2] ? table_i.row_count << 2 : 64'd0;
      end
      if (step_q == 7'd1) times_units_q <= times_units_q + required_q;
      if (step_q == 7'd2) required_q <= times_units_q << 4;
    end
  end

  // Hash-table weight Nb (20 + T), with T = S for keys longer than 8 bytes
  always_ff @(posedge clk_i) begin
    if (state_q == PlanArea) begin
      weight_q <= (table_i.row_count << 4) + (table_i.row_count << 2);
    end else if (state_q == PlanWeight && plan_o.shape.key_bytes > 8'd8) begin
      weight_q <= weight_q + required_q;
    end
  end

  // Scratch region of a partitioned JOIN, 2 (Nb + Np) S + Nb max(S, 24).
  // A memory chain line holds three tuples, so 16-byte slots are counted at
  // 24 bytes.
  logic [63:0] chain_bytes;

  // The registered slot multiple is used, because the one formed from the key
  // columns ran from job_i through the two adds to split_q
  assign chain_bytes = (slot_units_q == 3'd1) ?
      (table_i.row_count << 4) + (table_i.row_count << 3) : required_q;

  always_ff @(posedge clk_i) begin
    if (state_q == PlanDivide && step_q == '0) begin
      probe_low_q  <= (slot_units_q[0] ? probe_table_i.row_count : 64'd0) +
          (slot_units_q[1] ? probe_table_i.row_count << 1 : 64'd0);
      probe_high_q <= slot_units_q[2] ? probe_table_i.row_count << 2 : 64'd0;
    end
    if (state_q == PlanArea) begin
      probe_bytes_q <= (probe_low_q + probe_high_q) << 4;
      split_q       <= (required_q << 1) + chain_bytes;
    end
    if (state_q == PlanWeight) split_q <= split_q + (probe_bytes_q << 1);
  end

  // Smallest aligned allocation of at least Nb (20 + T) 8/5 bytes
  always_comb begin
    join_class = SegClassWidth'(MaxSegClass);
    for (int m = MaxSegClass; m >= 0; m--) begin
      if (weight_q <= (64'(SegWeightBytes) << m)) join_class = SegClassWidth'(m);
    end
  end

  // 1 KiB of staging a partition, at most the whole scratchpad
  always_comb begin
    if (job_i.partition_bits <= 8'd6) begin
      partition_class = '0;
    end else if (job_i.partition_bits - 8'd6 > 8'(MaxSegClass)) begin
      partition_class = SegClassWidth'(MaxSegClass);
    end else begin
      partition_class = SegClassWidth'(job_i.partition_bits - 8'd6);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  slot_units_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == PlanArea |-> slot_units_q == slot_units);

  no_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == PlanIdle);

  slot_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o && plan_o.status == StatusOk |-> plan_o.shape.slot_bytes inside {8'd16, 8'd32,
      8'd48, 8'd64, 8'd80});
`endif

endmodule
