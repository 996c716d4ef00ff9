// =============================================================================
// opw_part_out.sv : Staging flushes, header and burst writes
// =============================================================================

module opw_part_out
  import opw_pkg::*;
  import opw_part_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_sync_ni,
    input  logic                         flush_i,
    input  logic                         kill_i,
    input  job_id_t                      job_i,
    input  pasid_t                       pasid_i,
    input  addr_t                        out_base_i,
    input  logic      [             3:0] bits_i,
    input  lanes_t                       lanes_i,
    input  flush_t                       stage_i,
    input  logic                         stage_valid_i,
    output logic                         stage_ready_o,
    input  part_t     [ScatterBanks-1:0] query_part_i,
    input  ring_t     [ScatterBanks-1:0] query_ring_i,
    input  staged_t   [ScatterBanks-1:0] query_slot_i,
    output logic      [ScatterBanks-1:0] hazard_o,
    input  logic                         wr_accept_i,
    output spm_req_t                     spm_rd_req_o,
    output logic                         spm_rd_req_valid_o,
    input  logic                         spm_rd_req_ready_i,
    input  spm_rsp_t                     spm_rd_rsp_i,
    input  logic                         spm_rd_rsp_valid_i,
    input  logic                         header_i,
    output logic                         header_done_o,
    output logic                         count_re_o,
    output part_t                        count_addr_o,
    input  count_t                       count_i,
    output wr_burst_t                    wr_aw_o,
    output logic                         wr_aw_valid_o,
    input  logic                         wr_aw_ready_i,
    output wr_beat_t                     wr_w_o,
    output logic                         wr_w_valid_o,
    input  logic                         wr_w_ready_i,
    output logic                         reads_idle_o,
    output logic                         idle_o,
    output logic                         quiet_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned QueueWidth = $clog2(FlushEntries);
  localparam int unsigned AwDepth = 4;
  localparam int unsigned BufCountWidth = $clog2(BeatBufDepth + 1);
  localparam int unsigned AwCountWidth = $clog2(AwDepth + 1);
  localparam int unsigned OwedWidth = 8;
  localparam int unsigned EntryWidth = MaxPartBits + 2;
  localparam int unsigned EntriesPerBeat = BeatBytes / 8;
  localparam int unsigned ProductWidth = CountWidth + 3;

  logic       [BufCountWidth-1:0] beat_count;
  logic       [BufCountWidth-1:0] meta_count;
  logic       [ AwCountWidth-1:0] aw_count;
  logic                           aw_in_ready;
  logic                           aw_push;
  wr_burst_t                      aw_push_data;
  logic                           beat_push;
  out_beat_t                      beat_push_data;
  logic                           meta_push;
  beat_meta_t                     meta_push_data;
  logic                           meta_out_valid;
  beat_meta_t                     meta_out;

  // ===========================================================================
  // Flush queue
  // ===========================================================================

  flush_t     [ FlushEntries-1:0] queue_q;
  logic       [ FlushEntries-1:0] wait_q;
  logic       [   QueueWidth-1:0] head_q;
  logic       [   QueueWidth-1:0] tail_q;
  logic       [     QueueWidth:0] queue_count_q;
  staged_t                        read_count_q;
  logic                           queue_push;
  logic                           queue_pop;
  flush_t                         head;

  // A flush arrives one cycle after the bank queued it and is always taken,
  // so the room offered to the banks leaves a place for it
  assign stage_ready_o = (queue_count_q + (QueueWidth + 1)'(stage_valid_i) <
                          (QueueWidth + 1)'(FlushEntries));
  assign queue_push = stage_valid_i;
  assign head = queue_q[head_q];

  // A staging slot is free again only once the flush reading it was granted
  always_comb begin
    hazard_o = '0;
    for (int b = 0; b < ScatterBanks; b++) begin
      for (int e = 0; e < FlushEntries; e++) begin
        logic [QueueWidth-1:0] age;
        age = QueueWidth'(e) - head_q;
        if ((QueueWidth + 1)'(age) < queue_count_q && queue_q[e].part == query_part_i[b] &&
            queue_q[e].ring == query_ring_i[b] && query_slot_i[b] < queue_q[e].lines &&
            (age != '0 || query_slot_i[b] >= read_count_q)) begin
          hazard_o[b] = 1'b1;
        end
      end
      if (stage_valid_i && stage_i.part == query_part_i[b] && stage_i.ring == query_ring_i[b] &&
          query_slot_i[b] < stage_i.lines) begin
        hazard_o[b] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      tail_q        <= '0;
      queue_count_q <= '0;
      wait_q        <= '0;
    end else if (flush_i) begin
      head_q        <= '0;
      tail_q        <= '0;
      queue_count_q <= '0;
      wait_q        <= '0;
    end else begin
      // The last line of a flush was in the write register when it was
      // queued, and an accept in the cycle of the push has written it
      if (wr_accept_i) wait_q <= '0;
      if (queue_push) begin
        tail_q         <= tail_q + QueueWidth'(1);
        wait_q[tail_q] <= stage_i.wait_write && !wr_accept_i;
      end
      if (queue_pop) head_q <= head_q + QueueWidth'(1);
      queue_count_q <= queue_count_q + (QueueWidth + 1)'(queue_push) - (QueueWidth + 1)'(queue_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_push) queue_q[tail_q] <= stage_i;
  end

  // ===========================================================================
  // Staging reads
  // ===========================================================================

  // A read is issued only while its data has a place in the beat buffer,
  // because read responses cannot be held back

  logic can_read;
  logic read_last;
  logic read_offer_q;
  logic read_fire;

  assign read_last = (read_count_q == head.lines - staged_t'(1));
  assign can_read  = (queue_count_q != '0) && !wait_q[head_q] &&
      (32'(beat_count) + 32'(meta_count) < BeatBufDepth) && (!read_last || aw_in_ready);
  assign spm_rd_req_valid_o = can_read && (!kill_i || read_offer_q);
  assign read_fire = spm_rd_req_valid_o && spm_rd_req_ready_i;
  assign queue_pop = read_fire && read_last;

  always_comb begin
    spm_rd_req_o       = '0;
    spm_rd_req_o.write = 1'b0;
    spm_rd_req_o.line  = head.slot + spm_line_t'(read_count_q);
    spm_rd_req_o.job   = job_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_count_q <= '0;
      read_offer_q <= 1'b0;
    end else if (flush_i) begin
      read_count_q <= '0;
      read_offer_q <= 1'b0;
    end else begin
      read_offer_q <= spm_rd_req_valid_o && !spm_rd_req_ready_i;
      if (read_fire) read_count_q <= read_last ? '0 : read_count_q + staged_t'(1);
    end
  end

  always_comb begin
    meta_push_data.last      = read_last;
    meta_push_data.lane_mask = '1;
    if (read_last && head.last_lanes != 2'd0) begin
      meta_push_data.lane_mask = lane_mask_t'((4'd1 << head.last_lanes) - 4'd1);
    end
  end

  assign meta_push = read_fire;

  // Scratchpad ECC errors reach the scheduler from opw_spm itself
  logic unused_rsp;
  assign unused_rsp = ^{spm_rd_rsp_i.corrected, spm_rd_rsp_i.uncorrectable, head.part, head.ring,
                        head.wait_write};

  // Reads are issued only with room, so neither FIFO needs its ready
  /* verilator lint_off PINCONNECTEMPTY */
  opw_fifo #(
      .T    (beat_meta_t),
      .Depth(BeatBufDepth)
  ) u_meta (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (meta_push_data),
      .in_valid_i (meta_push),
      .in_ready_o (),
      .out_data_o (meta_out),
      .out_valid_o(meta_out_valid),
      .out_ready_i(spm_rd_rsp_valid_i),
      .count_o    (meta_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Header
  // ===========================================================================

  // Entries are produced one a cycle, first the counts, then the offsets
  // from a running sum of partition lines

  logic                                  gen_q;
  logic       [    EntryWidth-1:0]       entry_q;
  logic       [    EntryWidth-1:0]       entry_total;
  logic                                  gen_issue;
  logic       [               2:0]       gen_valid_q;
  logic       [               2:0]       gen_offset_q;
  logic       [               2:0]       gen_close_q;
  logic       [               2:0]       gen_slot_q    [3];
  count_t                                gen_count_q   [2];
  logic       [  ProductWidth-1:0]       gen_product;
  logic       [  ProductWidth-1:0]       gen_product_q;
  line_t                                 gen_lines_q;
  line_t                                 offset_q;
  line_t                                 header_lines;
  logic       [              63:0]       entry_value;
  logic       [EntriesPerBeat-1:0][63:0] assembly_q;
  logic       [EntriesPerBeat-1:0][63:0] assembled;
  logic                                  header_beat;
  lane_mask_t                            header_mask;
  logic       [               8:0]       beats_left_q;
  logic       [               4:0]       burst_done_q;
  logic       [               4:0]       burst_len_q;
  logic       [               4:0]       burst_len;
  logic       [               6:0]       page_room;
  addr_t                                 burst_addr_q;
  logic                                  burst_last;
  logic                                  header_done_q;

  assign entry_total = EntryWidth'(2) << bits_i;
  assign header_lines = (bits_i <= 4'd2) ? line_t'(1) : line_t'(1) << (bits_i - 4'd2);
  assign header_mask = (bits_i == 4'd0) ? 4'b0001 : ((bits_i == 4'd1) ? 4'b0011 : 4'b1111);
  assign gen_issue    = gen_q && (32'(beat_count) < BeatBufDepth - 4) && (32'(aw_count) < 2) &&
      !kill_i;

  assign count_re_o = gen_issue;
  assign count_addr_o = part_t'(entry_q & ((EntryWidth'(1) << bits_i) - EntryWidth'(1)));

  always_comb begin
    unique case (lanes_i)
      3'd1:    gen_product = ProductWidth'(count_i);
      3'd2:    gen_product = ProductWidth'(count_i) << 1;
      3'd3:    gen_product = ProductWidth'(count_i) + (ProductWidth'(count_i) << 1);
      3'd4:    gen_product = ProductWidth'(count_i) << 2;
      default: gen_product = ProductWidth'(count_i) + (ProductWidth'(count_i) << 2);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q       <= 1'b0;
      entry_q     <= '0;
      gen_valid_q <= '0;
      offset_q    <= '0;
    end else if (flush_i) begin
      gen_q       <= 1'b0;
      gen_valid_q <= '0;
    end else if (header_i) begin
      gen_q    <= 1'b1;
      entry_q  <= '0;
      offset_q <= '0;
    end else begin
      gen_valid_q <= {gen_valid_q[1:0], gen_issue};
      if (gen_issue) begin
        entry_q <= entry_q + EntryWidth'(1);
        if (entry_q == entry_total - EntryWidth'(1)) gen_q <= 1'b0;
      end
      if (gen_valid_q[2] && gen_offset_q[2]) offset_q <= offset_q + gen_lines_q;
    end
  end

  always_ff @(posedge clk_i) begin
    gen_offset_q[0] <= (entry_q >= (EntryWidth'(1) << bits_i));
    gen_close_q[0]  <= (entry_q[2:0] == 3'd7) || (entry_q == entry_total - EntryWidth'(1));
    gen_slot_q[0]   <= entry_q[2:0];
    for (int s = 1; s < 3; s++) begin
      gen_offset_q[s] <= gen_offset_q[s-1];
      gen_close_q[s]  <= gen_close_q[s-1];
      gen_slot_q[s]   <= gen_slot_q[s-1];
    end
    gen_count_q[0] <= count_i;
    gen_count_q[1] <= gen_count_q[0];
    gen_product_q  <= gen_product;
    gen_lines_q    <= line_t'((gen_product_q + ProductWidth'(3)) >> 2);
  end

  assign entry_value = gen_offset_q[2] ? 64'(header_lines + offset_q) << 6 : 64'(gen_count_q[1]);

  always_comb begin
    assembled = assembly_q;
    assembled[gen_slot_q[2]] = entry_value;
  end

  always_ff @(posedge clk_i) begin
    if (gen_valid_q[2]) assembly_q <= assembled;
  end

  assign header_beat = gen_valid_q[2] && gen_close_q[2];

  // Header bursts stop at 4 KiB pages like the flushes
  assign page_room   = 7'(PageLines) - 7'(burst_addr_q[11:6]);
  always_comb begin
    burst_len = burst_len_q;
    if (burst_done_q == '0) begin
      burst_len = 5'(MaxBurstBeats);
      if (9'(burst_len) > beats_left_q) burst_len = beats_left_q[4:0];
      if (7'(burst_len) > page_room) burst_len = page_room[4:0];
    end
  end
  assign burst_last = (burst_done_q + 5'd1 == burst_len);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_left_q  <= '0;
      burst_done_q  <= '0;
      burst_len_q   <= '0;
      burst_addr_q  <= '0;
      header_done_q <= 1'b0;
    end else if (flush_i) begin
      header_done_q <= 1'b0;
    end else if (header_i) begin
      beats_left_q  <= 9'(header_lines);
      burst_done_q  <= '0;
      burst_addr_q  <= out_base_i;
      header_done_q <= 1'b0;
    end else if (header_beat) begin
      beats_left_q <= beats_left_q - 9'd1;
      burst_len_q  <= burst_len;
      if (burst_last) begin
        burst_done_q <= '0;
        burst_addr_q <= burst_addr_q + (addr_t'(burst_len) << 6);
      end else begin
        burst_done_q <= burst_done_q + 5'd1;
      end
      if (beats_left_q == 9'd1) header_done_q <= 1'b1;
    end
  end

  assign header_done_o = header_done_q;

  // ===========================================================================
  // Beat buffer and bursts
  // ===========================================================================

  always_comb begin
    beat_push      = spm_rd_rsp_valid_i || header_beat;
    beat_push_data = '0;
    if (spm_rd_rsp_valid_i) begin
      beat_push_data.data      = spm_rd_rsp_i.rdata;
      beat_push_data.lane_mask = meta_out.lane_mask;
      beat_push_data.last      = meta_out.last;
    end else begin
      beat_push_data.data      = assembled;
      beat_push_data.lane_mask = header_mask;
      beat_push_data.last      = burst_last;
    end

    aw_push            = queue_pop || (header_beat && burst_last);
    aw_push_data       = '0;
    aw_push_data.pasid = pasid_i;
    aw_push_data.job   = job_i;
    if (queue_pop) begin
      aw_push_data.addr  = out_base_i + (addr_t'(head.mem_line) << 6);
      aw_push_data.beats = head.lines;
    end else begin
      aw_push_data.addr  = burst_addr_q;
      aw_push_data.beats = burst_len;
    end
  end

  out_beat_t                 beat_out;
  logic                      beat_out_valid;
  wr_burst_t                 aw_out;
  logic                      aw_out_valid;
  logic                      aw_offer_q;
  logic                      aw_fire;
  logic                      w_fire;
  logic      [OwedWidth-1:0] owed_q;

  // The beat RAM output register drives W directly. The next beat is read
  // in the cycle the current one is taken, so W runs at one beat a cycle.
  localparam int unsigned BeatPtrWidth = $clog2(BeatBufDepth);

  logic [ BeatPtrWidth-1:0] beat_write_q;
  logic [ BeatPtrWidth-1:0] beat_read_q;
  logic [BufCountWidth-1:0] beat_stored_q;
  logic                     beat_read;

  assign beat_read  = (beat_stored_q != '0) && (!beat_out_valid || w_fire);
  assign beat_count = beat_stored_q + BufCountWidth'(beat_out_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_write_q   <= '0;
      beat_read_q    <= '0;
      beat_stored_q  <= '0;
      beat_out_valid <= 1'b0;
    end else if (flush_i) begin
      beat_write_q   <= '0;
      beat_read_q    <= '0;
      beat_stored_q  <= '0;
      beat_out_valid <= 1'b0;
    end else begin
      if (beat_push) beat_write_q <= beat_write_q + BeatPtrWidth'(1);
      if (beat_read) beat_read_q <= beat_read_q + BeatPtrWidth'(1);
      beat_stored_q <= beat_stored_q + BufCountWidth'(beat_push) - BufCountWidth'(beat_read);
      if (beat_read) beat_out_valid <= 1'b1;
      else if (w_fire) beat_out_valid <= 1'b0;
    end
  end

  opw_ram_1r1w #(
      .Depth(BeatBufDepth),
      .Width($bits(out_beat_t))
  ) u_beats (
      .clk_i  (clk_i),
      .we_i   (beat_push),
      .waddr_i(beat_write_q),
      .wdata_i(beat_push_data),
      .re_i   (beat_read),
      .raddr_i(beat_read_q),
      .rdata_o(beat_out)
  );

  opw_fifo #(
      .T    (wr_burst_t),
      .Depth(AwDepth)
  ) u_aw (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (aw_push_data),
      .in_valid_i (aw_push),
      .in_ready_o (aw_in_ready),
      .out_data_o (aw_out),
      .out_valid_o(aw_out_valid),
      .out_ready_i(wr_aw_ready_i && (!kill_i || aw_offer_q)),
      .count_o    (aw_count)
  );

  // W beats never run ahead of their AW, so a kill can stop at a burst edge
  assign wr_aw_o       = aw_out;
  assign wr_aw_valid_o = aw_out_valid && (!kill_i || aw_offer_q);
  assign aw_fire       = wr_aw_valid_o && wr_aw_ready_i;
  assign wr_w_valid_o  = beat_out_valid && (owed_q != '0);
  assign w_fire        = wr_w_valid_o && wr_w_ready_i;

  always_comb begin
    wr_w_o.data = beat_out.data;
    wr_w_o.last = beat_out.last;
    for (int l = 0; l < LanesPerBeat; l++) begin
      wr_w_o.strb[l*LaneBytes+:LaneBytes] = {LaneBytes{beat_out.lane_mask[l]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q     <= '0;
      aw_offer_q <= 1'b0;
    end else if (flush_i) begin
      owed_q     <= '0;
      aw_offer_q <= 1'b0;
    end else begin
      aw_offer_q <= wr_aw_valid_o && !wr_aw_ready_i;
      owed_q     <= owed_q + (aw_fire ? OwedWidth'(aw_out.beats) : '0) - OwedWidth'(w_fire);
    end
  end

  assign reads_idle_o = (queue_count_q == '0) && (meta_count == '0);
  assign idle_o = reads_idle_o && !gen_q && (gen_valid_q == '0) && (beat_count == '0) &&
      (aw_count == '0) && (owed_q == '0);
  assign quiet_o = !spm_rd_req_valid_o && (meta_count == '0) && (owed_q == '0) && !aw_offer_q;

`ifndef SYNTHESIS
  read_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spm_rd_req_valid_o && !spm_rd_req_ready_i |=> spm_rd_req_valid_o && $stable(
      spm_rd_req_o
  ));

  aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_aw_valid_o && !wr_aw_ready_i |=> wr_aw_valid_o && $stable(
      wr_aw_o
  ));

  w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_w_valid_o && !wr_w_ready_i |=> wr_w_valid_o && $stable(
      wr_w_o
  ));

  response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spm_rd_rsp_valid_i |-> meta_out_valid);

  beat_buffer_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_push |-> 32'(beat_count) < BeatBufDepth);

  aw_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_push |-> aw_in_ready);

  flush_queue_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_i |-> queue_count_q < (QueueWidth + 1)'(FlushEntries));

  no_response_and_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(spm_rd_rsp_valid_i && header_beat));

  burst_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_push |-> (13'(aw_push_data.addr[11:0]) + (13'(aw_push_data.beats) << 6)) <= 13'(PageBytes));
`endif

endmodule
