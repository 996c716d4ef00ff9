// =============================================================================
// opw_sched_fetch.sv : Descriptor and continuation reads
// =============================================================================

module opw_sched_fetch
  import opw_pkg::*;
  import opw_sched_pkg::*;
#(
    localparam int unsigned DescAddrWidth = $clog2(MaxJobs * DescBeats)
) (
    input  logic                             clk_i,
    input  logic                             rst_sync_ni,
    // requests from the sequencer
    input  fetch_cmd_t                       cmd_i,
    input  logic                             cmd_valid_i,
    output logic                             cmd_ready_o,
    output fetch_done_t                      done_o,
    output logic                             done_valid_o,
    // descriptor RAM read port
    input  logic                             desc_re_i,
    input  logic         [DescAddrWidth-1:0] desc_raddr_i,
    output beat_t                            desc_rdata_o,
    // opw_rd control client
    output rd_ctrl_req_t                     rd_req_o,
    output logic                             rd_req_valid_o,
    input  logic                             rd_req_ready_i,
    // Responses are matched by order, so the tag is not read back
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_ctrl_rsp_t                     rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             rd_rsp_valid_i,
    output logic                             rd_rsp_ready_o,
    // continuation beats as they arrive
    output logic                             cont_beat_valid_o,
    output job_id_t                          cont_beat_job_o,
    output logic         [              2:0] cont_beat_index_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned TrackDepth = 4;
  localparam int unsigned PageBeats = PageBytes / BeatBytes;

  typedef struct packed {
    job_id_t    job;
    logic       cont;
    logic       head;
    logic [3:0] first_beat;
    logic       final_part;
    addr_t      addr;
  } track_t;

  // ===========================================================================
  // Command queue and page split
  // ===========================================================================

  fetch_cmd_t head;
  logic       head_valid;
  logic       head_pop;
  logic       second_q;

  // Occupancy is not needed because the handshakes carry the flow control
  /* verilator lint_off PINCONNECTEMPTY */
  opw_fifo #(
      .T    (fetch_cmd_t),
      .Depth(2)
  ) u_cmd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (cmd_i),
      .in_valid_i (cmd_valid_i),
      .in_ready_o (cmd_ready_o),
      .out_data_o (head),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A 512-byte read that crosses a 4 KiB page goes out as two requests, and
  // a header entry is one beat
  logic [             6:0] beats_to_page_end;
  logic [             3:0] first_beats;
  logic                    split;
  logic [             3:0] part_first_beat;
  logic [             4:0] part_beats;
  logic [AxiAddrWidth-7:0] part_line;

  always_comb begin
    beats_to_page_end = 7'(PageBeats) - {1'b0, head.addr[11:6]};
    split = !head.head && (beats_to_page_end < 7'(DescBeats));
    first_beats = head.head ? 4'd1 : split ? beats_to_page_end[3:0] : 4'(DescBeats);
    part_first_beat = second_q ? first_beats : 4'd0;
    part_beats = second_q ? 5'(4'(DescBeats) - first_beats) : {1'b0, first_beats};
    part_line = head.addr[AxiAddrWidth-1:6] + (second_q ? (AxiAddrWidth - 6)'(first_beats) : '0);
  end

  logic   track_ready;
  logic   request;
  track_t track_in;

  assign request        = head_valid && track_ready;
  assign rd_req_valid_o = request;
  assign head_pop       = request && rd_req_ready_i && (second_q || !split);

  always_comb begin
    rd_req_o            = '0;
    rd_req_o.addr       = {part_line, 6'd0};
    rd_req_o.beats      = part_beats;
    rd_req_o.pasid      = head.pasid;
    rd_req_o.job        = head.job;
    rd_req_o.tag        = QueueIdWidth'({head.cont, head.job});

    track_in            = '0;
    track_in.job        = head.job;
    track_in.cont       = head.cont;
    track_in.head       = head.head;
    track_in.first_beat = part_first_beat;
    track_in.final_part = second_q || !split;
    track_in.addr       = {part_line, 6'd0};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
    end else if (request && rd_req_ready_i) begin
      second_q <= split && !second_q;
    end
  end

  // ===========================================================================
  // Response tracking
  // ===========================================================================

  track_t       track_head;
  logic         track_valid;
  logic         beat_take;
  logic         part_end;
  logic   [3:0] beat_q;
  logic         error_q;
  addr_t        error_addr_q;
  logic         rsp_ready_q;

  /* verilator lint_off PINCONNECTEMPTY */
  opw_fifo #(
      .T    (track_t),
      .Depth(TrackDepth)
  ) u_track_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (track_in),
      .in_valid_i (request && rd_req_ready_i),
      .in_ready_o (track_ready),
      .out_data_o (track_head),
      .out_valid_o(track_valid),
      .out_ready_i(part_end),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Ready is held low in reset so that nothing is accepted there
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rsp_ready_q <= 1'b0;
    else rsp_ready_q <= 1'b1;
  end

  assign rd_rsp_ready_o = rsp_ready_q;
  assign beat_take      = rd_rsp_valid_i && rsp_ready_q;
  assign part_end       = beat_take && rd_rsp_i.last;

  logic [3:0] beat_index;
  assign beat_index = track_head.first_beat + beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q       <= '0;
      error_q      <= 1'b0;
      error_addr_q <= '0;
    end else if (beat_take) begin
      beat_q  <= rd_rsp_i.last ? '0 : beat_q + 4'd1;
      error_q <= (rd_rsp_i.last && track_head.final_part) ? 1'b0 : (error_q || rd_rsp_i.error);
      if (rd_rsp_i.error && !error_q) error_addr_q <= track_head.addr;
    end
  end

  // ===========================================================================
  // Descriptor RAM
  // ===========================================================================

  logic                     desc_we;
  logic [DescAddrWidth-1:0] desc_waddr;

  always_comb begin
    desc_we    = 1'b0;
    desc_waddr = {track_head.job, beat_index[2:0]};
    if (beat_take) begin
      if (track_head.cont || track_head.head) begin
        desc_we    = (beat_index == 4'd0);
        desc_waddr = {track_head.job, ContBeat};
      end else begin
        desc_we = (beat_index[2:0] != ContBeat);
      end
    end
  end

  opw_ram_1r1w #(
      .Depth(MaxJobs * DescBeats),
      .Width(AxiDataWidth)
  ) u_desc_ram (
      .clk_i  (clk_i),
      .we_i   (desc_we),
      .waddr_i(desc_waddr),
      .wdata_i(rd_rsp_i.data),
      .re_i   (desc_re_i),
      .raddr_i(desc_raddr_i),
      .rdata_o(desc_rdata_o)
  );

  assign cont_beat_valid_o = beat_take && track_head.cont;
  assign cont_beat_job_o   = track_head.job;
  assign cont_beat_index_o = beat_index[2:0];

  // ===========================================================================
  // Completion of a fetch
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o <= 1'b0;
      done_o       <= '0;
    end else begin
      done_valid_o <= part_end && track_head.final_part;
      done_o.job <= track_head.job;
      done_o.cont <= track_head.cont;
      done_o.head <= track_head.head;
      done_o.error <= error_q || rd_rsp_i.error;
      done_o.error_addr <= error_q ? error_addr_q : track_head.addr;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_take |-> track_valid);

  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));

  beats_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_take |-> 32'(beat_index) < DescBeats);
`endif

endmodule
