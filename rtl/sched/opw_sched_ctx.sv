// =============================================================================
// opw_sched_ctx.sv : Launch check, descriptor requests and context RAM
// =============================================================================

module opw_sched_ctx
  import opw_pkg::*;
  import opw_sched_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    // launch from opw_cmdq
    input  launch_t    launch_i,
    input  logic       launch_take_i,
    input  job_mask_t  free_i,
    output job_id_t    launch_job_o,
    output logic       launch_bad_o,
    // sequencer write-back and read
    input  logic       write_i,
    input  job_id_t    write_job_i,
    input  job_ctx_t   write_ctx_i,
    input  logic       read_i,
    input  job_id_t    read_job_i,
    output job_ctx_t   read_ctx_o,
    // descriptor fetch requests
    input  logic       idle_i,
    input  logic       cont_i,
    input  logic       head_i,
    input  logic       sel_killed_i,
    // Only the software fields of a continuation beat are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input  beat_t      cont_beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       cont_good_o,
    output fetch_cmd_t fetch_cmd_o,
    output logic       fetch_valid_o
);

  // ===========================================================================
  // Launch check
  // ===========================================================================

  assign launch_job_o = encode_job(free_i);
  assign launch_bad_o = (launch_i.packet.descriptor_addr[5:0] != '0) ||
      (launch_i.packet.continuation_addr[5:0] != '0) ||
      (launch_i.packet.output_base[5:0] != '0) ||
      !(launch_i.header.kind inside {PktSort, PktPartition, PktJoin, PktResume}) ||
      ((launch_i.header.kind == PktResume) && (launch_i.packet.continuation_addr == '0));

  // ===========================================================================
  // Descriptor fetch requests
  // ===========================================================================

  logic [AxiAddrWidth-7:0] head_line;

  // Continuation check: the fields for software, then the private ones
  assign cont_good_o = (cont_beat_i[31:0] == ContMagic) && (cont_beat_i[63:32] < 32'(MaxQueues)) &&
      (cont_beat_i[95:64] <= ContPassPartition) && (cont_beat_i[127:96] < 32'd32);

  assign head_line = head_entry(write_ctx_i) [AxiAddrWidth-1:6];

  // A descriptor or continuation at launch, the descriptor of a RESUME after
  // its continuation was checked, or a header entry of the next partition
  always_comb begin
    fetch_cmd_o   = '0;
    fetch_valid_o = 1'b0;
    if (idle_i) begin
      fetch_cmd_o.job = launch_job_o;
      fetch_cmd_o.cont = (launch_i.header.kind == PktResume);
      fetch_cmd_o.addr  = fetch_cmd_o.cont ? launch_i.packet.continuation_addr :
          launch_i.packet.descriptor_addr;
      fetch_cmd_o.pasid = launch_i.pasid;
      fetch_valid_o = launch_take_i && !launch_bad_o;
    end else if (cont_i) begin
      fetch_cmd_o.job   = write_job_i;
      fetch_cmd_o.cont  = 1'b0;
      fetch_cmd_o.addr  = write_ctx_i.descriptor_addr;
      fetch_cmd_o.pasid = write_ctx_i.pasid;
      fetch_valid_o     = !sel_killed_i && cont_good_o;
    end else if (head_i) begin
      fetch_cmd_o.job   = write_job_i;
      fetch_cmd_o.head  = 1'b1;
      fetch_cmd_o.addr  = {head_line, 6'd0};
      fetch_cmd_o.pasid = write_ctx_i.pasid;
      fetch_valid_o     = !sel_killed_i;
    end
  end

  // ===========================================================================
  // Launch context
  // ===========================================================================

  job_ctx_t launch_ctx;
  job_ctx_t launch_ctx_q;
  logic     launch_write_q;

  always_comb begin
    launch_ctx                   = '0;
    launch_ctx.descriptor_addr   = launch_i.packet.descriptor_addr;
    launch_ctx.output_base       = launch_i.packet.output_base;
    launch_ctx.output_size       = launch_i.packet.output_size;
    launch_ctx.continuation_addr = launch_i.packet.continuation_addr;
    launch_ctx.completion_addr   = launch_i.packet.completion_addr;
    launch_ctx.queue_id          = launch_i.queue_id;
    launch_ctx.origin_queue      = launch_i.queue_id;
    launch_ctx.packet_index      = launch_i.packet_index;
    launch_ctx.pasid             = launch_i.pasid;
  end

  always_ff @(posedge clk_i) begin
    launch_ctx_q <= launch_ctx;
  end

  // ===========================================================================
  // Context RAM
  // ===========================================================================

  // Both ports are registered ahead of the macros, so neither the launch
  // handshake nor the service pick drives the enable and address pins of
  // every macro in the cycle it is made. A write lands in the first settle
  // cycle after a launch or a write-back, while the sequencer holds its
  // context, and no job is read before it.
  logic    write_q;
  job_id_t write_job_q;
  logic    read_q;
  job_id_t read_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q        <= 1'b0;
      write_job_q    <= '0;
      launch_write_q <= 1'b0;
      read_q         <= 1'b0;
      read_job_q     <= '0;
    end else begin
      write_q        <= write_i || launch_take_i;
      write_job_q    <= launch_take_i ? launch_job_o : write_job_i;
      launch_write_q <= launch_take_i;
      read_q         <= read_i;
      read_job_q     <= read_job_i;
    end
  end

  opw_ram_1r1w #(
      .Depth(MaxJobs),
      .Width($bits(job_ctx_t))
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (write_q),
      .waddr_i(write_job_q),
      .wdata_i(launch_write_q ? launch_ctx_q : write_ctx_i),
      .re_i   (read_q),
      .raddr_i(read_job_q),
      .rdata_o(read_ctx_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  launch_write_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(launch_take_i && write_i));

  write_context_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_q && !launch_write_q |-> $stable(
      write_ctx_i
  ) && $stable(
      write_job_i
  ));

  write_before_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_q |-> !read_q);

  launch_to_free_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) launch_take_i |-> free_i != '0);
`endif

endmodule
