// =============================================================================
// opw_cmdq_launch.sv : In-order launch from the packet buffer
// =============================================================================

module opw_cmdq_launch
  import opw_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg,
    localparam int unsigned NumQueues = Cfg.NumQueues
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumQueues-1:0] launchable_i,
    input logic [NumQueues-1:0] barrier_i,
    input logic                 release_room_i,
    input logic [NumQueues-1:0] recall_i,

    // packet buffer read, one cycle latency
    output logic                         buffer_read_o,
    output queue_id_t                    buffer_queue_o,
    input  beat_t                        buffer_data_i,
    input  index_t                       buffer_index_i,
    input  pasid_t                       buffer_pasid_i,
    input  logic      [AxiAddrWidth-1:6] buffer_slot_i,

    // opw_sched
    output launch_t launch_o,
    output logic    launch_valid_o,
    input  logic    launch_ready_i,

    // table events
    output queue_id_t                    pick_queue_o,
    output logic                         pick_valid_o,
    output queue_id_t                    done_queue_o,
    output logic                         done_valid_o,
    output logic                         done_barrier_o,
    output index_t                       done_index_o,
    output logic      [AxiAddrWidth-1:6] done_slot_o,
    output pasid_t                       done_pasid_o,
    output queue_id_t                    drop_queue_o,
    output logic                         drop_valid_o,

    // barrier engine start
    output logic            barrier_start_o,
    output barrier_packet_t barrier_packet_o,

    output queue_id_t busy_queue_o,
    output logic      busy_valid_o
);

  localparam int unsigned QueueSelWidth = (NumQueues > 1) ? $clog2(NumQueues) : 1;

  logic                            stage_valid_q;
  logic                            stage_barrier_q;
  queue_id_t                       stage_queue_q;
  logic                            output_valid_q;
  launch_t                         output_q;
  logic        [ AxiAddrWidth-1:6] output_slot_q;
  logic                            drop_valid_q;
  queue_id_t                       drop_queue_q;
  logic                            output_free;
  logic                            can_pick;
  logic        [    NumQueues-1:0] pick_mask;
  logic                            arb_valid;
  logic        [QueueSelWidth-1:0] arb_index;
  logic        [    NumQueues-1:0] arb_grant;
  logic                            arb_data_unused;
  logic                            launch_taken;
  logic                            pick_recalled;
  logic                            stage_recalled;
  logic                            output_recalled;
  pkt_header_t                     header;
  logic                            is_barrier;

  // ===========================================================================
  // Arbiter
  // ===========================================================================

  assign launch_taken = launch_valid_o && launch_ready_i;
  assign output_free  = !output_valid_q || launch_taken;
  assign can_pick     = !stage_valid_q && release_room_i;

  // A command packet waiting on opw_sched must not hold up the barrier
  // packets of other queues, which never enter the launch register.
  assign pick_mask    = launchable_i & (output_free ? {NumQueues{1'b1}} : barrier_i);

  opw_rr_arb #(
      .T(logic),
      .N(NumQueues)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_data_i ('0),
      .req_valid_i(pick_mask & {NumQueues{can_pick}}),
      .req_ready_o(arb_grant),
      .out_data_o (arb_data_unused),
      .out_valid_o(arb_valid),
      .out_ready_i(can_pick),
      .out_index_o(arb_index)
  );

  assign pick_valid_o   = arb_valid && can_pick;
  assign pick_queue_o   = queue_id_t'(arb_index);
  assign buffer_read_o  = pick_valid_o;
  assign buffer_queue_o = pick_queue_o;

  // ===========================================================================
  // Data stage and launch register
  // ===========================================================================

  assign header         = pkt_header_t'(buffer_data_i[15:0]);
  assign is_barrier     = header.kind == PktBarrierAnd || header.kind == PktBarrierOr;

  // A recalled command packet leaves the pick, the data stage or the launch
  // register unless opw_sched takes it in that cycle. The launch valid then
  // falls without a transfer, and the queue table gets the packet back.
  assign pick_recalled   = |(arb_grant & recall_i);
  assign stage_recalled  = stage_valid_q && !stage_barrier_q && recall_i[stage_queue_q];
  assign output_recalled = output_valid_q && !launch_taken && recall_i[output_q.queue_id];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q   <= 1'b0;
      stage_barrier_q <= 1'b0;
      stage_queue_q   <= '0;
      output_valid_q  <= 1'b0;
      drop_valid_q    <= 1'b0;
      drop_queue_q    <= '0;
    end else begin
      if (launch_taken || output_recalled) begin
        output_valid_q <= 1'b0;
      end
      stage_valid_q   <= pick_valid_o && !pick_recalled;
      stage_barrier_q <= |(arb_grant & barrier_i);
      if (pick_valid_o) begin
        stage_queue_q <= pick_queue_o;
      end
      if (stage_valid_q && !stage_barrier_q && !stage_recalled) begin
        output_valid_q <= 1'b1;
      end
      drop_valid_q <= stage_recalled || output_recalled;
      if (stage_recalled) begin
        drop_queue_q <= stage_queue_q;
      end else if (output_recalled) begin
        drop_queue_q <= output_q.queue_id;
      end
    end
  end

  // The launch register carries the whole packet, so it has no reset.
  always_ff @(posedge clk_i) begin
    if (stage_valid_q && !stage_barrier_q) begin
      output_q.queue_id     <= stage_queue_q;
      output_q.packet_index <= buffer_index_i;
      output_q.pasid        <= buffer_pasid_i;
      output_q.header       <= header;
      output_q.packet       <= cmd_packet_t'(buffer_data_i);
      output_slot_q         <= buffer_slot_i;
    end
  end

  // The launch register is not offered while a barrier packet starts from
  // the data stage, so the two launch events never fall in one cycle.
  assign launch_o       = output_q;
  assign launch_valid_o = output_valid_q && !(stage_valid_q && stage_barrier_q);

  always_comb begin
    done_valid_o   = launch_taken;
    done_queue_o   = output_q.queue_id;
    done_barrier_o = 1'b0;
    done_index_o   = output_q.packet_index;
    done_slot_o    = output_slot_q;
    done_pasid_o   = output_q.pasid;
    if (stage_valid_q && stage_barrier_q) begin
      done_valid_o   = 1'b1;
      done_queue_o   = stage_queue_q;
      done_barrier_o = 1'b1;
      done_index_o   = buffer_index_i;
      done_slot_o    = buffer_slot_i;
      done_pasid_o   = buffer_pasid_i;
    end
  end

  assign barrier_start_o  = stage_valid_q && stage_barrier_q;
  assign barrier_packet_o = barrier_packet_t'(buffer_data_i);

  assign drop_valid_o = drop_valid_q;
  assign drop_queue_o = drop_queue_q;

  assign busy_valid_o = stage_valid_q || output_valid_q;
  assign busy_queue_o = output_valid_q ? output_q.queue_id : stage_queue_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  launch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    launch_valid_o && !launch_ready_i && !recall_i[launch_o.queue_id] |=>
      output_valid_q && $stable(launch_o));

  launch_recalled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    output_valid_q && !launch_taken && recall_i[output_q.queue_id] |=> !output_valid_q);

  stage_kind_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_valid_q |-> stage_barrier_q == is_barrier);

  single_launch_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(launch_taken && stage_valid_q && stage_barrier_q));

  single_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(stage_recalled && output_recalled));

  command_in_free_register :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_valid_q && !stage_barrier_q |-> !output_valid_q);
`endif

endmodule
