// =============================================================================
// opw_rd_stripe_plan.sv : Delivery column-tile planner and plan queue
// =============================================================================

module opw_rd_stripe_plan
  import opw_pkg::*;
#(
    parameter int unsigned PopWidth  = opw_rd_pkg::RdPopWidth,
    parameter int unsigned PlanDepth = 64,
    parameter type         item_t    = opw_rd_pkg::rd_item_t,
    parameter type         plan_t    = opw_rd_pkg::rd_plan_t,
    parameter type         desc_t    = opw_rd_pkg::rd_desc_t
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
    // delivery plan
    output plan_t                            plan_o,
    output logic                             plan_valid_o,
    input  logic                             plan_ready_i,
    // column tile descriptors for the chunk walk
    output desc_t                            desc_o,
    output logic                             desc_valid_o,
    input  logic                             desc_ready_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  // The item outputs and the FIFO count are not needed
  /* verilator lint_off PINCONNECTEMPTY */

  plan_t stripe_plan;
  logic  stripe_plan_valid;
  logic  plan_ready;

  opw_rd_stripe #(
      .PopWidth(PopWidth),
      .Delivery(1'b1),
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
      .item_o       (),
      .item_valid_o (),
      .item_ready_i (1'b1),
      .plan_o       (stripe_plan),
      .plan_valid_o (stripe_plan_valid),
      .plan_ready_i (plan_ready),
      .desc_o       (desc_o),
      .desc_valid_o (desc_valid_o),
      .desc_ready_i (desc_ready_i)
  );

  opw_fifo #(
      .T    (plan_t),
      .Depth(PlanDepth)
  ) u_plan (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (stripe_plan),
      .in_valid_i (stripe_plan_valid),
      .in_ready_o (plan_ready),
      .out_data_o (plan_o),
      .out_valid_o(plan_valid_o),
      .out_ready_i(plan_ready_i),
      .count_o    ()
  );

endmodule
