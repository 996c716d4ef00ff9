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

    input logic                 enable_i,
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

  logic                           stage_valid_q;
  queue_id_t                      stage_queue_q;
  logic        [   NumQueues-1:0] recall_q;
  logic                           output_valid_q;
  launch_t                        output_q;
  logic        [AxiAddrWidth-1:6] output_slot_q;
  logic                           drop_valid_q;
  queue_id_t                      drop_queue_q;
  logic                           can_pick;
  logic                           only_barriers;
  logic        [   NumQueues-1:0] barrier_launchable;
  logic                           picked_q;
  logic        [   NumQueues-1:0] above_q;
  logic        [   NumQueues-1:0] above_last;
  queue_id_t                      any_pick;
  queue_id_t                      barrier_pick;
  logic                           launch_taken;
  logic                           stage_cancelled;
  logic                           stage_recalled;
  logic                           stage_command;
  logic                           output_recalled;
  logic                           barrier_started;
  pkt_header_t                    header;
  logic                           is_barrier;

  // ===========================================================================
  // Pick
  // ===========================================================================

  // Round-robin search over the requests above the last pick, then all
  function automatic queue_id_t next_after(logic [NumQueues-1:0] request,
                                           logic [NumQueues-1:0] above);
    logic      [2*NumQueues-1:0] both;
    queue_id_t                   pick;
    both = {request, request & above};
    pick = '0;
    for (int i = 2 * NumQueues - 1; i >= 0; i--) begin
      if (both[i]) begin
        pick = queue_id_t'(i % NumQueues);
      end
    end
    return pick;
  endfunction

  // Queues after the last pick, searched first. The mask has no reset, to
  // keep its flops off the reset tree, and counts only after the first pick.
  always_ff @(posedge clk_i) begin
    if (pick_valid_o) begin
      for (int q = 0; q < NumQueues; q++) begin
        above_q[q] <= q > int'(pick_queue_o);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picked_q <= 1'b0;
    end else if (pick_valid_o) begin
      picked_q <= 1'b1;
    end
  end

  assign above_last = above_q & {NumQueues{picked_q}};

  // Two searches run side by side, over every launchable queue and over those
  // that hold a barrier packet, so that the late inputs launch_ready_i and
  // enable_i only select and qualify a result. A command packet waiting on
  // opw_sched must not hold up the barrier packets of other queues, which
  // never enter the launch register.
  assign barrier_launchable = launchable_i & barrier_i;
  assign any_pick = next_after(launchable_i, above_last);
  assign barrier_pick = next_after(barrier_launchable, above_last);

  assign launch_taken = launch_valid_o && launch_ready_i;
  assign only_barriers = output_valid_q && !launch_ready_i;
  assign can_pick = enable_i && !stage_valid_q && release_room_i;
  assign pick_valid_o = can_pick && (only_barriers ? |barrier_launchable : |launchable_i);
  assign pick_queue_o = only_barriers ? barrier_pick : any_pick;

  assign buffer_read_o = pick_valid_o;
  assign buffer_queue_o = pick_queue_o;

  // ===========================================================================
  // Data stage and launch register
  // ===========================================================================

  assign header = pkt_header_t'(buffer_data_i[15:0]);
  assign is_barrier = header.kind == PktBarrierAnd || header.kind == PktBarrierOr;

  // A packet picked in the cycle its queue is recalled is cancelled in the
  // data stage, which keeps the recall off the pick. The queue table has
  // already emptied its entry, so the cancel is not reported as a drop.
  // Any other recalled command packet leaves the data stage or the launch
  // register unless opw_sched takes it in that cycle, and the queue table
  // gets it back.
  assign stage_cancelled = stage_valid_q && recall_q[stage_queue_q];
  assign stage_recalled  = stage_valid_q && !is_barrier && !stage_cancelled
                         && recall_i[stage_queue_q];
  assign stage_command = stage_valid_q && !is_barrier && !stage_cancelled && !stage_recalled;
  assign output_recalled = output_valid_q && !launch_taken && recall_i[output_q.queue_id];
  assign barrier_started = stage_valid_q && is_barrier && !stage_cancelled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q  <= 1'b0;
      stage_queue_q  <= '0;
      output_valid_q <= 1'b0;
      drop_valid_q   <= 1'b0;
      drop_queue_q   <= '0;
    end else begin
      if (launch_taken || output_recalled) begin
        output_valid_q <= 1'b0;
      end
      stage_valid_q <= pick_valid_o;
      if (pick_valid_o) begin
        stage_queue_q <= pick_queue_o;
      end
      if (stage_command) begin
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

  // The recall copy has no reset, to keep it off the reset tree. It is
  // written every cycle and read only with a full data stage.
  always_ff @(posedge clk_i) begin
    recall_q <= recall_i;
  end

  // The launch register carries the whole packet, so it has no reset.
  always_ff @(posedge clk_i) begin
    if (stage_valid_q && !is_barrier) begin
      output_q.queue_id     <= stage_queue_q;
      output_q.packet_index <= buffer_index_i;
      output_q.pasid        <= buffer_pasid_i;
      output_q.header       <= header;
      output_q.packet       <= cmd_packet_t'(buffer_data_i);
      output_slot_q         <= buffer_slot_i;
    end
  end

  // The launch register is not offered while the data stage holds a packet.
  // Only a barrier packet can be there beside a full register, and the two
  // launch events never fall in one cycle.
  assign launch_o       = output_q;
  assign launch_valid_o = output_valid_q && !stage_valid_q;

  always_comb begin
    done_valid_o   = launch_taken;
    done_queue_o   = output_q.queue_id;
    done_barrier_o = 1'b0;
    done_index_o   = output_q.packet_index;
    done_slot_o    = output_slot_q;
    done_pasid_o   = output_q.pasid;
    if (barrier_started) begin
      done_valid_o   = 1'b1;
      done_queue_o   = stage_queue_q;
      done_barrier_o = 1'b1;
      done_index_o   = buffer_index_i;
      done_slot_o    = buffer_slot_i;
      done_pasid_o   = buffer_pasid_i;
    end
  end

  assign barrier_start_o = barrier_started;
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
      output_valid_q && $stable(
      launch_o
  ));

  launch_recalled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    output_valid_q && !launch_taken && recall_i[output_q.queue_id] |=> !output_valid_q);

  pick_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_valid_o |-> launchable_i[pick_queue_o] && (!only_barriers || barrier_i[pick_queue_o]));

  single_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(stage_recalled && output_recalled));

  command_in_free_register :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_valid_q && !is_barrier |-> !output_valid_q);
`endif

endmodule
