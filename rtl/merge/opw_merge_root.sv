// =============================================================================
// opw_merge_root.sv : Tree root, record join and full-key compare
// =============================================================================

module opw_merge_root
  import opw_pkg::*;
  import opw_merge_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg
) (
    input  logic                                               clk_i,
    input  logic                                               rst_sync_ni,
    input  logic                                               flush_next_i,
    input  slot_lanes_t                                        slot_lanes_i,
    output logic        [       Leaves-1:0][              1:0] release_o,
    // line reads of the leaf codes, on copy 3
    input  logic                                               code_read_i,
    input  logic        [StoreRowWidth-1:0]                    code_read_even_i,
    input  logic        [StoreRowWidth-1:0]                    code_read_odd_i,
    // storage copy reads, data two cycles after the request
    output logic        [    RootWidth-1:0]                    read_enable_o,
    output logic        [    RootWidth-1:0][StoreRowWidth-1:0] read_even_o,
    output logic        [    RootWidth-1:0][StoreRowWidth-1:0] read_odd_o,
    input  beat_t       [    RootWidth-1:0]                    read_even_data_i,
    input  beat_t       [    RootWidth-1:0]                    read_odd_data_i,
    // winners from the tree, up to four codes a round
    input  logic                                               narrow_i,
    input  elem_t       [    RootWidth-1:0]                    elem_i,
    input  logic        [    RootWidth-1:0]                    mask_i,
    input  logic                                               end_i,
    input  logic                                               elem_valid_i,
    output logic                                               elem_ready_o,
    // full-key compare
    input  tie_req_t                                           tie_req_i,
    input  leaf_t                                              tie_node_i,
    input  logic                                               tie_req_valid_i,
    output logic                                               tie_req_ready_o,
    output logic                                               tie_done_o,
    output leaf_t                                              tie_done_node_o,
    output logic                                               tie_a_first_o,
    output code_t                                              tie_code_o,
    // records to the packer
    output pack_item_t                                         item_o,
    output logic                                               item_valid_o,
    input  logic                                               item_ready_i,
    output logic                                               busy_o
);

  logic                          tie_read;
  logic [1:0][StoreRowWidth-1:0] tie_read_even;
  logic [1:0][StoreRowWidth-1:0] tie_read_odd;
  logic                          tie_busy;

  // ===========================================================================
  // Record join
  // ===========================================================================

  opw_merge_join #(
      .Cfg(Cfg)
  ) u_join (
      .clk_i           (clk_i),
      .rst_sync_ni     (rst_sync_ni),
      .flush_next_i    (flush_next_i),
      .slot_lanes_i    (slot_lanes_i),
      .release_o       (release_o),
      .code_read_i     (code_read_i),
      .code_read_even_i(code_read_even_i),
      .code_read_odd_i (code_read_odd_i),
      .tie_read_i      (tie_read),
      .tie_read_even_i (tie_read_even),
      .tie_read_odd_i  (tie_read_odd),
      .tie_busy_i      (tie_busy),
      .read_enable_o   (read_enable_o),
      .read_even_o     (read_even_o),
      .read_odd_o      (read_odd_o),
      .read_even_data_i(read_even_data_i),
      .read_odd_data_i (read_odd_data_i),
      .narrow_i        (narrow_i),
      .elem_i          (elem_i),
      .mask_i          (mask_i),
      .end_i           (end_i),
      .elem_valid_i    (elem_valid_i),
      .elem_ready_o    (elem_ready_o),
      .item_o          (item_o),
      .item_valid_o    (item_valid_o),
      .item_ready_i    (item_ready_i),
      .busy_o          (busy_o)
  );

  // ===========================================================================
  // Full-key compare
  // ===========================================================================

  opw_merge_tie #(
      .Cfg(Cfg)
  ) u_tie (
      .clk_i           (clk_i),
      .rst_sync_ni     (rst_sync_ni),
      .flush_next_i    (flush_next_i),
      .slot_lanes_i    (slot_lanes_i),
      .tie_req_i       (tie_req_i),
      .tie_node_i      (tie_node_i),
      .tie_req_valid_i (tie_req_valid_i),
      .tie_req_ready_o (tie_req_ready_o),
      .read_o          (tie_read),
      .read_even_o     (tie_read_even),
      .read_odd_o      (tie_read_odd),
      .read_even_data_i(read_even_data_i[2:1]),
      .read_odd_data_i (read_odd_data_i[2:1]),
      .tie_done_o      (tie_done_o),
      .tie_done_node_o (tie_done_node_o),
      .tie_a_first_o   (tie_a_first_o),
      .tie_code_o      (tie_code_o),
      .busy_o          (tie_busy)
  );

endmodule
