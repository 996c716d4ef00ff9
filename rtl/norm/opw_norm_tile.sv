// =============================================================================
// opw_norm_tile.sv : Column tiles, row walk and pass control
// =============================================================================

module opw_norm_tile
  import opw_pkg::*;
  import opw_norm_pkg::*;
#(
    // The normalizer has no configurable size
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t Cfg = OpwDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_sync_ni,
    // The row count is not needed because the scan marks its last beat, and
    // read errors reach the scheduler from opw_rd
    /* verilator lint_off UNUSEDSIGNAL */
    input  norm_cmd_t                                            cmd_i,
    input  logic                                                 cmd_valid_i,
    output logic                                                 cmd_ready_o,
    output engine_done_t                                         done_o,
    output logic                                                 done_valid_o,
    input  col_beat_t                                            col_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                 col_valid_i,
    output logic                                                 col_ready_o,
    input  job_mask_t                                            job_kill_next_i,
    // pass settings
    output logic                                                 flush_o,
    output key_cfg_t     [     MaxKeyCols-1:0]                   key_o,
    output logic         [     MaxKeyCols-1:0]                   key_used_o,
    output logic         [                7:0]                   slot_bytes_o,
    output logic         [                2:0]                   group_rows_o,
    // rows of a group, one beat of every key column
    output logic                                                 stage_valid_o,
    output beat_t        [     MaxKeyCols-1:0]                   key_data_o,
    output logic         [     MaxKeyCols-1:0][             6:0] offset_o,
    output logic         [     MaxKeyCols-1:0][RowsPerCycle-1:0] nulls_o,
    output logic         [   RowsPerCycle-1:0][            63:0] row_id_o,
    output logic         [                2:0]                   rows_o,
    output logic                                                 last_o,
    input  logic         [GroupCountWidth-1:0]                   groups_held_i,
    // end of the pass at the output
    input  logic                                                 rec_valid_i,
    input  logic                                                 rec_ready_i,
    input  logic                                                 rec_eop_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  job_mask_t job_kill_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) job_kill_i <= '0;
    else job_kill_i <= job_kill_next_i;
  end

  localparam int unsigned TileBeats = TileRows;  // a 64-byte column fills 64 beats
  localparam int unsigned KeyRamDepth = 2 * TileBeats;
  localparam int unsigned RowIdBeats = TileRows * 8 / BeatBytes;
  localparam int unsigned RowIdRamDepth = 2 * RowIdBeats;

  // ===========================================================================
  // Pass settings
  // ===========================================================================

  key_cfg_t [MaxKeyCols-1:0] key_q;
  logic     [           2:0] num_keys_q;
  logic     [           7:0] slot_bytes_q;
  logic     [           2:0] group_rows_q;
  job_id_t                   job_q;
  logic                      ready_q;
  logic                      active_q;
  logic                      input_done_q;
  logic                      kill;
  logic                      cmd_take;
  logic                      pass_end;

  assign cmd_ready_o = ready_q && !active_q;
  assign cmd_take    = cmd_valid_i && cmd_ready_o;
  assign kill        = active_q && job_kill_i[job_q];

  // Key byte offsets and the rows a cycle: four for 16-byte slots and two
  // for 32-byte slots when every value sits whole in one aligned beat slot
  key_cfg_t [MaxKeyCols-1:0] key_d;
  logic     [           2:0] group_rows_d;

  always_comb begin
    logic [6:0] offset;
    logic       aligned;
    offset  = '0;
    aligned = 1'b1;
    for (int k = 0; k < MaxKeyCols; k++) begin
      key_d[k]            = '0;
      key_d[k].column     = ColIdWidth'(cmd_i.key[k].column);
      key_d[k].kind       = cmd_i.key[k].kind;
      key_d[k].width      = cmd_i.key[k].width[6:0];
      key_d[k].nullable   = cmd_i.key[k].nullable;
      key_d[k].descending = cmd_i.key[k].descending;
      key_d[k].nulls_last = cmd_i.key[k].nulls_last;
      key_d[k].per_beat   = values_per_beat(cmd_i.key[k].width[6:0]);
      key_d[k].offset     = offset;
      if (3'(k) < cmd_i.num_keys) begin
        offset = offset + cmd_i.key[k].width[6:0] + 7'(cmd_i.key[k].nullable);
        if (!is_power_of_two(cmd_i.key[k].width[6:0])) aligned = 1'b0;
      end
    end
    if (aligned && cmd_i.shape.slot_bytes == 8'd16) group_rows_d = 3'd4;
    else if (aligned && cmd_i.shape.slot_bytes == 8'd32) group_rows_d = 3'd2;
    else group_rows_d = 3'd1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      active_q     <= 1'b0;
      job_q        <= '0;
      num_keys_q   <= '0;
      slot_bytes_q <= 8'd16;
      group_rows_q <= 3'd1;
      key_q        <= '0;
    end else begin
      ready_q <= 1'b1;
      if (cmd_take) begin
        active_q     <= 1'b1;
        job_q        <= cmd_i.job;
        num_keys_q   <= cmd_i.num_keys;
        slot_bytes_q <= cmd_i.shape.slot_bytes;
        group_rows_q <= group_rows_d;
        key_q        <= key_d;
      end else if (kill || pass_end) begin
        active_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Tile assembly
  // ===========================================================================

  // Two tile halves: columns of the next tile arrive while the previous one
  // is read out. A half is full once every key column reached its tile end.
  logic                                      write_half_q;
  logic [           1:0]                     half_full_q;
  logic [           1:0]                     half_last_q;
  logic [           1:0]                     half_gather_q;
  logic [           1:0][ 6:0]               half_rows_q;
  logic [           1:0][63:0]               half_row0_q;
  logic [MaxKeyCols-1:0][ 1:0][TileRows-1:0] nulls_q;
  logic [MaxKeyCols-1:0][ 6:0]               col_beats_q;
  logic [MaxKeyCols-1:0][ 6:0]               col_rows_q;
  logic [MaxKeyCols-1:0]                     col_done_q;
  logic [           3:0]                     id_beats_q;
  logic                                      row0_set_q;
  logic                                      tile_open_q;
  logic [           1:0]                     half_release;

  logic                                      col_take;
  logic                                      col_drop;
  logic [MaxKeyCols-1:0]                     col_hit;
  logic [MaxKeyCols-1:0]                     key_used;
  logic                                      id_hit;
  logic                                      tile_end;

  always_comb begin
    for (int k = 0; k < MaxKeyCols; k++) begin
      key_used[k] = (3'(k) < num_keys_q);
      col_hit[k]  = key_used[k] && (col_i.column == key_q[k].column);
    end
  end

  // The filter front drops the beats of a killed job itself, so the ready
  // leaves the beat's job alone and stays off the column port. A beat of a
  // killed job that is still taken is dropped.
  assign col_drop = job_kill_i[col_i.job];
  assign col_ready_o = ready_q && active_q && !input_done_q && !half_full_q[write_half_q];
  assign col_take = col_valid_i && col_ready_o && !col_drop && !kill;
  assign id_hit = (col_i.column == RowIdColumn);
  assign tile_end    = col_take && (col_i.scan_last ||
      (&(col_done_q | (col_hit & {MaxKeyCols{col_i.tile_last}}) | ~key_used)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_half_q  <= 1'b0;
      half_full_q   <= '0;
      half_last_q   <= '0;
      half_gather_q <= '0;
      col_beats_q   <= '0;
      col_rows_q    <= '0;
      col_done_q    <= '0;
      id_beats_q    <= '0;
      row0_set_q    <= 1'b0;
      tile_open_q   <= 1'b0;
      input_done_q  <= 1'b0;
    end else if (kill || cmd_take) begin
      write_half_q  <= 1'b0;
      half_full_q   <= '0;
      half_gather_q <= '0;
      col_beats_q   <= '0;
      col_rows_q    <= '0;
      col_done_q    <= '0;
      id_beats_q    <= '0;
      row0_set_q    <= 1'b0;
      tile_open_q   <= 1'b0;
      input_done_q  <= 1'b0;
    end else begin
      half_full_q <= half_full_q & ~half_release;
      if (col_take) begin
        for (int k = 0; k < MaxKeyCols; k++) begin
          if (col_hit[k]) begin
            col_beats_q[k] <= col_beats_q[k] + 7'd1;
            col_rows_q[k]  <= col_rows_q[k] + col_i.count;
            if (col_i.tile_last) col_done_q[k] <= 1'b1;
          end
        end
        if (id_hit) id_beats_q <= id_beats_q + 4'd1;

        // The reader may still use the other half, so a half's flags are
        // set by the first beat of its tile
        if (!tile_open_q) half_gather_q[write_half_q] <= id_hit;
        else if (id_hit) half_gather_q[write_half_q] <= 1'b1;
        tile_open_q <= 1'b1;
        if (|col_hit) row0_set_q <= 1'b1;
        if (col_i.scan_last) input_done_q <= 1'b1;
      end

      // Hand the tile to the reader
      if (tile_end) begin
        half_full_q[write_half_q] <= 1'b1;
        half_last_q[write_half_q] <= col_i.scan_last;
        write_half_q              <= !write_half_q;
        col_beats_q               <= '0;
        col_rows_q                <= '0;
        col_done_q                <= '0;
        id_beats_q                <= '0;
        row0_set_q                <= 1'b0;
        tile_open_q               <= 1'b0;
      end
    end
  end

  // Row count and first row of the tile, from the key columns
  always_ff @(posedge clk_i) begin
    if (col_take) begin
      for (int k = 0; k < MaxKeyCols; k++) begin
        if (col_hit[k]) begin
          if (col_rows_q[k] == '0) nulls_q[k][write_half_q] <= col_i.nulls;
          else
            nulls_q[k][write_half_q] <= nulls_q[k][write_half_q] | (col_i.nulls << col_rows_q[k]);
        end
      end
      if ((|col_hit) && !row0_set_q) half_row0_q[write_half_q] <= col_i.row;
    end
    if (tile_end) begin
      half_rows_q[write_half_q] <= col_hit[0] ? col_rows_q[0] + col_i.count : col_rows_q[0];
    end
  end

  // ===========================================================================
  // Tile buffers
  // ===========================================================================

  logic  [           MaxKeyCols-1:0]                          key_re;
  logic  [           MaxKeyCols-1:0][$clog2(KeyRamDepth)-1:0] key_raddr;
  beat_t [           MaxKeyCols-1:0]                          key_rdata;
  logic                                                       id_re;
  logic  [$clog2(RowIdRamDepth)-1:0]                          id_raddr;
  beat_t                                                      id_rdata;

  for (genvar k = 0; k < MaxKeyCols; k++) begin : g_key_ram
    opw_ram_1r1w #(
        .Depth(KeyRamDepth),
        .Width(AxiDataWidth)
    ) u_key_ram (
        .clk_i  (clk_i),
        .we_i   (col_take && col_hit[k]),
        .waddr_i({write_half_q, col_beats_q[k][5:0]}),
        .wdata_i(col_i.data),
        .re_i   (key_re[k]),
        .raddr_i(key_raddr[k]),
        .rdata_o(key_rdata[k])
    );
  end

  opw_ram_1r1w #(
      .Depth(RowIdRamDepth),
      .Width(AxiDataWidth)
  ) u_row_id_ram (
      .clk_i  (clk_i),
      .we_i   (col_take && id_hit),
      .waddr_i({write_half_q, id_beats_q[2:0]}),
      .wdata_i(col_i.data),
      .re_i   (id_re),
      .raddr_i(id_raddr),
      .rdata_o(id_rdata)
  );

  // ===========================================================================
  // Row groups out of the tile
  // ===========================================================================

  logic                       read_half_q;
  logic [           6:0]      read_row_q;
  logic [MaxKeyCols-1:0][5:0] read_beat_q;
  logic [MaxKeyCols-1:0][6:0] read_slot_q;
  logic [MaxKeyCols-1:0][6:0] read_offset_q;
  logic                       issue;
  logic                       group_end;
  logic [           6:0]      rows_left;
  logic [           2:0]      group_rows;
  logic                       stage_valid_q;

  assign rows_left = half_rows_q[read_half_q] - read_row_q;
  assign group_rows = (rows_left >= 7'(group_rows_q)) ? group_rows_q : rows_left[2:0];
  assign group_end = (rows_left <= 7'(group_rows_q));
  assign issue      = active_q && !kill && half_full_q[read_half_q] &&
      (32'(groups_held_i) + 32'(stage_valid_q) < GroupFifoDepth);

  always_comb begin
    half_release              = '0;
    half_release[read_half_q] = issue && group_end;
    id_re                     = issue;
    id_raddr                  = {read_half_q, read_row_q[5:3]};
    for (int k = 0; k < MaxKeyCols; k++) begin
      key_re[k]    = issue && key_used[k];
      key_raddr[k] = {read_half_q, read_beat_q[k]};
    end
  end

  // Values of a group share one beat of each column, so the walk moves
  // through beats by whole groups
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_half_q   <= 1'b0;
      read_row_q    <= '0;
      read_beat_q   <= '0;
      read_slot_q   <= '0;
      read_offset_q <= '0;
    end else if (kill || cmd_take) begin
      read_half_q   <= 1'b0;
      read_row_q    <= '0;
      read_beat_q   <= '0;
      read_slot_q   <= '0;
      read_offset_q <= '0;
    end else if (issue) begin
      if (group_end) begin
        read_half_q   <= !read_half_q;
        read_row_q    <= '0;
        read_beat_q   <= '0;
        read_slot_q   <= '0;
        read_offset_q <= '0;
      end else begin
        read_row_q <= read_row_q + 7'(group_rows_q);
        for (int k = 0; k < MaxKeyCols; k++) begin
          if (read_slot_q[k] + 7'(group_rows_q) >= key_q[k].per_beat) begin
            read_beat_q[k]   <= read_beat_q[k] + 6'd1;
            read_slot_q[k]   <= '0;
            read_offset_q[k] <= '0;
          end else begin
            read_slot_q[k]   <= read_slot_q[k] + 7'(group_rows_q);
            read_offset_q[k] <= read_offset_q[k] + (key_q[k].width << (group_rows_q >> 1));
          end
        end
      end
    end
  end

  // Stage between the buffer read and the key encoder
  logic [MaxKeyCols-1:0][             6:0] stage_offset_q;
  logic [MaxKeyCols-1:0][RowsPerCycle-1:0] stage_nulls_q;
  logic [          63:0]                   stage_row_q;
  logic [           2:0]                   stage_id_slot_q;
  logic                                    stage_gather_q;
  logic [           2:0]                   stage_rows_q;
  logic                                    stage_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage_valid_q <= 1'b0;
    else stage_valid_q <= issue;
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      for (int k = 0; k < MaxKeyCols; k++) begin
        stage_offset_q[k] <= read_offset_q[k];
        for (int i = 0; i < RowsPerCycle; i++) begin
          stage_nulls_q[k][i] <= nulls_q[k][read_half_q][read_row_q[5:0]+6'(i)];
        end
      end
      stage_row_q     <= half_row0_q[read_half_q] + 64'(read_row_q);
      stage_id_slot_q <= read_row_q[2:0];
      stage_gather_q  <= half_gather_q[read_half_q];
      stage_rows_q    <= (half_rows_q[read_half_q] == '0) ? 3'd0 : group_rows;
      stage_last_q    <= group_end && half_last_q[read_half_q];
    end
  end

  // Row IDs of the group
  always_comb begin
    for (int i = 0; i < RowsPerCycle; i++) begin
      if (stage_gather_q) row_id_o[i] = id_rdata[64*(int'(stage_id_slot_q)+i)%512+:64];
      else row_id_o[i] = stage_row_q + 64'(i);
    end
  end

  assign flush_o       = kill;
  assign key_o         = key_q;
  assign key_used_o    = key_used;
  assign slot_bytes_o  = slot_bytes_q;
  assign group_rows_o  = group_rows_q;
  assign stage_valid_o = stage_valid_q && !kill;
  assign key_data_o    = key_rdata;
  assign offset_o      = stage_offset_q;
  assign nulls_o       = stage_nulls_q;
  assign rows_o        = stage_rows_q;
  assign last_o        = stage_last_q;

  // ===========================================================================
  // Pass end
  // ===========================================================================

  // The pass ends when its last beat is taken, or at once when killed
  assign pass_end      = rec_valid_i && rec_ready_i && rec_eop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o <= 1'b0;
      done_o       <= '0;
    end else begin
      done_valid_o  <= pass_end || kill;
      done_o.job    <= job_q;
      done_o.status <= kill ? StatusAborted : StatusOk;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar k = 0; k < MaxKeyCols; k++) begin : g_column_bounds
    tile_rows_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        col_take && col_hit[k] |-> 32'(col_rows_q[k]) + 32'(col_i.count) <= TileRows);

    column_beats_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        col_take && col_hit[k] |-> 32'(col_beats_q[k]) < TileBeats);
  end

  row_id_beats_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      col_take && id_hit |-> 32'(id_beats_q) < RowIdBeats);

  rec_only_when_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid_i |-> active_q);

  cmd_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && !cmd_ready_o |=> cmd_valid_i);
`endif

endmodule
