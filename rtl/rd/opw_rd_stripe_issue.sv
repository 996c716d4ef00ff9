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
    input  logic                             rst_ni,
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

  // The plan and descriptor outputs of a read-ahead planner are left open
  /* verilator lint_off PINCONNECTEMPTY */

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
      .item_o       (item_o),
      .item_valid_o (item_valid_o),
      .item_ready_i (item_ready_i),
      .plan_o       (),
      .plan_valid_o (),
      .plan_ready_i (1'b1),
      .desc_o       (),
      .desc_valid_o (),
      .desc_ready_i (1'b0)
  );

endmodule
