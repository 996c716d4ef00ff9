// =============================================================================
// opw_hjoin_mark.sv : Build-tuple match bits for right outer joins
// =============================================================================

module opw_hjoin_mark
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     start_i,
    input  job_id_t                  job_i,
    input  spm_line_t                bitmap_base_i,
    input  logic      [PosWidth-1:0] pos_i,
    input  logic                     pos_valid_i,
    output logic                     pos_ready_o,
    input  logic                     flush_i,
    output logic                     idle_o,
    output logic                     ecc_error_o,
    output spm_line_t                rd_line_o,
    output logic                     rd_valid_o,
    input  logic                     rd_ready_i,
    input  line_t                    rd_data_i,
    input  logic                     rd_bad_i,
    input  logic                     rd_rsp_valid_i,
    output spm_req_t                 wr_req_o,
    output logic                     wr_valid_o,
    input  logic                     wr_ready_i
);

  // One bitmap line is held and written back when a position falls in
  // another line, so a run of matches in one area costs one access.
  typedef enum logic [1:0] {
    MarkIdle,
    MarkWrite,
    MarkRead,
    MarkWait
  } mark_e;

  localparam int unsigned BitWidth = $clog2(LineWidth);
  localparam int unsigned SlotWordWidth = PosWidth - BitWidth;

  mark_e state_q;
  logic held_q;
  logic dirty_q;
  logic [SlotWordWidth-1:0] index_q;
  logic [SlotWordWidth-1:0] want_q;
  line_t bits_q;
  logic hit;

  assign hit = held_q && index_q == pos_i[PosWidth-1:BitWidth];
  assign pos_ready_o = state_q == MarkIdle && hit;
  assign idle_o = state_q == MarkIdle && !pos_valid_i && !dirty_q;
  assign rd_line_o = bitmap_base_i + SpmLineWidth'(want_q);
  assign rd_valid_o = state_q == MarkRead;
  assign wr_valid_o = state_q == MarkWrite;
  assign wr_req_o = '{
          write: 1'b1,
          line: bitmap_base_i + SpmLineWidth'(index_q),
          wdata: bits_q,
          job: job_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= MarkIdle;
      held_q      <= 1'b0;
      dirty_q     <= 1'b0;
      index_q     <= '0;
      want_q      <= '0;
      ecc_error_o <= 1'b0;
    end else if (start_i) begin
      state_q     <= MarkIdle;
      held_q      <= 1'b0;
      dirty_q     <= 1'b0;
      ecc_error_o <= 1'b0;
    end else begin
      ecc_error_o <= 1'b0;
      unique case (state_q)
        MarkIdle: begin
          if (pos_valid_i && hit) begin
            dirty_q <= 1'b1;
          end else if (pos_valid_i) begin
            want_q  <= pos_i[PosWidth-1:BitWidth];
            state_q <= dirty_q ? MarkWrite : MarkRead;
          end else if (flush_i && dirty_q) begin
            state_q <= MarkWrite;
          end
        end
        MarkWrite: begin
          if (wr_ready_i) begin
            dirty_q <= 1'b0;
            state_q <= pos_valid_i ? MarkRead : MarkIdle;
          end
        end
        MarkRead: begin
          if (rd_ready_i) state_q <= MarkWait;
        end
        default: begin
          if (rd_rsp_valid_i) begin
            held_q      <= 1'b1;
            index_q     <= want_q;
            ecc_error_o <= rd_bad_i;
            state_q     <= MarkIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == MarkWait && rd_rsp_valid_i) bits_q <= rd_data_i;
    else if (state_q == MarkIdle && pos_valid_i && hit) bits_q[pos_i[BitWidth-1:0]] <= 1'b1;
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  write_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
      wr_req_o
  ));

  read_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(
      rd_line_o
  ));
`endif

endmodule
