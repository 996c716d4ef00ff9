// =============================================================================
// tb_merge.sv : opw_merge unit testbench with reference merge
// =============================================================================

module tb_merge;

  import opw_pkg::*;

  localparam int unsigned MaxSets = 8;
  localparam int unsigned Ways = 32;
  localparam int unsigned KeyBits = 68 * 8;

  // Scratchpad read latency in cycles after acceptance (opw_spm takes 5)
  int unsigned spm_latency = 3;

  typedef logic [MaxSlotBytes*8-1:0] rec_t;
  typedef logic [KeyBits-1:0] key_t;
  typedef logic [127:0] lane128_t;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  merge_cmd_t   cmd;
  logic         cmd_valid;
  logic         cmd_ready;
  merge_leaf_t  leaf;
  logic         leaf_valid;
  logic         leaf_ready;
  engine_done_t done;
  logic         done_valid;
  set_token_t   in_token;
  logic         in_token_valid;
  logic         in_token_ready;
  logic         in_free;
  set_token_t   out_token;
  logic         out_token_valid;
  logic         out_token_ready;
  logic         out_free;
  spm_req_t     spm_rd_req;
  logic         spm_rd_req_valid;
  logic         spm_rd_req_ready;
  spm_rsp_t     spm_rd_rsp;
  logic         spm_rd_rsp_valid;
  spm_req_t     spm_wr_req;
  logic         spm_wr_req_valid;
  logic         spm_wr_req_ready;
  rd_bulk_req_t refill_req;
  logic         refill_req_valid;
  logic         refill_req_ready;
  rd_bulk_rsp_t refill_rsp;
  logic         refill_rsp_valid;
  logic         refill_rsp_ready;
  slot_beat_t   stream;
  logic         stream_valid;
  logic         stream_ready;
  job_mask_t    job_kill;
  leaf_pos_t    [Ways-1:0] leaf_position;
  logic         [     5:0] leaf_ways;

  opw_merge #(
      .Cfg(OpwDefaultCfg)
  ) dut (
      .clk_i             (clk),
      .rst_sync_ni       (rst_n),
      .cmd_i             (cmd),
      .cmd_valid_i       (cmd_valid),
      .cmd_ready_o       (cmd_ready),
      .leaf_i            (leaf),
      .leaf_valid_i      (leaf_valid),
      .leaf_ready_o      (leaf_ready),
      .done_o            (done),
      .done_valid_o      (done_valid),
      .in_token_i        (in_token),
      .in_token_valid_i  (in_token_valid),
      .in_token_ready_o  (in_token_ready),
      .in_free_o         (in_free),
      .out_token_o       (out_token),
      .out_token_valid_o (out_token_valid),
      .out_token_ready_i (out_token_ready),
      .out_free_i        (out_free),
      .spm_rd_req_o      (spm_rd_req),
      .spm_rd_req_valid_o(spm_rd_req_valid),
      .spm_rd_req_ready_i(spm_rd_req_ready),
      .spm_rd_rsp_i      (spm_rd_rsp),
      .spm_rd_rsp_valid_i(spm_rd_rsp_valid),
      .spm_wr_req_o      (spm_wr_req),
      .spm_wr_req_valid_o(spm_wr_req_valid),
      .spm_wr_req_ready_i(spm_wr_req_ready),
      .refill_req_o      (refill_req),
      .refill_req_valid_o(refill_req_valid),
      .refill_req_ready_i(refill_req_ready),
      .refill_rsp_i      (refill_rsp),
      .refill_rsp_valid_i(refill_rsp_valid),
      .refill_rsp_ready_o(refill_rsp_ready),
      .stream_o          (stream),
      .stream_valid_o    (stream_valid),
      .stream_ready_i    (stream_ready),
      .job_kill_next_i   (job_kill),
      .leaf_position_o   (leaf_position),
      .leaf_ways_o       (leaf_ways)
  );

  // ===========================================================================
  // Test settings
  // ===========================================================================

  int unsigned cycle = 0;
  int unsigned stall_pct = 0;  // percent of cycles each model stalls
  int unsigned mem_latency = 20;
  int unsigned key_bytes = 8;
  int unsigned slot_bytes = 16;
  int unsigned lanes_per_rec = 1;
  int unsigned seed = 1;
  int unsigned refill_cap = OpwDefaultCfg.RdRefillCap;  // bursts the read DMA lets one refill hold
  string       only_test = "";
  bit          quick = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  bit debug = 1'b0;
  initial debug = $test$plusargs("debug");

  // Short set for mutant runs, chosen to cover every merge mutant row
  string quick_tests[] = '{
      "memory_random_8b",
      "memory_skewed",
      "memory_long_ties",
      "spm_blocks_8b",
      "spm_runs_stream",
      "pool_choice",
      "pool_lead",
      "kill_mid_pass"
  };

  // A named test runs alone, +quick runs the short set, and a plain run takes
  // every test
  function automatic bit selected(string name);
    if (only_test != "") return only_test == name;
    if (!quick) return 1'b1;
    foreach (quick_tests[i]) if (quick_tests[i] == name) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit stall();
    return ($urandom_range(99) < stall_pct);
  endfunction

  // ===========================================================================
  // Scratchpad model
  // ===========================================================================

  beat_t       spm_mem  [int unsigned];
  beat_t       rd_data_q[$];
  int unsigned rd_due_q [$];

  function automatic beat_t spm_line(int unsigned line);
    if (spm_mem.exists(line)) return spm_mem[line];
    return '0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      spm_rd_req_ready <= 1'b0;
      spm_wr_req_ready <= 1'b0;
      spm_rd_rsp_valid <= 1'b0;
      rd_data_q.delete();
      rd_due_q.delete();
    end else begin
      if (spm_rd_req_valid && spm_rd_req_ready) begin
        rd_data_q.push_back(spm_line(32'(spm_rd_req.line)));
        rd_due_q.push_back(cycle + spm_latency);
      end
      if (spm_wr_req_valid && spm_wr_req_ready) begin
        spm_mem[32'(spm_wr_req.line)] = spm_wr_req.wdata;
      end
      spm_rd_rsp_valid <= 1'b0;
      if (rd_due_q.size() != 0 && rd_due_q[0] <= cycle + 1) begin
        spm_rd_rsp_valid         <= 1'b1;
        spm_rd_rsp.rdata         <= rd_data_q.pop_front();
        spm_rd_rsp.corrected     <= 1'b0;
        spm_rd_rsp.uncorrectable <= 1'b0;
        void'(rd_due_q.pop_front());
      end
      spm_rd_req_ready <= !stall();
      spm_wr_req_ready <= !stall();
    end
  end

  // ===========================================================================
  // Memory model behind the refill client
  // ===========================================================================

  beat_t       mem         [longint unsigned];
  bit          refill_gate = 1'b0;  // holds off refill requests while set
  addr_t       refill_log  [$];  // accepted request addresses, from the last reset_test
  addr_t       mreq_addr_q [$];
  int unsigned mreq_beats_q[$];
  int unsigned mreq_due_q  [$];
  int unsigned mbeat_q;

  function automatic beat_t mem_line(longint unsigned line);
    if (mem.exists(line)) return mem[line];
    return '0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      refill_req_ready <= 1'b0;
      refill_rsp_valid <= 1'b0;
      mreq_addr_q.delete();
      mreq_beats_q.delete();
      mreq_due_q.delete();
      mbeat_q = 0;
    end else begin
      if (job_kill[cmd.job]) begin
        mreq_addr_q.delete();
        mreq_beats_q.delete();
        mreq_due_q.delete();
        mbeat_q = 0;
      end else if (refill_req_valid && refill_req_ready) begin
        mreq_addr_q.push_back(refill_req.addr);
        refill_log.push_back(refill_req.addr);
        mreq_beats_q.push_back(32'(refill_req.beats));
        mreq_due_q.push_back(cycle + mem_latency);
        if (refill_req.job != cmd.job) begin
          $display("refill request of job %0d", refill_req.job);
          errors++;
        end
        if (refill_req.addr[5:0] != '0) begin
          $display("refill address not line aligned");
          errors++;
        end
      end
      if (refill_rsp_valid && refill_rsp_ready && !job_kill[cmd.job]) begin
        mbeat_q++;
        if (mbeat_q == mreq_beats_q[0]) begin
          mbeat_q = 0;
          void'(mreq_addr_q.pop_front());
          void'(mreq_beats_q.pop_front());
          void'(mreq_due_q.pop_front());
        end
      end
      if (!refill_rsp_valid || refill_rsp_ready || job_kill[cmd.job]) begin
        refill_rsp_valid <= 1'b0;
        if (mreq_due_q.size() != 0 && mreq_due_q[0] <= cycle + 1 && !stall() &&
            !job_kill[cmd.job]) begin
          refill_rsp_valid <= 1'b1;
          refill_rsp.data  <= mem_line((mreq_addr_q[0] >> 6) + longint'(mbeat_q));
          refill_rsp.job   <= cmd.job;
          refill_rsp.last  <= (mbeat_q + 1 == mreq_beats_q[0]);
          refill_rsp.error <= 1'b0;
        end
      end
      refill_req_ready <= !stall() && (mreq_addr_q.size() < refill_cap) && !refill_gate;
    end
  end

  // ===========================================================================
  // Test data and reference merge
  // ===========================================================================

  rec_t        recs     [      $];
  int unsigned run_first[MaxSets] [Ways];
  int unsigned run_count[MaxSets] [Ways];
  int unsigned run_skip [MaxSets] [Ways];
  int unsigned num_sets;
  int unsigned set_ways [MaxSets];
  rec_t        expect_q [MaxSets] [   $];
  int unsigned expect_leaf_q[MaxSets] [$];
  rec_t        got_q    [MaxSets] [   $];
  int unsigned got_sets;
  int unsigned errors;

  function automatic key_t key_of(rec_t rec);
    key_t key;
    key = '0;
    for (int b = 0; b < 68; b++) begin
      if (b < int'(key_bytes)) key[KeyBits-1-8*b-:8] = rec[8*b+:8];
    end
    return key;
  endfunction

  function automatic rec_t make_rec(key_t key, longint unsigned row_id);
    rec_t rec;
    rec = '0;
    for (int b = 0; b < 68; b++) begin
      if (b < int'(key_bytes)) rec[8*b+:8] = key[KeyBits-1-8*b-:8];
    end
    rec[8*(slot_bytes-8)+:64] = row_id;
    return rec;
  endfunction

  // Stable merge of the leaf runs of one set: smallest key first, lower leaf on ties
  function automatic void reference_merge(int unsigned set);
    int unsigned pos [Ways];
    key_t        head[Ways];
    expect_q[set].delete();
    expect_leaf_q[set].delete();
    for (int l = 0; l < Ways; l++) begin
      pos[l] = run_skip[set][l];
      if (pos[l] < run_count[set][l]) head[l] = key_of(recs[run_first[set][l]+pos[l]]);
    end
    forever begin
      int best;
      best = -1;
      for (int l = 0; l < Ways; l++) begin
        if (pos[l] < run_count[set][l] && (best < 0 || head[l] < head[best])) best = l;
      end
      if (best < 0) break;
      expect_q[set].push_back(recs[run_first[set][best]+pos[best]]);
      expect_leaf_q[set].push_back(best);
      pos[best]++;
      if (pos[best] < run_count[set][best]) begin
        head[best] = key_of(recs[run_first[set][best]+pos[best]]);
      end
    end
  endfunction

  // Key generators: each run is sorted by construction
  typedef enum int {
    KeysRandom,
    KeysEqual,
    KeysSkewed,
    KeysLongTies,
    KeysSparse,
    KeysOrdered,
    KeysPrefix,
    KeysReverse,
    KeysFew
  } keys_e;

  // KeysPrefix: every key starts with the same prefix_bytes bytes, and the
  // rest are drawn from prefix_letters letters, so most codes tie
  int unsigned prefix_bytes = 8;
  int unsigned prefix_letters = 2;

  longint unsigned leaf_key_base[Ways];  // first key of each leaf with KeysOrdered

  function automatic void make_run(int unsigned set, int unsigned l, int unsigned count,
                                   keys_e kind);
    key_t            key;
    longint unsigned walk;
    longint unsigned tail;
    key_t            filler;
    run_first[set][l] = recs.size();
    run_count[set][l] = count;
    run_skip[set][l] = 0;
    if (kind == KeysPrefix) begin
      key_t sorted_keys[$];
      for (int unsigned i = 0; i < count; i++) begin
        key = '0;
        for (int b = 0; b < int'(key_bytes); b++) begin
          key[KeyBits-1-8*b-:8] = (b < int'(prefix_bytes)) ? 8'(8'h61 + b) :
              8'(8'h41 + $urandom_range(prefix_letters - 1));
        end
        sorted_keys.push_back(key);
      end
      sorted_keys.sort();
      for (int unsigned i = 0; i < count; i++) begin
        recs.push_back(make_rec(sorted_keys[i], {8'(set), 8'(l), 48'(i)}));
      end
      return;
    end
    walk = (kind == KeysSkewed) ? 64'(l) << 40 : 64'($urandom_range(1000));
    if (kind == KeysReverse) walk = 64'(Ways - 1 - l) << 40;
    if (kind == KeysOrdered) walk = leaf_key_base[l];
    tail = 0;
    for (int b = 0; b < 68; b++) filler[8*b+:8] = 8'(b * 37 + set);
    for (int unsigned i = 0; i < count; i++) begin
      unique case (kind)
        KeysRandom: walk = walk + 64'($urandom_range(64));
        KeysEqual:  walk = 64'h1234_5678_9abc_def0;
        KeysSkewed, KeysOrdered, KeysReverse: walk = walk + 64'($urandom_range(3));
        KeysFew: walk = 64'(i * 4 / count) << 32;
        KeysSparse: walk = walk + {32'($urandom_range(255)), 32'($urandom())};
        default: begin
          if ($urandom_range(3) == 0) begin
            walk = walk + 1;
            tail = 0;
          end
          tail = tail + 64'($urandom_range(2));
        end
      endcase
      key = '0;
      if (kind == KeysLongTies) begin
        key = filler;
        key[KeyBits-1-:64] = walk;
        key[KeyBits-1-8*(key_bytes-8)-:64] = tail;
      end else begin
        key[KeyBits-1-:64] = walk;
      end
      recs.push_back(make_rec(key, {8'(set), 8'(l), 48'(i)}));
    end
  endfunction

  // Lane k of a run, from the packed slot records
  function automatic lane128_t rec_lane(int unsigned set, int unsigned l, int unsigned k);
    rec_t rec;
    rec = recs[run_first[set][l]+k/lanes_per_rec];
    return rec[128*(k%lanes_per_rec)+:128];
  endfunction

  // ===========================================================================
  // Output collection
  // ===========================================================================

  lane128_t lanes_q[$];

  function automatic void close_set(int unsigned set);
    rec_t rec;
    if (lanes_q.size() % lanes_per_rec != 0) begin
      $display("set %0d ends inside a record", set);
      errors++;
    end
    while (lanes_q.size() >= lanes_per_rec) begin
      rec = '0;
      for (int k = 0; k < int'(lanes_per_rec); k++) rec[128*k+:128] = lanes_q.pop_front();
      got_q[set].push_back(rec);
    end
    lanes_q.delete();
  endfunction

  // Stream sink: eos closes a set, an empty eos beat only comes with eop
  int unsigned stream_beats;
  int unsigned first_beat_cycle;
  int unsigned last_beat_cycle;
  logic        pass_end_seen;
  int unsigned set_ids          [$];  // sets with records, in output order

  always @(posedge clk) begin
    if (!rst_n) begin
      stream_ready <= 1'b0;
    end else begin
      if (stream_valid && stream_ready) begin
        if (stream_beats == 0) first_beat_cycle = cycle;
        last_beat_cycle = cycle;
        stream_beats++;
        if (stream.lanes > 3'd4 || (stream.lanes == '0 && !stream.eop)) begin
          $display("bad lane count %0d", stream.lanes);
          errors++;
        end
        if (!stream.eos && stream.lanes != 3'd4) begin
          $display("short beat inside a set");
          errors++;
        end
        for (int k = 0; k < int'(stream.lanes); k++) lanes_q.push_back(stream.data[128*k+:128]);
        if (stream.eos) begin
          if (set_ids.size() == 0) begin
            $display("eos with no set left");
            errors++;
          end else begin
            close_set(set_ids.pop_front());
          end
        end
        if (stream.eop) pass_end_seen = 1'b1;
      end
      stream_ready <= !stall();
    end
  end

  // ===========================================================================
  // Consumer of output blocks in the scratchpad
  // ===========================================================================

  int unsigned out_base_line = 20000;
  int unsigned out_half_lines = 4096;
  int unsigned out_half;
  int unsigned out_block;
  int unsigned out_set;
  int unsigned free_delay;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_token_ready <= 1'b0;
      out_free        <= 1'b0;
      out_half = 0;
      out_block = 0;
      out_set = 0;
      free_delay = 0;
    end else begin
      out_free <= 1'b0;
      if (free_delay != 0) begin
        free_delay--;
        if (free_delay == 0) out_free <= 1'b1;
      end
      if (out_token_valid && out_token_ready) begin
        int unsigned base;
        base = out_base_line + out_half * out_half_lines + out_block * 256 * lanes_per_rec;
        for (int k = 0; k < int'(out_token.records * lanes_per_rec); k++) begin
          beat_t line;
          line = spm_line(base + k / 4);
          lanes_q.push_back(line[128*(k%4)+:128]);
        end
        close_set(out_set);
        out_set++;
        if (out_token.run_last || out_token.pass_last) begin
          out_half   = 1 - out_half;
          out_block  = 0;
          free_delay = 5;
        end else begin
          out_block++;
        end
        if (out_token.pass_last) pass_end_seen = 1'b1;
      end
      out_token_ready <= !stall() && (free_delay == 0);
    end
  end

  // Nothing is offered or accepted while reset is asserted
  int unsigned reset_faults = 0;

  // Sampled at the rising edge, half a cycle after reset is applied. The first
  // edge is skipped, because reset is low from time zero with no edge to apply it.
  always @(posedge clk) begin
    if (!rst_n && cycle != 0 && (cmd_ready || leaf_ready || in_token_ready || refill_rsp_ready ||
                   spm_rd_req_valid || spm_wr_req_valid || refill_req_valid || stream_valid ||
                   out_token_valid || done_valid || in_free)) begin
      reset_faults++;
    end
  end

  // Activity counts for the rate figures
  int unsigned spm_reads;
  int unsigned refill_beats;
  int unsigned no_pick_cycles;

  int unsigned stat[16];

  always @(posedge clk) begin
    if (stream_beats != 0 && !pass_end_seen) begin
      stat[0]++;
      if (dut.u_tree.g_node[1].u_node.fire) stat[1]++;
      if (!dut.u_tree.g_node[1].u_node.all_valid) stat[2]++;
      if (!dut.u_tree.g_node[1].u_node.room) stat[3]++;
      if (dut.u_tree.g_node[2].u_node.fire) stat[4]++;
      if (!dut.u_tree.g_node[2].u_node.all_valid) stat[5]++;
      if (!dut.u_tree.g_node[2].u_node.room) stat[6]++;
      if (dut.u_tree.g_node[4].u_node.fire) stat[7]++;
      if (!dut.u_tree.g_node[4].u_node.all_valid) stat[8]++;
      if (!dut.u_tree.g_node[4].u_node.room) stat[9]++;
      if (dut.root_valid && !dut.root_ready) stat[10]++;
      if (dut.beat_valid && !dut.beat_ready) stat[11]++;
      if (dut.item_valid && !dut.item_ready) stat[12]++;
      if (dut.u_fetch.eligible == '0) stat[13]++;
      if (dut.root_valid && dut.root_ready && !dut.root_end) begin
        stat[14] += $countones(dut.root_mask);
      end
      if (dut.u_tree.g_node[1].u_node.need_tie) stat[15]++;
      if (dut.tie_req_valid && dut.tie_req_ready) stat[9]++;
    end
  end

  always @(posedge clk) begin
    if (spm_rd_req_valid && spm_rd_req_ready) spm_reads++;
    if (refill_rsp_valid && refill_rsp_ready) refill_beats++;
    if (stream_beats != 0 && !dut.u_fetch.u_issue.req_valid_q) no_pick_cycles++;
  end

  // Trace of the root and the leaf runs, with +debug
  always @(posedge clk) begin
    if (debug && rst_n) begin
      if (dut.root_valid && dut.root_ready) begin
        for (int c = 0; c < 4; c++) begin
          if (dut.root_mask[c] || (c == 0 && dut.root_end)) begin
            $display("%0d root leaf %0d lane %0d end %0d last %0d code %h", cycle,
                     dut.root_elem[c].leaf, dut.root_elem[c].lane, dut.root_end,
                     dut.root_elem[c].last, dut.root_elem[c].code);
          end
        end
      end
      if (dut.fetch_run_valid && dut.fetch_run_ready) begin
        $display("%0d run leaf %0d line %0d first %0d lanes %0d", cycle, dut.fetch_leaf,
                 dut.fetch_run.line, dut.fetch_run.first_lane, dut.fetch_run.lanes);
      end
      if (dut.refill_run_valid && dut.refill_run_ready) begin
        $display("%0d refill run leaf %0d line %h lines %0d", cycle, dut.leaf_q.leaf,
                 dut.refill_run.line, dut.refill_run.lines);
      end
      if (refill_req_valid && refill_req_ready) begin
        $display("%0d refill req %h beats %0d", cycle, refill_req.addr, refill_req.beats);
      end
      if (spm_rd_req_valid && spm_rd_req_ready)
        $display("%0d spm read %0d", cycle, spm_rd_req.line);
      if (dut.store_we)
        $display("%0d store leaf %0d line %0d", cycle, dut.store_leaf, dut.store_line);
      for (int l = 0; l < 32; l++) begin
        if (dut.release_lines[l] != 0)
          $display("%0d release leaf %0d lines %0d", cycle, l, dut.release_lines[l]);
      end
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  int unsigned  done_count;
  engine_done_t last_done;
  int unsigned  in_credits;

  always @(posedge clk) begin
    if (done_valid) begin
      done_count++;
      last_done = done;
    end
    if (in_free) in_credits++;
  end

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // Drivers change inputs at the falling edge and see ready before the rising edge
  // With release_on_cmd the command is offered in the first cycle after reset
  bit release_on_cmd = 1'b0;

  task automatic send_cmd(merge_cmd_t c);
    @(negedge clk);
    cmd       = c;
    cmd_valid = 1'b1;
    if (release_on_cmd) begin
      rst_n          = 1'b1;
      release_on_cmd = 1'b0;
    end
    while (!cmd_ready) @(negedge clk);
    @(negedge clk);
    cmd_valid = 1'b0;
  endtask

  bit stop_sending = 1'b0;

  task automatic send_leaf(merge_leaf_t d);
    if (stop_sending) return;
    @(negedge clk);
    leaf       = d;
    leaf_valid = 1'b1;
    while (!leaf_ready && !stop_sending) @(negedge clk);
    @(negedge clk);
    leaf_valid = 1'b0;
    while (stall()) @(negedge clk);
  endtask

  task automatic send_token(set_token_t t);
    @(negedge clk);
    in_token       = t;
    in_token_valid = 1'b1;
    while (!in_token_ready) @(negedge clk);
    @(negedge clk);
    in_token_valid = 1'b0;
  endtask

  // Place the leaf runs of every set back to back in memory
  function automatic void load_memory(longint unsigned base);
    longint unsigned byte_addr;
    byte_addr = base;
    for (int s = 0; s < int'(num_sets); s++) begin
      for (int l = 0; l < Ways; l++) begin
        for (int unsigned r = 0; r < run_count[s][l]; r++) begin
          rec_t rec;
          rec = recs[run_first[s][l]+r];
          for (int k = 0; k < int'(lanes_per_rec); k++) begin
            longint unsigned a;
            beat_t line;
            a    = byte_addr + longint'(r * slot_bytes + 16 * k);
            line = mem_line(a >> 6);
            line[128*(a[5:4])+:128] = rec[128*k+:128];
            mem[a>>6] = line;
          end
        end
        byte_addr += longint'(run_count[s][l] * slot_bytes);
      end
    end
  endfunction

  function automatic longint unsigned run_addr(longint unsigned base, int unsigned set,
                                               int unsigned l);
    longint unsigned a;
    a = base;
    for (int s = 0; s < int'(num_sets); s++) begin
      for (int k = 0; k < Ways; k++) begin
        if (s == int'(set) && k == int'(l)) return a;
        a += longint'(run_count[s][k] * slot_bytes);
      end
    end
    return a;
  endfunction

  function automatic void reset_test();
    recs.delete();
    refill_log.delete();
    for (int s = 0; s < MaxSets; s++) begin
      expect_q[s].delete();
      got_q[s].delete();
      for (int l = 0; l < Ways; l++) begin
        run_count[s][l] = 0;
        run_skip[s][l]  = 0;
        run_first[s][l] = 0;
      end
      set_ways[s] = Ways;
    end
    lanes_q.delete();
    set_ids.delete();
    mem.delete();
    spm_mem.delete();
    errors         = 0;
    spm_reads      = 0;
    refill_beats   = 0;
    no_pick_cycles = 0;
    stream_beats   = 0;
    for (int i = 0; i < 16; i++) stat[i] = 0;
    out_set       = 0;
    out_half      = 0;
    out_block     = 0;
    stream_beats  = 0;
    pass_end_seen = 1'b0;
    done_count    = 0;
  endfunction

  function automatic void set_shape(int unsigned kb);
    key_bytes     = kb;
    slot_bytes    = ((((kb + 7) / 8) * 8 + 8 + 15) / 16) * 16;
    lanes_per_rec = slot_bytes / 16;
  endfunction

  function automatic merge_cmd_t base_cmd(merge_src_e src, merge_dst_e dst);
    merge_cmd_t c;
    c                  = '0;
    c.job              = 4'd5;
    c.pasid            = 20'h12345;
    c.src              = src;
    c.dst              = dst;
    c.shape.key_bytes  = 8'(key_bytes);
    c.shape.slot_bytes = 8'(slot_bytes);
    c.ways             = 6'(Ways);
    c.sets             = 16'(num_sets);
    c.pool_base        = spm_line_t'(4096);
    c.out_base         = spm_line_t'(out_base_line);
    c.out_lines        = 16'(out_half_lines);
    return c;
  endfunction

  // Run positions after a one-set pass whose region takes the first limit
  // records: the start of each run plus its records among them
  function automatic void check_leaf_positions(string name, longint unsigned limit);
    longint unsigned want[Ways];
    reference_merge(0);
    for (int l = 0; l < Ways; l++) want[l] = run_skip[0][l];
    for (int i = 0; i < expect_q[0].size() && longint'(i) < limit; i++) begin
      want[expect_leaf_q[0][i]]++;
    end
    if (32'(leaf_ways) != set_ways[0]) begin
      $display("  %s: leaf ways %0d, expected %0d", name, leaf_ways, set_ways[0]);
      errors++;
    end
    for (int l = 0; l < Ways; l++) begin
      if (64'(leaf_position[l]) != want[l]) begin
        $display("  %s: run %0d position %0d, expected %0d (region of %0d records)", name, l,
                 leaf_position[l], want[l], limit);
        errors++;
      end
    end
  endfunction

  // Compare every set with the reference
  function automatic void check_sets(string name);
    for (int s = 0; s < int'(num_sets); s++) begin
      reference_merge(s);
      if (got_q[s].size() != expect_q[s].size()) begin
        $display("  %s: set %0d has %0d records, expected %0d", name, s, got_q[s].size(),
                 expect_q[s].size());
        errors++;
      end else begin
        for (int i = 0; i < expect_q[s].size(); i++) begin
          if (got_q[s][i] != expect_q[s][i]) begin
            $display("  %s: set %0d record %0d is %h, expected %h", name, s, i,
                     got_q[s][i][8*(slot_bytes-8)+:64], expect_q[s][i][8*(slot_bytes-8)+:64]);
            errors++;
            break;
          end
        end
      end
    end
  endfunction

  // ===========================================================================
  // Test flows
  // ===========================================================================

  int unsigned passed = 0;
  int unsigned failed = 0;

  task automatic finish_test(string name, int unsigned start_cycle, int unsigned records);
    int unsigned cycles;
    test_start_cycle = cycle;
    if (stop_sending) begin
      $display("     %s interrupted after %0d cycles", name, cycle - start_cycle);
      return;
    end
    check_sets(name);
    if (done_count != 1 || last_done.status != StatusOk || !pass_end_seen) begin
      $display("  %s: done %0d status %0d pass end %0d", name, done_count, last_done.status,
               pass_end_seen);
      errors++;
    end
    cycles = cycle - start_cycle;
    if (debug || records > 8000) begin
      $display(
          "  cycles %0d root fire %0d no heads %0d no room %0d, n2 fire %0d no heads %0d no room %0d, n4 fire %0d no heads %0d no room %0d",
          stat[0], stat[1], stat[2], stat[3], stat[4], stat[5], stat[6], stat[7], stat[8], stat[9]);
      $display(
          "  root stall %0d beat stall %0d item stall %0d no eligible leaf %0d root records %0d root ties %0d",
          stat[10], stat[11], stat[12], stat[13], stat[14], stat[15]);
      $display(
          "  beats %0d from cycle %0d to %0d, spm reads %0d, refill beats %0d, pool stalls %0d",
          stream_beats, first_beat_cycle, last_beat_cycle, spm_reads, refill_beats, no_pick_cycles);
    end
    // Sustained rate: from the first to the last output beat
    if (records > 8000) begin
      real   target;
      real   rate;
      string verdict;
      target = (key_bytes <= 8) ? 3.4 : 0.75 * 64.0 / real'(key_bytes + 8);
      // Blocks into the scratchpad have no stream beats, so the whole pass is timed
      rate = (stream_beats > 1) ? real'(records) / real'(last_beat_cycle - first_beat_cycle + 1) :
          real'(records) / real'(cycles);
      verdict = (rate >= target) ? "met" : "missed";
      $display("  %s: sustained %0.2f records/cycle, target %0.2f %s", name, rate, target, verdict);
    end
    if (errors == 0) begin
      passed++;
      $display(
          "PASS %s (%0d records, %0d cycles, %0.2f records/cycle, %0.2f from first to last beat)",
          name, records, cycles, real'(records) / real'(cycles),
          (stream_beats > 1) ? real'(records) / real'(last_beat_cycle - first_beat_cycle + 1) : 0.0);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
  endtask

  task automatic wait_done(string name, int unsigned limit);
    int unsigned start;
    start = cycle;
    while (done_count == 0 && cycle - start < (stop_sending ? 3000 : limit)) @(posedge clk);
    if (done_count == 0 && !stop_sending) begin
      $display("  %s: no done within %0d cycles", name, limit);
      errors++;
    end
    wait_cycles(10);
  endtask

  // Leaf command held back until released by a directed test
  longint unsigned pass_base;
  int              hold_leaf = -1;
  bit              hold_release = 1'b0;

  // Merge pass from memory to the stream
  task automatic run_memory_pass(string name, keys_e kind, int unsigned kb, int unsigned sets,
                                 int unsigned records, int unsigned ways, bit ragged, bit skip);
    int unsigned start;
    int unsigned total;
    longint unsigned limit;
    longint unsigned base;
    reset_test();
    set_shape(kb);
    num_sets = sets;
    base = 64'h1_0000_0000 + 64'(16 * $urandom_range(3));
    pass_base = base;
    total = 0;
    for (int s = 0; s < int'(sets); s++) begin
      set_ways[s] = ways;
      for (int l = 0; l < Ways; l++) begin
        int unsigned count;
        count = (l < int'(ways)) ? (ragged ? $urandom_range(records) : records) : 0;
        make_run(s, l, count, kind);
        // A resumed pass starts some leaves part way into their runs
        if (skip && count != 0 && $urandom_range(1) == 1) run_skip[s][l] = $urandom_range(count);
        total += count - run_skip[s][l];
      end
      if (run_count[s].sum() != run_skip[s].sum() || s == int'(sets) - 1) set_ids.push_back(s);
    end
    if (sets == 0) set_ids.push_back(0);
    load_memory(base);
    if (debug) $display("%0d memory loaded, %0d records", cycle, total);
    start = cycle;
    // A one-set pass counts run positions up to a region that ends inside the
    // pass or after it, with a partial record at its end
    limit = (sets == 1 && $urandom_range(1) == 1) ? 64'($urandom_range(total)) : 64'(total) + 64'd3;
    begin
      merge_cmd_t c;
      c      = base_cmd(MergeFromMemory, MergeToStream);
      c.ways = 6'(ways);
      if (sets == 1) begin
        c.positions   = 1'b1;
        c.rec_bytes   = 8'(slot_bytes);
        c.limit_bytes = limit * 64'(slot_bytes) + 64'($urandom_range(slot_bytes - 1));
      end
      send_cmd(c);
    end
    for (int s = 0; s < int'(sets); s++) begin
      for (int l = 0; l < int'(ways); l++) begin
        merge_leaf_t d;
        d.leaf    = 5'(l);
        d.addr    = run_addr(base, s, l);
        d.records = 64'(run_count[s][l]);
        d.skip    = 64'(run_skip[s][l]);
        if (s == 0 && l == hold_leaf) begin
          while (!hold_release) @(posedge clk);
        end
        send_leaf(d);
      end
    end
    wait_done(name, 200000 + 40 * total);
    if (sets == 1 && !stop_sending) check_leaf_positions(name, limit);
    finish_test(name, start, total);
  endtask

  // Run generation: sets of groups from the scratchpad
  task automatic run_spm_pass(string name, keys_e kind, int unsigned kb, int unsigned sets,
                              int unsigned set_records, merge_dst_e dst, int unsigned blocks);
    int unsigned start;
    int unsigned total;
    int unsigned in_base;
    int unsigned in_lines;
    int unsigned half;
    merge_cmd_t  c;
    reset_test();
    set_shape(kb);
    num_sets = sets;
    in_base  = 8;
    in_lines = (Ways * set_records * lanes_per_rec + 3) / 4 + 4;
    total    = 0;
    for (int s = 0; s < int'(sets); s++) begin
      int unsigned leaves;
      leaves = (dst == MergeToSpm) ? Ways : blocks;
      if (s == int'(sets) - 1 && sets > 1) leaves = $urandom_range(leaves, 1);
      for (int l = 0; l < Ways; l++) begin
        int unsigned count;
        count = 0;
        if (l < int'(leaves)) count = set_records;
        if (l == int'(leaves) - 1 && s == int'(sets) - 1) count = $urandom_range(set_records);
        make_run(s, l, count, kind);
        total += count;
      end
      if (run_count[s].sum() != 0 || s == int'(sets) - 1 || dst == MergeToSpm) set_ids.push_back(s);
    end
    c             = base_cmd(MergeFromSpm, dst);
    c.set_records = 16'(set_records);
    c.in_base     = spm_line_t'(in_base);
    c.in_lines    = 16'(in_lines);
    c.ways        = 6'((dst == MergeToSpm) ? Ways : blocks);
    start         = cycle;
    send_cmd(c);
    in_credits = 2;
    half = 0;
    for (int s = 0; s < int'(sets); s++) begin
      int unsigned used;
      while (in_credits == 0) @(posedge clk);
      in_credits--;
      // Fill the half, then hand it over one token a block or one for the set
      used = 0;
      for (int l = 0; l < Ways; l++) begin
        for (int unsigned k = 0; k < run_count[s][l] * lanes_per_rec; k++) begin
          int unsigned lane_index;
          int unsigned line;
          beat_t       data;
          lane_index = l * set_records * lanes_per_rec + k;
          line = in_base + half * in_lines + lane_index / 4;
          data = spm_line(line);
          data[128*(lane_index%4)+:128] = rec_lane(s, l, k);
          spm_mem[line] = data;
        end
        if (run_count[s][l] != 0) used = l + 1;
      end
      if (dst == MergeToSpm) begin
        set_token_t t;
        t.records   = 16'(run_count[s].sum());
        t.run_last  = (s == int'(sets) - 1) || ($urandom_range(3) == 0);
        t.pass_last = (s == int'(sets) - 1);
        send_token(t);
      end else begin
        int unsigned leaves;
        leaves = (s == int'(sets) - 1 && sets > 1) ? used : blocks;
        if (leaves == 0) leaves = 1;
        for (int l = 0; l < int'(leaves); l++) begin
          set_token_t t;
          t.records   = 16'(run_count[s][l]);
          t.run_last  = (l == int'(leaves) - 1);
          t.pass_last = (l == int'(leaves) - 1) && (s == int'(sets) - 1);
          send_token(t);
        end
      end
      half = 1 - half;
    end
    wait_done(name, 200000 + 40 * total);
    finish_test(name, start, total);
  endtask

  // A pass killed or reset in mid-traffic, then a clean pass that must be exact.
  // With reset, the command of the clean pass is offered in the first cycle
  // after reset ends.
  task automatic run_interrupted(string name, bit use_reset);
    int unsigned interrupt_cycle;
    bit          ok;
    ok = 1'b1;
    stall_pct = 10;
    mem_latency = 40;
    refill_cap = OpwDefaultCfg.RdRefillCap;
    interrupt_cycle = cycle + 900;
    stop_sending = 1'b0;
    fork
      run_memory_pass({name, "_victim"}, KeysRandom, 8, 2, 200, 32, 1'b0, 1'b0);
      begin
        while (cycle < interrupt_cycle) @(posedge clk);
        if (use_reset) begin
          @(negedge clk);
          rst_n = 1'b0;
          stop_sending = 1'b1;
          release_on_cmd = 1'b1;
        end else begin
          @(negedge clk);
          job_kill[5]  = 1'b1;
          stop_sending = 1'b1;
          while (done_count == 0) @(posedge clk);
          if (last_done.status != StatusAborted) ok = 1'b0;
          @(negedge clk);
          job_kill[5] = 1'b0;
        end
      end
    join
    stop_sending = 1'b0;
    if (!ok) $display("  %s: kill did not end the pass with an aborted status", name);
    wait_cycles(20);
    run_memory_pass(name, KeysRandom, 8, 2, 60, 32, 1'b1, 1'b0);
    if (reset_faults != 0) begin
      $display("  %s: a port was active in reset in %0d cycles", name, reset_faults);
      ok = 1'b0;
    end
    if (!ok) begin
      passed--;
      failed++;
    end
  endtask

  // Pool tests: hold the refill requests once 20 bursts have been asked for,
  // until every burst in flight has arrived
  task automatic hold_refills(int unsigned start);
    while (refill_log.size() < 20 && cycle - start < 20000) @(posedge clk);
    refill_gate = 1'b1;
    while ((mreq_addr_q.size() != 0 || refill_rsp_valid) && cycle - start < 20000) begin
      @(posedge clk);
    end
    wait_cycles(50);
  endtask

  // Pool tests: release the requests and count, over 40 cycles, the bursts
  // that fall in the run of one leaf and those that do not
  task automatic count_released_bursts(int unsigned leaf, output int unsigned hits,
                                       output int unsigned others);
    int unsigned     mark;
    longint unsigned first;
    longint unsigned limit;
    mark        = refill_log.size();
    refill_gate = 1'b0;
    wait_cycles(40);
    first  = run_addr(pass_base, 0, leaf) & ~64'h3f;
    limit  = first + longint'(run_count[0][leaf] * slot_bytes);
    hits   = 0;
    others = 0;
    for (int r = int'(mark); r < refill_log.size(); r++) begin
      if (refill_log[r] >= first && refill_log[r] < limit) hits++;
      else others++;
    end
  endtask

  // Staging pool choice. Leaf 2 arrives late with the smallest keys of the
  // set, while leaves 0 and 1 already have records staged. Beyond its two
  // guaranteed bursts, the pool must then go to leaf 2, whose run has nothing
  // staged yet. Its own staged key from the previous pass is the largest there
  // was, so that key must not count for the new run.
  task automatic run_pool_choice(string name);
    int unsigned     hits;
    int unsigned     other;
    int unsigned     start;
    bit              ok;
    ok          = 1'b1;
    stall_pct   = 10;
    mem_latency = 40;
    refill_cap  = OpwDefaultCfg.RdRefillCap;

    // Previous pass: leaf 2 ends on large keys. Leaf 3 follows it in memory,
    // because lanes past the end of a run still count as staged keys.
    leaf_key_base[0] = 64'h0000_0000_0000_1000;
    leaf_key_base[1] = 64'h0000_0000_0000_2000;
    leaf_key_base[2] = 64'hf000_0000_0000_0000;
    leaf_key_base[3] = 64'hf100_0000_0000_0000;
    run_memory_pass({name, "_before"}, KeysOrdered, 8, 1, 300, 4, 1'b0, 1'b0);
    wait_cycles(20);

    // Pass under test: leaf 2 now holds the smallest keys
    leaf_key_base[0] = 64'h0000_0100_0000_0000;
    leaf_key_base[1] = 64'h0000_0200_0000_0000;
    leaf_key_base[2] = 64'h0000_0000_0000_0000;
    hold_leaf        = 2;
    hold_release     = 1'b0;
    start            = cycle;
    fork
      run_memory_pass(name, KeysOrdered, 8, 1, 2048, 3, 1'b0, 1'b0);
      begin
        // Let leaves 0 and 1 stage a few bursts, then hold the requests
        hold_refills(start);
        hold_release = 1'b1;
        while (!(leaf_valid && leaf_ready && leaf.leaf == 5'd2) && cycle - start < 20000) begin
          @(posedge clk);
        end
        wait_cycles(200);

        // Count the bursts of leaf 2 in the 40 cycles after requests flow again.
        // One is already waiting for another leaf, and two are guaranteed.
        count_released_bursts(2, hits, other);
        if (debug) begin
          $display("%0d pool choice: leaf 2 got %0d of %0d requests", cycle, hits, hits + other);
        end
        if (hits < 6) begin
          $display("  %s: leaf 2 got %0d bursts in 40 cycles after it arrived, expected 6 or more",
                   name, hits);
          ok = 1'b0;
        end
      end
    join
    hold_leaf    = -1;
    hold_release = 1'b0;
    refill_gate  = 1'b0;
    if (!ok) begin
      passed--;
      failed++;
    end
  endtask

  // Shared pool bursts for the first leaf in rank order. Leaf 0 holds the
  // smallest keys and leaves 1 and 2 only larger ones, so once every leaf has
  // staged its first bursts, the shared part of the pool belongs to leaf 0.
  task automatic run_pool_lead(string name);
    int unsigned     lead;
    int unsigned     other;
    int unsigned     start;
    bit              ok;
    ok          = 1'b1;
    stall_pct   = 10;
    mem_latency = 40;
    refill_cap  = OpwDefaultCfg.RdRefillCap;

    leaf_key_base[0] = 64'h0000_0000_0000_0000;
    leaf_key_base[1] = 64'h0100_0000_0000_0000;
    leaf_key_base[2] = 64'h0200_0000_0000_0000;
    start            = cycle;
    fork
      run_memory_pass(name, KeysOrdered, 8, 1, 2048, 3, 1'b0, 1'b0);
      begin
        // Hold the requests until every staged burst has arrived, then let
        // the favored-leaf scan settle on the staged keys
        hold_refills(start);

        // Bursts once requests flow again. Leaves 1 and 2 can take back only
        // the guaranteed bursts that they have freed, two each at most, and
        // leaf 0 gets shared bursts beyond its own two.
        count_released_bursts(0, lead, other);
        if (debug) $display("%0d pool lead: leaf 0 got %0d, others %0d", cycle, lead, other);
        if (lead < 6 || other > 4) begin
          $display("  %s: leaf 0 got %0d bursts in 40 cycles and leaves 1 and 2 got %0d, expected 6 or more and 4 at most",
                   name, lead, other);
          ok = 1'b0;
        end
      end
    join
    refill_gate = 1'b0;
    if (!ok) begin
      passed--;
      failed++;
    end
  endtask

  // Keys over 8 bytes that share a prefix, so that nodes compare offset-value
  // codes and fall back to the full keys on equal codes
  task automatic run_prefix_tests();
    int unsigned prefixes[4] = '{8, 9, 32, 63};
    string       name;
    stall_pct   = 10;
    mem_latency = 40;
    refill_cap  = OpwDefaultCfg.RdRefillCap;
    prefix_letters = 2;
    foreach (prefixes[i]) begin
      name = $sformatf("memory_prefix_%0d", prefixes[i]);
      prefix_bytes = prefixes[i];
      if (selected(name)) begin
        run_memory_pass(name, KeysPrefix, 64, 2, 40, 32, 1'b1, 1'b0);
      end
    end
    prefix_bytes = 9;
    if (selected("memory_prefix_key_24b")) begin
      run_memory_pass("memory_prefix_key_24b", KeysPrefix, 24, 2, 40, 32, 1'b1, 1'b0);
    end
    prefix_bytes = 17;
    if (selected("memory_prefix_key_40b")) begin
      run_memory_pass("memory_prefix_key_40b", KeysPrefix, 40, 2, 40, 32, 1'b1, 1'b0);
    end
    if (selected("spm_runs_prefix")) begin
      run_spm_pass("spm_runs_prefix", KeysPrefix, 40, 2, 16, MergeToStream, 4);
    end
    if (selected("memory_long_equal")) begin
      run_memory_pass("memory_long_equal", KeysEqual, 64, 2, 30, 32, 1'b1, 1'b0);
    end

    // Rate with tied 8-byte prefixes and random bytes after them
    stall_pct      = 5;
    mem_latency    = 300;
    prefix_bytes   = 8;
    prefix_letters = 256;
    if (selected("perf_merge_64b_prefix8")) begin
      run_memory_pass("perf_merge_64b_prefix8", KeysPrefix, 64, 1, 512, 32, 1'b0, 1'b0);
    end
  endtask

  // ===========================================================================
  // Test list
  // ===========================================================================

  typedef struct {
    string       name;
    bit          from_memory;
    merge_dst_e  dst;
    keys_e       kind;
    int unsigned key_bytes;
    int unsigned sets;
    int unsigned records;
    int unsigned ways;
    bit          ragged;
    bit          perf;
    int unsigned refill_cap;
    bit          skip;
    int unsigned stall;
  } test_t;

  localparam int NumTests = 33;

  test_t tests[NumTests] = '{
      '{"memory_random_8b", 1, MergeToStream, KeysRandom, 8, 2, 40, 32, 1, 0, 0, 0, 0},
      '{"memory_all_equal", 1, MergeToStream, KeysEqual, 8, 1, 30, 32, 0, 0, 0, 0, 0},
      '{"memory_skewed", 1, MergeToStream, KeysSkewed, 8, 1, 200, 32, 0, 0, 0, 0, 0},
      '{"memory_few_ways", 1, MergeToStream, KeysRandom, 4, 3, 50, 5, 1, 0, 0, 0, 0},
      '{"memory_key_24b", 1, MergeToStream, KeysRandom, 24, 2, 30, 32, 1, 0, 0, 0, 0},
      '{"memory_long_ties", 1, MergeToStream, KeysLongTies, 64, 1, 25, 32, 0, 0, 0, 0, 0},
      '{"memory_resume_skip", 1, MergeToStream, KeysRandom, 8, 2, 60, 32, 1, 0, 0, 1, 0},
      '{"memory_heavy_stalls", 1, MergeToStream, KeysRandom, 8, 2, 60, 32, 1, 0, 0, 0, 50},
      '{"memory_long_stalls", 1, MergeToStream, KeysLongTies, 40, 1, 30, 32, 1, 0, 0, 0, 40},
      '{"spm_blocks_stalls", 0, MergeToSpm, KeysRandom, 8, 3, 32, 32, 0, 0, 0, 0, 50},
      '{"memory_empty", 1, MergeToStream, KeysRandom, 8, 1, 0, 32, 0, 0, 0, 0, 0},
      '{"memory_no_sets", 1, MergeToStream, KeysRandom, 8, 0, 0, 32, 0, 0, 0, 0, 0},
      '{"spm_blocks_8b", 0, MergeToSpm, KeysRandom, 8, 4, 32, 32, 0, 0, 0, 0, 0},
      '{"spm_blocks_equal", 0, MergeToSpm, KeysEqual, 8, 2, 32, 32, 0, 0, 0, 0, 0},
      '{"spm_runs_stream", 0, MergeToStream, KeysRandom, 8, 3, 64, 6, 0, 0, 0, 0, 0},
      '{"spm_runs_long", 0, MergeToStream, KeysLongTies, 40, 2, 16, 4, 0, 0, 0, 0, 0},
      '{"perf_rungen_blocks", 0, MergeToSpm, KeysRandom, 8, 8, 32, 32, 0, 1, 0, 0, 0},
      '{"perf_rungen_runs", 0, MergeToStream, KeysRandom, 8, 2, 1024, 8, 0, 1, 0, 0, 0},
      '{"perf_merge_16b", 1, MergeToStream, KeysRandom, 8, 1, 2048, 32, 0, 1, 0, 0, 0},
      '{"perf_merge_16b_cap24", 1, MergeToStream, KeysRandom, 8, 1, 2048, 32, 0, 1, 24, 0, 0},
      '{"perf_merge_64b_keys", 1, MergeToStream, KeysSparse, 64, 1, 512, 32, 0, 1, 0, 0, 0},
      '{"perf_merge_64b_keys_cap24", 1, MergeToStream, KeysSparse, 64, 1, 512, 32, 0, 1, 24, 0, 0},
      '{"perf_merge_sorted", 1, MergeToStream, KeysSkewed, 8, 1, 2048, 32, 0, 1, 0, 0, 0},
      '{"perf_merge_reverse", 1, MergeToStream, KeysReverse, 8, 1, 2048, 32, 0, 1, 0, 0, 0},
      '{"perf_merge_few_keys", 1, MergeToStream, KeysFew, 8, 1, 2048, 32, 0, 1, 0, 0, 0},
      '{"perf_merge_equal", 1, MergeToStream, KeysEqual, 8, 1, 2048, 32, 0, 1, 0, 0, 0},
      '{"perf_merge_64b_sorted", 1, MergeToStream, KeysSkewed, 64, 1, 512, 32, 0, 1, 0, 0, 0},
      '{"perf_merge_64b_equal", 1, MergeToStream, KeysEqual, 64, 1, 512, 32, 0, 1, 0, 0, 0},
      '{"perf_rungen_sorted", 0, MergeToSpm, KeysSkewed, 8, 8, 32, 32, 0, 1, 0, 0, 0},
      '{"perf_rungen_reverse", 0, MergeToSpm, KeysReverse, 8, 8, 32, 32, 0, 1, 0, 0, 0},
      '{"perf_rungen_runs_sorted", 0, MergeToStream, KeysSkewed, 8, 2, 1024, 8, 0, 1, 0, 0, 0},
      '{"perf_merge_1m", 1, MergeToStream, KeysRandom, 8, 1, 32768, 32, 0, 1, 0, 0, 0},
      '{"perf_merge_1m_cap24", 1, MergeToStream, KeysRandom, 8, 1, 32768, 32, 0, 1, 24, 0, 0}
  };

  int unsigned watchdog_cycles = 2000000;

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("test=%s", only_test));
    quick = $test$plusargs("quick");
    // Every quick test ends within 10,000 cycles, so a hang is caught early
    if (quick) watchdog_cycles = 200000;
    void'($value$plusargs("spm_latency=%d", spm_latency));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($urandom(seed));
    cmd_valid      = 1'b0;
    leaf_valid     = 1'b0;
    in_token_valid = 1'b0;
    job_kill       = '0;
    cmd            = '0;
    leaf           = '0;
    in_token       = '0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(5);

    for (int t = 0; t < NumTests; t++) begin
      if (!selected(tests[t].name)) continue;
      // The full-size run takes minutes and runs only when named
      if (only_test == "" && tests[t].records > 16384) continue;
      if (debug) $display("start %s", tests[t].name);
      stall_pct = tests[t].perf ? 5 : 10;
      if (tests[t].stall != 0) stall_pct = tests[t].stall;
      mem_latency = tests[t].perf ? 300 : 40;
      refill_cap  = (tests[t].refill_cap != 0) ? tests[t].refill_cap : OpwDefaultCfg.RdRefillCap;
      if (tests[t].from_memory) begin
        run_memory_pass(tests[t].name, tests[t].kind, tests[t].key_bytes, tests[t].sets,
                        tests[t].records, tests[t].ways, tests[t].ragged, tests[t].skip);
      end else begin
        run_spm_pass(tests[t].name, tests[t].kind, tests[t].key_bytes, tests[t].sets,
                     tests[t].records, tests[t].dst, tests[t].ways);
      end
    end

    if (selected("pool_choice")) run_pool_choice("pool_choice");
    if (selected("pool_lead")) run_pool_lead("pool_lead");
    run_prefix_tests();
    if (selected("kill_mid_pass")) run_interrupted("kill_mid_pass", 1'b0);
    if (selected("reset_mid_pass")) run_interrupted("reset_mid_pass", 1'b1);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "merge unit test failed");
    $finish;
  end

  int unsigned test_start_cycle = 0;

  initial begin
    #1;
    while (cycle - test_start_cycle < watchdog_cycles) #2;
    $display("watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
