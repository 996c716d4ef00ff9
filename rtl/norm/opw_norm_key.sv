// =============================================================================
// opw_norm_key.sv : Key merge and record lanes for four rows
// =============================================================================

module opw_norm_key
  import opw_pkg::*;
  import opw_norm_pkg::*;
(
    input logic clk_i,
    input logic rst_sync_ni,
    input logic flush_i,
    // pass settings
    input logic [7:0] slot_bytes_i,
    input logic [2:0] group_rows_i,  // 4, 2 or 1
    // rows from the tile buffer, and their keys two cycles later
    input logic valid_i,
    input key_bytes_t [MaxKeyCols-1:0] placed0_i,
    input logic [MaxKeyCols-1:0][RowKeyBytes[1]*8-1:0] placed1_i,
    input logic [MaxKeyCols-1:0][1:0][63:0] placed23_i,
    input logic [RowsPerCycle-1:0][63:0] row_id_i,
    input logic [2:0] rows_i,
    input logic last_i,
    // groups to the lane packer
    output group_t group_o,
    output logic group_valid_o,
    input logic group_ready_i,
    output logic [GroupCountWidth-1:0] groups_held_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  // ===========================================================================
  // Key bytes of the rows
  // ===========================================================================

  // The column units register their windows on valid_i and their bytes one
  // cycle later, so the row IDs and counts wait here for two cycles
  key_bytes_t [RowsPerCycle-1:0]       row_key;
  logic       [RowsPerCycle-1:0][63:0] wait_row_id_q;
  logic       [             2:0]       wait_rows_q;
  logic                                wait_last_q;
  logic                                wait_valid_q;
  logic       [RowsPerCycle-1:0][63:0] row_id_q;
  logic       [             2:0]       rows_q;
  logic                                last_q;
  logic                                valid_q;

  always_comb begin
    row_key = '0;
    for (int k = 0; k < MaxKeyCols; k++) begin
      row_key[0] |= placed0_i[k];
      row_key[1][RowKeyBytes[1]*8-1:0] |= placed1_i[k];
      row_key[2][63:0] |= placed23_i[k][0];
      row_key[3][63:0] |= placed23_i[k][1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q <= 1'b0;
      valid_q      <= 1'b0;
    end else begin
      wait_valid_q <= valid_i && !flush_i;
      valid_q      <= wait_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      wait_row_id_q <= row_id_i;
      wait_rows_q   <= rows_i;
      wait_last_q   <= last_i;
    end
    if (wait_valid_q) begin
      row_id_q <= wait_row_id_q;
      rows_q   <= wait_rows_q;
      last_q   <= wait_last_q;
    end
  end

  // ===========================================================================
  // Records into lanes
  // ===========================================================================

  group_t group_d;

  always_comb begin
    record_t record;
    group_d = '0;
    record  = '0;
    unique case (group_rows_i)
      3'd4: begin
        for (int i = 0; i < RowsPerCycle; i++) begin
          group_d.lanes[i] = {row_id_q[i], row_key[i][63:0]};
        end
        group_d.count = rows_q;
      end
      3'd2: begin
        for (int i = 0; i < 2; i++) begin
          group_d.lanes[2*i]   = row_key[i][127:0];
          group_d.lanes[2*i+1] = {row_id_q[i], row_key[i][191:128]};
        end
        group_d.count = {rows_q[1:0], 1'b0};
      end
      default: begin
        record[MaxKeyBytes*8-1:0] = row_key[0];
        unique case (slot_bytes_i)
          8'd16:   record[64+:64] = row_id_q[0];
          8'd32:   record[192+:64] = row_id_q[0];
          8'd48:   record[320+:64] = row_id_q[0];
          8'd64:   record[448+:64] = row_id_q[0];
          default: record[576+:64] = row_id_q[0];
        endcase
        group_d.lanes = record;
        group_d.count = (rows_q == '0) ? 3'd0 : slot_bytes_i[6:4];
      end
    endcase
    group_d.last = last_q;
  end

  group_t group_q;
  logic   group_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) group_valid_q <= 1'b0;
    else group_valid_q <= valid_q && !flush_i;
  end

  always_ff @(posedge clk_i) begin
    if (valid_q) group_q <= group_d;
  end

  // ===========================================================================
  // Group queue
  // ===========================================================================

  logic                                fifo_in_ready;
  logic [$clog2(GroupFifoDepth+1)-1:0] fifo_count;

  opw_fifo #(
      .T    (group_t),
      .Depth(GroupFifoDepth)
  ) u_group_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (group_q),
      .in_valid_i (group_valid_q),
      .in_ready_o (fifo_in_ready),
      .out_data_o (group_o),
      .out_valid_o(group_valid_o),
      .out_ready_i(group_ready_i),
      .count_o    (fifo_count)
  );

  // Groups in the queue and on their way to it, for the issue credit
  assign groups_held_o = GroupCountWidth'(fifo_count) + GroupCountWidth'(wait_valid_q) +
      GroupCountWidth'(valid_q) + GroupCountWidth'(group_valid_q);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  rows_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> rows_i <= group_rows_i && (rows_i != '0 || last_i));

  group_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_valid_q |-> group_q.count <= 3'(GroupLanes));

  fifo_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) group_valid_q |-> fifo_in_ready);
`endif

endmodule
