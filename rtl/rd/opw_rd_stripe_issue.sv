// =============================================================================
// opw_rd_stripe_issue.sv : Read-ahead column-tile planner
// =============================================================================

module opw_rd_stripe_issue
  import opw_pkg::*;
#(
    parameter int unsigned PopWidth = opw_rd_pkg::RdPopWidth,
    parameter type         item_t   = opw_rd_pkg::rd_item_t,
    parameter type         plan_t   = opw_rd_pkg::rd_plan_t,
    parameter type         desc_t   = opw_rd_pkg::rd_desc_t
) (
    input  logic                             clk_i,
    input  logic                             rst_sync_ni,
    input  logic                             flush_i,
    input  logic                             start_i,
    input  logic      [           3:0]       num_columns_i,
    input  logic      [          63:0]       row_start_i,
    input  logic      [          63:0]       row_count_i,
    input  scan_col_t [MaxColumns-1:0]       col_i,
    input  logic      [MaxColumns-1:0][63:0] col_addr_i,
    output item_t                            item_o,
    output logic                             item_valid_o,
    input  logic                             item_ready_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  // The plan and descriptor outputs of a read-ahead planner are left open,
  // and so is the count of the item stage
  /* verilator lint_off PINCONNECTEMPTY */

  item_t stripe_item;
  logic  stripe_item_valid;
  logic  stripe_item_ready;

  opw_rd_stripe #(
      .PopWidth(PopWidth),
      .Delivery(1'b0),
      .item_t  (item_t),
      .plan_t  (plan_t),
      .desc_t  (desc_t)
  ) u_stripe (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .start_i      (start_i),
      .num_columns_i(num_columns_i),
      .row_start_i  (row_start_i),
      .row_count_i  (row_count_i),
      .col_i        (col_i),
      .col_addr_i   (col_addr_i),
      .item_o       (stripe_item),
      .item_valid_o (stripe_item_valid),
      .item_ready_i (stripe_item_ready),
      .plan_o       (),
      .plan_valid_o (),
      .plan_ready_i (1'b1),
      .desc_o       (),
      .desc_valid_o (),
      .desc_ready_i (1'b0)
  );

  // Items leave through a register stage, because the column cursor math that
  // forms them leaves too little of the cycle for the burst issue
  opw_fifo #(
      .T    (item_t),
      .Depth(2)
  ) u_item_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (stripe_item),
      .in_valid_i (stripe_item_valid),
      .in_ready_o (stripe_item_ready),
      .out_data_o (item_o),
      .out_valid_o(item_valid_o),
      .out_ready_i(item_ready_i),
      .count_o    ()
  );

endmodule
