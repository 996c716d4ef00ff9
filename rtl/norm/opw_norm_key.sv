// =============================================================================
// opw_norm_key.sv : Key encoding and record assembly for four rows
// =============================================================================

module opw_norm_key
  import opw_pkg::*;
  import opw_norm_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                flush_i,
    // pass settings
    input  key_cfg_t [  MaxKeyCols-1:0]                         key_i,
    input  logic     [             2:0]                         num_keys_i,
    input  logic     [             7:0]                         slot_bytes_i,
    input  logic     [             2:0]                         group_rows_i,   // 4, 2 or 1
    // rows from the tile buffer
    input  logic                                                valid_i,
    input  logic     [  MaxKeyCols-1:0][ValueBytes*8-1:0]       window0_i,
    input  logic     [  MaxKeyCols-1:0][           127:0]       window1_i,
    input  logic     [  MaxKeyCols-1:0][             1:0][63:0] window23_i,
    input  logic     [RowsPerCycle-1:0][  MaxKeyCols-1:0]       nulls_i,
    input  logic     [RowsPerCycle-1:0][            63:0]       row_id_i,
    input  logic     [             2:0]                         rows_i,
    input  logic                                                last_i,
    // groups to the lane packer
    output group_t                                              group_o,
    output logic                                                group_valid_o,
    output logic     [             1:0]                         occupancy_o
);

  // ===========================================================================
  // Encode and place the key columns
  // ===========================================================================

  key_bytes_t [RowsPerCycle-1:0]       key_d;
  key_bytes_t [RowsPerCycle-1:0]       key_q;
  logic       [RowsPerCycle-1:0][63:0] row_id_q;
  logic       [             2:0]       rows_q;
  logic                                last_q;
  logic                                valid_q;

  always_comb begin
    key_d = '0;
    for (int i = 0; i < RowsPerCycle; i++) begin
      for (int k = 0; k < MaxKeyCols; k++) begin
        logic     [ ValueBytes*8-1:0] window;
        encoded_t                     encoded;
        logic     [MaxKeyBytes*8-1:0] placed;
        unique case (i)
          0:       window = window0_i[k];
          1:       window = {384'd0, window1_i[k]};
          default: window = {448'd0, window23_i[k][i-2]};
        endcase
        encoded = encode_column(window, key_i[k], nulls_i[i][k]);
        placed  = key_bytes_t'(encoded) << (8 * key_i[k].offset);
        if (3'(k) < num_keys_i) key_d[i] |= placed;
      end
      // Rows after the first carry short keys only
      for (int b = RowKeyBytes[i]; b < MaxKeyBytes; b++) key_d[i][8*b+:8] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= 1'b0;
    else valid_q <= valid_i && !flush_i;
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      key_q    <= key_d;
      row_id_q <= row_id_i;
      rows_q   <= rows_i;
      last_q   <= last_i;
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
          group_d.lanes[i] = {row_id_q[i], key_q[i][63:0]};
        end
        group_d.count = rows_q;
      end
      3'd2: begin
        for (int i = 0; i < 2; i++) begin
          group_d.lanes[2*i]   = key_q[i][127:0];
          group_d.lanes[2*i+1] = {row_id_q[i], key_q[i][191:128]};
        end
        group_d.count = {rows_q[1:0], 1'b0};
      end
      default: begin
        record[MaxKeyBytes*8-1:0] = key_q[0];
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

  logic group_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) group_valid_q <= 1'b0;
    else group_valid_q <= valid_q && !flush_i;
  end

  always_ff @(posedge clk_i) begin
    if (valid_q) group_o <= group_d;
  end

  assign group_valid_o = group_valid_q;
  assign occupancy_o   = 2'(valid_q) + 2'(group_valid_q);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  rows_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> rows_i <= group_rows_i && (rows_i != '0 || last_i));

  group_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_valid_o |-> group_o.count <= 3'(GroupLanes));
`endif

endmodule
