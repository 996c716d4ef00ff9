// =============================================================================
// opw_wr_stream.sv : Record stream compaction, packing and burst forming
// =============================================================================

module opw_wr_stream
  import opw_pkg::*;
#(
    parameter int unsigned BeatDepth = 32
) (
    input  logic                 clk_i,
    input  logic                 rst_sync_ni,
    input  stream_cfg_t          cfg_i,
    input  logic                 cfg_valid_i,
    // Set ends (eos) need no action here: records pack across them
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_beat_t           in_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    input  job_mask_t            job_kill_next_i,
    // bursts ready for AW
    output addr_t                burst_addr_o,
    output logic           [4:0] burst_beats_o,
    output logic                 burst_valid_o,
    input  logic                 burst_ready_i,
    // W beats in burst order
    output beat_t                wdata_o,
    output strb_t                wstrb_o,
    output logic                 wvalid_o,
    input  logic                 wready_i,
    // B responses of this stream
    input  logic                 b_done_i,
    input  logic                 b_error_i,
    output stream_status_t       status_o,
    output job_id_t              job_o,
    output job_id_t              load_job_o,
    output logic                 load_wait_o,
    output pasid_t               pasid_o,
    output logic                 busy_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  // The kill mask is registered and indexed by the stream's own job, so a
  // kill of the previous job never reaches a stream that was loaded again
  job_mask_t job_kill_i;
  logic      kill_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) job_kill_i <= '0;
    else job_kill_i <= job_kill_next_i;
  end

  localparam int unsigned DivSteps = 64;
  localparam int unsigned OutWidth = $clog2(2 * BeatDepth + 1);

  // Bursts close at 16 beats or a page end, so eight descriptors cover the beat
  // queue. Short bursts at the ends of a region only stall the packer briefly.
  localparam int unsigned BurstDepth = 8;
  localparam int unsigned BeatAddrWidth = AxiAddrWidth - 6;

  // The FIFO counts are not needed: ready covers the space check
  /* verilator lint_off PINCONNECTEMPTY */

  typedef enum logic [2:0] {
    SIdle,
    SSetup,
    SRun,
    SDrain,
    SKilled,
    SReload,
    SDone
  } state_e;

  typedef struct packed {
    beat_t data;
    strb_t strb;
  } wbeat_t;

  typedef struct packed {
    logic [BeatAddrWidth-1:0] beat_addr;
    logic [4:0]               beats;
  } burst_t;

  function automatic logic more_than(input logic [63:0] value, input logic [2:0] count);
    more_than = (value[63:3] != '0) || (value[2:0] > count);
  endfunction

  function automatic logic [127:0] lane_mask(input logic [7:0] count);
    lane_mask = '0;
    for (int i = 0; i < 16; i++) lane_mask[8*i+:8] = {8{8'(i) < count}};
  endfunction

  function automatic logic [63:0] byte_mask(input logic [6:0] count);
    byte_mask = '0;
    for (int i = 0; i < 64; i++) byte_mask[i] = (7'(i) < count);
  endfunction

  state_e           state_q;
  job_id_t          job_q;
  job_id_t          load_job_q;
  pasid_t           pasid_q;
  rec_shape_t       shape_q;
  logic             compact_q;
  logic       [7:0] out_bytes_q;
  logic       [7:0] record_bytes;
  logic       [2:0] record_lanes;

  assign record_bytes = compact_q ? out_bytes_q : shape_q.slot_bytes;
  assign record_lanes = shape_q.slot_bytes[6:4];

  // ===========================================================================
  // Capacity in records, by restoring division at load
  // ===========================================================================

  logic [62:0] quotient_q;
  logic [ 7:0] remainder_q;
  logic [63:0] dividend_q;
  logic [ 6:0] div_step_q;
  logic [ 8:0] trial;

  assign trial = {remainder_q, dividend_q[63]};

  always_ff @(posedge clk_i) begin
    if (cfg_valid_i) begin
      dividend_q  <= cfg_i.limit_bytes;
      remainder_q <= '0;
      quotient_q  <= '0;
    end else if (state_q == SSetup) begin
      dividend_q <= {dividend_q[62:0], 1'b0};
      if (trial >= {1'b0, record_bytes}) begin
        remainder_q <= 8'(trial - {1'b0, record_bytes});
        quotient_q  <= {quotient_q[61:0], 1'b1};
      end else begin
        remainder_q <= trial[7:0];
        quotient_q  <= {quotient_q[61:0], 1'b0};
      end
    end
  end

  // ===========================================================================
  // Stage A: record decisions and lane compaction
  // ===========================================================================

  logic [ 63:0]        skip_left_q;
  logic [ 63:0]        cap_left_q;
  logic [  2:0]        phase_q;
  logic                keep_q;
  logic                full_q;
  logic                a_ready;
  logic                a_take;
  logic                a_valid_q;
  logic                a_eop_q;
  logic [  3:0][127:0] a_lane_q;
  logic [  3:0][  4:0] a_len_q;

  logic [  2:0]        phase;
  logic                keep;
  logic                full;
  logic [  2:0]        skipped;
  logic [  2:0]        kept;
  logic [  3:0][127:0] lane_out;
  logic [  3:0][  4:0] lane_len;
  logic [127:0]        lane;
  logic [  7:0]        head;
  logic                tail;

  always_comb begin
    lane     = '0;
    head     = '0;
    tail     = 1'b0;
    phase    = phase_q;
    keep     = keep_q;
    full     = full_q;
    skipped  = '0;
    kept     = '0;
    lane_out = '0;
    lane_len = '0;
    for (int j = 0; j < LanesPerBeat; j++) begin
      if (3'(j) < in_i.lanes) begin
        if (phase == 3'd0) begin
          if (more_than(skip_left_q, skipped)) begin
            keep    = 1'b0;
            skipped = skipped + 3'd1;
          end else if (!full && more_than(cap_left_q, kept)) begin
            keep = 1'b1;
            kept = kept + 3'd1;
          end else begin
            keep = 1'b0;
            full = 1'b1;
          end
        end
        lane = in_i.data[128*j+:128];
        tail = (phase == record_lanes - 3'd1);
        if (shape_q.key_bytes <= 8'({phase, 4'd0})) begin
          head = 8'd0;
        end else if (shape_q.key_bytes - {phase, 4'd0} >= 8'd16) begin
          head = 8'd16;
        end else begin
          head = shape_q.key_bytes - {phase, 4'd0};
        end
        if (!keep) begin
          lane_len[j] = 5'd0;
        end else if (!compact_q) begin
          lane_out[j] = lane;
          lane_len[j] = 5'd16;
        end else if (tail) begin
          // Key bytes that reach into the last lane are followed by the row ID
          lane_out[j] = (lane & lane_mask(head)) | (128'(lane[127:64]) << {head[3:0], 3'd0});
          lane_len[j] = 5'(head) + 5'd8;
        end else begin
          lane_out[j] = lane & lane_mask(head);
          lane_len[j] = 5'(head);
        end
        phase = tail ? 3'd0 : phase + 3'd1;
      end
    end
  end

  assign a_take = in_valid_i && in_ready_o && (state_q == SRun);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      a_eop_q   <= 1'b0;
      phase_q   <= '0;
      keep_q    <= 1'b0;
      full_q    <= 1'b0;
    end else begin
      if (cfg_valid_i) begin
        phase_q <= '0;
        keep_q  <= 1'b0;
        full_q  <= 1'b0;
      end else if (a_take) begin
        phase_q <= phase;
        keep_q  <= keep;
        full_q  <= full;
      end
      if (cfg_valid_i || state_q == SKilled) begin
        a_valid_q <= 1'b0;
      end else if (a_ready) begin
        a_valid_q <= a_take;
        a_eop_q   <= in_i.eop;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_valid_i) begin
      skip_left_q <= cfg_i.skip_records;
    end else if (a_take) begin
      skip_left_q <= skip_left_q - 64'(skipped);
    end
    if (state_q == SSetup && div_step_q == 7'(DivSteps - 1)) begin
      cap_left_q <= {quotient_q, trial >= {1'b0, record_bytes}};
    end else if (a_take) begin
      cap_left_q <= cap_left_q - 64'(kept);
    end
    if (a_take && a_ready) begin
      a_lane_q <= lane_out;
      a_len_q  <= lane_len;
    end
  end

  // ===========================================================================
  // Stage B: lane concatenation
  // ===========================================================================

  logic        b_ready;
  logic        b_valid_q;
  logic        b_eop_q;
  beat_t       b_chunk_q;
  logic  [6:0] b_total_q;
  beat_t       chunk;
  logic  [6:0] total;

  always_comb begin
    logic [6:0] offset;
    chunk  = '0;
    offset = '0;
    for (int j = 0; j < LanesPerBeat; j++) begin
      chunk  = chunk | (AxiDataWidth'(a_lane_q[j]) << {offset, 3'd0});
      offset = offset + 7'(a_len_q[j]);
    end
    total = offset;
  end

  assign a_ready = !a_valid_q || b_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_eop_q   <= 1'b0;
    end else if (cfg_valid_i || state_q == SKilled) begin
      b_valid_q <= 1'b0;
    end else if (b_ready) begin
      b_valid_q <= a_valid_q;
      b_eop_q   <= a_eop_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_ready && a_valid_q) begin
      b_chunk_q <= chunk;
      b_total_q <= total;
    end
  end

  // ===========================================================================
  // Stage C: pack at the output address and form bursts
  // ===========================================================================

  logic   [              63:0] addr_q;
  beat_t                       hold_q;
  strb_t                       hold_strb_q;
  logic                        flush_q;
  logic   [               4:0] burst_count_q;
  logic   [ BeatAddrWidth-1:0] burst_start_q;
  logic                        beat_ready;
  logic                        desc_ready;
  logic                        room;
  logic   [2*AxiDataWidth-1:0] placed;
  logic   [2*AxiStrbWidth-1:0] placed_strb;
  logic   [               7:0] fill;
  logic                        c_take;
  logic                        emit;
  logic                        final_beat;
  wbeat_t                      emit_beat;
  logic   [ BeatAddrWidth-1:0] emit_addr;
  logic                        close;
  logic                        flush_needed;
  logic                        burst_head_valid;
  logic   [               4:0] close_beats;
  logic   [ BeatAddrWidth-1:0] close_start;
  logic   [              63:0] bytes_q;
  logic   [              63:0] rows_q;

  assign room = beat_ready && desc_ready;
  assign b_ready = !b_valid_q || (room && !flush_q);
  assign c_take = b_valid_q && room && !flush_q;
  assign placed = (2 * AxiDataWidth)'(b_chunk_q) << {addr_q[5:0], 3'd0};
  assign placed_strb = (2 * AxiStrbWidth)'(byte_mask(b_total_q)) << addr_q[5:0];
  assign fill = 8'(addr_q[5:0]) + 8'(b_total_q);

  // At the end of the pass a partial beat is left in hold and goes out one cycle later
  assign flush_needed = b_eop_q &&
      ((fill > 8'd64) || (fill < 8'd64 && (hold_strb_q != '0 || b_total_q != '0)));

  always_comb begin
    emit = 1'b0;
    final_beat = 1'b0;
    emit_beat = '{
        data: hold_q | placed[AxiDataWidth-1:0],
        strb: hold_strb_q | placed_strb[AxiStrbWidth-1:0]
    };
    emit_addr = addr_q[63:6];
    if (flush_q) begin
      emit       = (hold_strb_q != '0);
      final_beat = 1'b1;
      emit_beat  = '{data: hold_q, strb: hold_strb_q};
    end else if (c_take && fill >= 8'd64) begin
      emit       = 1'b1;
      final_beat = b_eop_q && (fill == 8'd64);
    end
  end

  // A burst closes at 16 beats, at a 4 KiB page end or at the end of the pass
  always_comb begin
    close       = 1'b0;
    close_beats = burst_count_q;
    close_start = burst_start_q;
    if (emit) begin
      close_beats = burst_count_q + 5'd1;
      if (burst_count_q == '0) close_start = emit_addr;
      close = (close_beats == 5'(MaxBurstBeats)) || (emit_addr[5:0] == 6'h3f) || final_beat;
    end else if (final_beat || (c_take && b_eop_q && !flush_needed)) begin
      close = (burst_count_q != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q       <= 1'b0;
      burst_count_q <= '0;
      hold_strb_q   <= '0;
    end else if (cfg_valid_i || state_q == SKilled) begin
      flush_q       <= 1'b0;
      burst_count_q <= '0;
      hold_strb_q   <= '0;
    end else begin
      if (flush_q && room) begin
        flush_q     <= 1'b0;
        hold_strb_q <= '0;
      end else if (c_take) begin
        flush_q <= flush_needed;
        hold_strb_q <= (fill >= 8'd64) ? placed_strb[2*AxiStrbWidth-1:AxiStrbWidth] :
            hold_strb_q | placed_strb[AxiStrbWidth-1:0];
      end
      if ((flush_q && room) || c_take) begin
        if (close) burst_count_q <= '0;
        else if (emit) burst_count_q <= burst_count_q + 5'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_valid_i) begin
      addr_q  <= cfg_i.base;
      bytes_q <= '0;
      rows_q  <= '0;
      hold_q  <= '0;
    end else begin
      if (c_take) begin
        addr_q <= addr_q + 64'(b_total_q);
        bytes_q <= bytes_q + 64'(b_total_q);
        hold_q  <= (fill >= 8'd64) ? placed[2*AxiDataWidth-1:AxiDataWidth] :
            hold_q | placed[AxiDataWidth-1:0];
      end
      if (flush_q && room) hold_q <= '0;
      if (a_take) rows_q <= rows_q + 64'(kept);
    end
    if (((flush_q && room) || c_take) && emit && burst_count_q == '0) burst_start_q <= emit_addr;
  end

  // ===========================================================================
  // Beat and burst queues
  // ===========================================================================

  logic   [OutWidth-1:0] w_owed_q;
  logic   [OutWidth-1:0] b_owed_q;
  logic                  queue_flush;
  wbeat_t                w_head;
  burst_t                burst_head;

  logic                  draining;
  logic                  reload;

  // A killed stream that is loaded again while writes of the old job are on
  // the port keeps their beats and waits in SReload until every B is back.
  assign draining    = (state_q == SKilled) || (state_q == SReload);
  assign reload      = cfg_valid_i && (state_q == SKilled) && (b_owed_q != '0);
  assign queue_flush = draining && (w_owed_q == '0) && !burst_ready_i;

  opw_fifo #(
      .T    (wbeat_t),
      .Depth(BeatDepth)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (queue_flush || (cfg_valid_i && !reload)),
      .in_data_i  (emit_beat),
      .in_valid_i (emit && ((flush_q && room) || c_take)),
      .in_ready_o (beat_ready),
      .out_data_o (w_head),
      .out_valid_o(wvalid_o),
      .out_ready_i(wready_i),
      .count_o    ()
  );

  opw_fifo #(
      .T    (burst_t),
      .Depth(BurstDepth)
  ) u_bursts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (queue_flush || (cfg_valid_i && !reload)),
      .in_data_i  ('{beat_addr: close_start, beats: close_beats}),
      .in_valid_i (close && ((flush_q && room) || c_take)),
      .in_ready_o (desc_ready),
      .out_data_o (burst_head),
      .out_valid_o(burst_head_valid),
      .out_ready_i(burst_ready_i),
      .count_o    ()
  );

  assign burst_valid_o = burst_head_valid && !draining;
  assign wdata_o       = w_head.data;
  assign wstrb_o       = w_head.strb;
  assign burst_addr_o  = {burst_head.beat_addr, 6'd0};
  assign burst_beats_o = burst_head.beats;

  // ===========================================================================
  // Stream state
  // ===========================================================================

  logic pipe_empty;
  logic error_q;

  assign pipe_empty = !a_valid_q && !b_valid_q && !flush_q && !wvalid_o && !burst_head_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= SIdle;
      div_step_q <= '0;
      w_owed_q   <= '0;
      b_owed_q   <= '0;
      error_q    <= 1'b0;
    end else begin
      if (burst_ready_i && burst_valid_o) begin
        w_owed_q <= w_owed_q + OutWidth'(burst_beats_o) - OutWidth'(wvalid_o && wready_i);
      end else if (wvalid_o && wready_i) begin
        w_owed_q <= w_owed_q - OutWidth'(1);
      end
      b_owed_q <= b_owed_q + OutWidth'(burst_ready_i && burst_valid_o) - OutWidth'(b_done_i);
      if (b_done_i && b_error_i) error_q <= 1'b1;

      case (state_q)
        SSetup: begin
          div_step_q <= div_step_q + 7'd1;
          if (div_step_q == 7'(DivSteps - 1)) state_q <= SRun;
        end
        SRun: if (a_take && in_i.eop) state_q <= SDrain;
        SDrain: if (pipe_empty && b_owed_q == '0) state_q <= SDone;
        SKilled: begin
          if (w_owed_q == '0 && b_owed_q == '0 && !burst_head_valid && !wvalid_o) state_q <= SDone;
        end
        SReload: begin
          if (w_owed_q == '0 && b_owed_q == '0) begin
            state_q    <= SSetup;
            div_step_q <= '0;
            error_q    <= 1'b0;
          end
        end
        default: ;
      endcase
      if ((state_q == SSetup || state_q == SRun || state_q == SDrain) && kill_i) begin
        state_q <= SKilled;
      end
      if (cfg_valid_i) begin
        state_q    <= reload ? SReload : SSetup;
        div_step_q <= '0;
        error_q    <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_valid_i && !reload) job_q <= cfg_i.job;
    if (state_q == SReload && w_owed_q == '0 && b_owed_q == '0) job_q <= load_job_q;
    if (cfg_valid_i) begin
      load_job_q  <= cfg_i.job;
      pasid_q     <= cfg_i.pasid;
      shape_q     <= cfg_i.shape;
      compact_q   <= cfg_i.compact;
      out_bytes_q <= cfg_i.out_bytes;
    end
  end

  // A killed stream keeps taking beats and drops them until it is loaded again
  assign in_ready_o = (state_q == SRun && a_ready) || state_q == SKilled;
  assign busy_o = (state_q != SIdle) && (state_q != SDone);
  assign job_o = job_q;
  assign kill_i = job_kill_i[job_q];
  assign load_job_o = load_job_q;
  assign load_wait_o = (state_q == SReload);
  assign pasid_o = pasid_q;
  assign status_o = '{
          rows: rows_q,
          bytes: bytes_q,
          full: full_q,
          done: (state_q == SDone),
          error: error_q
      };

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  load_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_valid_i |-> !busy_o || state_q == SKilled);

  compact_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_valid_i |-> cfg_i.shape.slot_bytes[3:0] == 4'd0 && cfg_i.shape.slot_bytes != 8'd0 &&
      (!cfg_i.compact || cfg_i.out_bytes == cfg_i.shape.key_bytes + 8'd8));

  lanes_only_with_eop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      a_take |-> in_i.lanes <= 3'(LanesPerBeat) && (in_i.lanes != 3'd0 || in_i.eop));

  no_write_owed_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wvalid_o && wready_i |-> w_owed_q != '0 || burst_ready_i);

  response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_done_i |-> b_owed_q != '0);
`endif

endmodule
