// =============================================================================
// opw_csr.sv : AXI4-Lite register slave, error log and counters
// =============================================================================

module opw_csr
  import opw_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg
) (
    input  logic                            clk_i,
    input  logic                            rst_sync_ni,
    // AXI4-Lite slave
    input  logic        [AxilAddrWidth-1:0] s_axil_awaddr,
    input  logic                            s_axil_awvalid,
    output logic                            s_axil_awready,
    input  logic        [AxilDataWidth-1:0] s_axil_wdata,
    input  logic        [AxilStrbWidth-1:0] s_axil_wstrb,
    input  logic                            s_axil_wvalid,
    output logic                            s_axil_wready,
    output logic        [              1:0] s_axil_bresp,
    output logic                            s_axil_bvalid,
    input  logic                            s_axil_bready,
    input  logic        [AxilAddrWidth-1:0] s_axil_araddr,
    input  logic                            s_axil_arvalid,
    output logic                            s_axil_arready,
    output logic        [AxilDataWidth-1:0] s_axil_rdata,
    output logic        [              1:0] s_axil_rresp,
    output logic                            s_axil_rvalid,
    input  logic                            s_axil_rready,
    // doorbells to opw_cmdq
    output doorbell_t                       doorbell_o,
    output logic                            doorbell_valid_o,
    input  logic                            doorbell_ready_i,
    // queue context registers held in opw_cmdq
    output qreg_req_t                       qreg_req_o,
    output logic                            qreg_req_valid_o,
    input  logic                            qreg_req_ready_i,
    input  qreg_rsp_t                       qreg_rsp_i,
    input  logic                            qreg_rsp_valid_i,
    // global settings
    output logic                            enable_o,
    output logic        [             31:0] backoff_o,
    output logic        [             31:0] poll_interval_o,
    // error log and events
    input  err_event_t                      err_event_i,
    input  logic                            err_event_valid_i,
    output logic                            err_event_ready_o,
    input  logic                            ecc_corrected_i,
    input  logic                            ecc_uncorrectable_i,
    input  perf_event_t                     perf_i,
    input  logic                            busy_i,
    output logic                            irq_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [31:0] IdValue = 32'h4F50_5701;
  localparam int unsigned SpmKib16 = (Cfg.SpmBankLines * SpmBanks * BeatBytes) / (16 * 1024);
  localparam logic [31:0] ConfigValue = {16'(SpmKib16), 8'(Cfg.NumJobs), 8'(Cfg.NumQueues)};

  localparam int unsigned WordWidth = 10;  // word offset inside the global page
  localparam int unsigned QueueWordWidth = 4;
  localparam int unsigned IrqBits = 4;
  localparam int unsigned LogCountWidth = $clog2(Cfg.ErrLogDepth + 1);

  typedef enum logic [WordWidth-1:0] {
    RegId            = 10'h000,
    RegCtrl          = 10'h001,
    RegStatus        = 10'h002,
    RegConfig        = 10'h003,
    RegIrqStatus     = 10'h004,
    RegIrqEnable     = 10'h005,
    RegFetchBackoff  = 10'h006,
    RegSignalPoll    = 10'h007,
    RegErrlogCount   = 10'h008,
    RegErrlogInfo    = 10'h009,
    RegErrlogIndex   = 10'h00A,
    RegErrlogAddrLo  = 10'h00B,
    RegErrlogAddrHi  = 10'h00C,
    RegErrlogPop     = 10'h00D,
    RegEccCorrected  = 10'h010,
    RegEccUncorrect  = 10'h011,
    RegPerfDoorbells = 10'h020,
    RegPerfLaunched  = 10'h021,
    RegPerfRetired   = 10'h022,
    RegPerfRdBeats   = 10'h023,
    RegPerfWrBeats   = 10'h024,
    RegPerfCyclesLo  = 10'h025,
    RegPerfCyclesHi  = 10'h026
  } global_reg_e;

  typedef enum logic [1:0] {
    IrqErrlog           = 2'd0,
    IrqErrlogOverflow   = 2'd1,
    IrqEccCorrected     = 2'd2,
    IrqEccUncorrectable = 2'd3
  } irq_bit_e;

  localparam logic [QueueWordWidth-1:0] QueueWordLast = 4'd11;
  localparam logic [QueueWordWidth-1:0] QueueWordWrIndex = 4'd8;

  typedef enum logic [1:0] {
    RegionGlobal,
    RegionQueue,
    RegionDoorbell,
    RegionNone
  } region_e;

  typedef struct packed {
    region_e                   region;
    logic [WordWidth-1:0]      word;
    queue_id_t                 queue_id;
    logic [QueueWordWidth-1:0] queue_word;
  } decode_t;

  // Queue words 12 to 15, a queue past NumQueues and any doorbell page offset
  // other than 0 fall into RegionNone
  function automatic decode_t decode(logic [AxilAddrWidth-1:0] addr);
    decode_t result;
    result.word       = addr[WordWidth+1:2];
    result.queue_id   = '0;
    result.queue_word = '0;
    result.region     = RegionNone;
    if (addr[15:12] == 4'h0) begin
      result.region = RegionGlobal;
    end else if (addr[15:12] == 4'h1) begin
      result.queue_id   = addr[11:6];
      result.queue_word = addr[5:2];
      if (32'(addr[11:6]) < Cfg.NumQueues && addr[5:2] <= QueueWordLast) begin
        result.region = RegionQueue;
      end
    end else if (addr[15:14] == 2'b10) begin
      result.queue_id   = addr[13:8];
      result.queue_word = QueueWordWrIndex;
      if (32'(addr[13:8]) < Cfg.NumQueues && addr[7:2] == '0) begin
        result.region = RegionDoorbell;
      end
    end
    return result;
  endfunction

  function automatic logic global_known(logic [WordWidth-1:0] word);
    case (word)
      RegId, RegCtrl, RegStatus, RegConfig, RegIrqStatus, RegIrqEnable, RegFetchBackoff,
      RegSignalPoll, RegErrlogCount, RegErrlogInfo, RegErrlogIndex, RegErrlogAddrLo,
      RegErrlogAddrHi, RegErrlogPop, RegEccCorrected, RegEccUncorrect, RegPerfDoorbells,
      RegPerfLaunched, RegPerfRetired, RegPerfRdBeats, RegPerfWrBeats, RegPerfCyclesLo,
      RegPerfCyclesHi:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // ===========================================================================
  // Ready after reset
  // ===========================================================================

  // Every ready comes from this flop, so nothing is accepted in reset or in
  // the first cycle after the release
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Queue register port, shared by the write and read paths
  // ===========================================================================

  typedef enum logic [1:0] {
    QregIdle,
    QregRequest,
    QregWait
  } qreg_state_e;

  qreg_state_e qreg_state_q;
  qreg_req_t   qreg_req_q;
  logic        qreg_owner_read_q;
  logic        qreg_prefer_read_q;
  logic        write_wants_qreg;
  logic        read_wants_qreg;
  qreg_req_t   write_qreg_req;
  qreg_req_t   read_qreg_req;
  logic        grant_read;
  logic        qreg_done_write;
  logic        qreg_done_read;

  assign grant_read = read_wants_qreg && (!write_wants_qreg || qreg_prefer_read_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qreg_state_q       <= QregIdle;
      qreg_owner_read_q  <= 1'b0;
      qreg_prefer_read_q <= 1'b0;
    end else begin
      case (qreg_state_q)
        QregIdle: begin
          if (write_wants_qreg || read_wants_qreg) begin
            qreg_state_q       <= QregRequest;
            qreg_owner_read_q  <= grant_read;
            qreg_prefer_read_q <= !grant_read;
          end
        end
        QregRequest: begin
          if (qreg_req_ready_i) qreg_state_q <= qreg_rsp_valid_i ? QregIdle : QregWait;
        end
        QregWait: begin
          if (qreg_rsp_valid_i) qreg_state_q <= QregIdle;
        end
        default: qreg_state_q <= QregIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (qreg_state_q == QregIdle) qreg_req_q <= grant_read ? read_qreg_req : write_qreg_req;
  end

  assign qreg_req_o       = qreg_req_q;
  assign qreg_req_valid_o = (qreg_state_q == QregRequest);

  // A response may come back in the cycle of the request handshake
  assign qreg_done_write  = qreg_rsp_valid_i && (qreg_state_q != QregIdle) && !qreg_owner_read_q;
  assign qreg_done_read   = qreg_rsp_valid_i && (qreg_state_q != QregIdle) && qreg_owner_read_q;

  // ===========================================================================
  // Write path
  // ===========================================================================

  typedef enum logic [2:0] {
    WriteIdle,
    WriteQueue,
    WriteDoorbell,
    WriteResponse
  } write_state_e;

  write_state_e                     write_state_q;
  logic                             aw_held_q;
  logic                             w_held_q;
  logic         [AxilAddrWidth-1:0] waddr_q;
  logic         [AxilDataWidth-1:0] wdata_q;
  logic         [              1:0] bresp_q;
  decode_t                          write_decode;
  logic                             write_start;
  logic                             global_write;
  logic                             doorbell_valid_q;
  doorbell_t                        doorbell_q;

  assign write_decode = decode(waddr_q);
  assign write_start = (write_state_q == WriteIdle) && aw_held_q && w_held_q;
  assign global_write = write_start && (write_decode.region == RegionGlobal);

  assign s_axil_awready = alive_q && !aw_held_q;
  assign s_axil_wready = alive_q && !w_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q        <= 1'b0;
      w_held_q         <= 1'b0;
      write_state_q    <= WriteIdle;
      bresp_q          <= AxiRespOkay;
      doorbell_valid_q <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_held_q <= 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_held_q <= 1'b1;

      case (write_state_q)
        WriteIdle: begin
          if (write_start) begin
            case (write_decode.region)
              RegionGlobal: begin
                write_state_q <= WriteResponse;
                bresp_q       <= global_known(write_decode.word) ? AxiRespOkay : AxiRespSlverr;
              end
              RegionQueue: write_state_q <= WriteQueue;
              RegionDoorbell: begin
                write_state_q    <= WriteDoorbell;
                doorbell_valid_q <= 1'b1;
              end
              default: begin
                write_state_q <= WriteResponse;
                bresp_q       <= AxiRespSlverr;
              end
            endcase
          end
        end
        WriteQueue: begin
          if (qreg_done_write) begin
            write_state_q <= WriteResponse;
            bresp_q       <= qreg_rsp_i.error ? AxiRespSlverr : AxiRespOkay;
          end
        end
        WriteDoorbell: begin
          if (doorbell_ready_i) begin
            doorbell_valid_q <= 1'b0;
            write_state_q    <= WriteResponse;
            bresp_q          <= AxiRespOkay;
          end
        end
        WriteResponse: begin
          if (s_axil_bready) begin
            write_state_q <= WriteIdle;
            aw_held_q     <= 1'b0;
            w_held_q      <= 1'b0;
          end
        end
        default: write_state_q <= WriteIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_axil_awvalid && s_axil_awready) waddr_q <= s_axil_awaddr;
    if (s_axil_wvalid && s_axil_wready) wdata_q <= s_axil_wdata;
    if (write_start) begin
      doorbell_q.queue_id <= write_decode.queue_id;
      doorbell_q.index    <= wdata_q;
    end
  end

  assign write_wants_qreg = (write_state_q == WriteQueue) && (qreg_state_q == QregIdle) &&
      !qreg_done_write;

  always_comb begin
    write_qreg_req          = '0;
    write_qreg_req.write    = 1'b1;
    write_qreg_req.queue_id = write_decode.queue_id;
    write_qreg_req.word     = write_decode.queue_word;
    write_qreg_req.wdata    = wdata_q;
  end

  assign s_axil_bvalid    = (write_state_q == WriteResponse);
  assign s_axil_bresp     = bresp_q;
  assign doorbell_o       = doorbell_q;
  assign doorbell_valid_o = doorbell_valid_q;

  // ===========================================================================
  // Read path
  // ===========================================================================

  typedef enum logic [1:0] {
    ReadIdle,
    ReadQueue,
    ReadResponse
  } read_state_e;

  read_state_e                     read_state_q;
  logic                            ar_held_q;
  logic        [AxilAddrWidth-1:0] raddr_q;
  logic        [AxilDataWidth-1:0] rdata_q;
  logic        [              1:0] rresp_q;
  decode_t                         read_decode;
  logic                            read_start;
  logic        [AxilDataWidth-1:0] global_rdata;

  assign read_decode    = decode(raddr_q);
  assign read_start     = (read_state_q == ReadIdle) && ar_held_q;
  assign s_axil_arready = alive_q && !ar_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_held_q    <= 1'b0;
      read_state_q <= ReadIdle;
      rresp_q      <= AxiRespOkay;
    end else begin
      if (s_axil_arvalid && s_axil_arready) ar_held_q <= 1'b1;

      case (read_state_q)
        ReadIdle: begin
          if (read_start) begin
            case (read_decode.region)
              RegionGlobal: begin
                read_state_q <= ReadResponse;
                rresp_q      <= global_known(read_decode.word) ? AxiRespOkay : AxiRespSlverr;
              end
              RegionQueue, RegionDoorbell: read_state_q <= ReadQueue;
              default: begin
                read_state_q <= ReadResponse;
                rresp_q      <= AxiRespSlverr;
              end
            endcase
          end
        end
        ReadQueue: begin
          if (qreg_done_read) begin
            read_state_q <= ReadResponse;
            rresp_q      <= qreg_rsp_i.error ? AxiRespSlverr : AxiRespOkay;
          end
        end
        ReadResponse: begin
          if (s_axil_rready) begin
            read_state_q <= ReadIdle;
            ar_held_q    <= 1'b0;
          end
        end
        default: read_state_q <= ReadIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_axil_arvalid && s_axil_arready) raddr_q <= s_axil_araddr;
    if (read_start) begin
      rdata_q <= (read_decode.region == RegionGlobal) ? global_rdata : '0;
    end else if (qreg_done_read) begin
      rdata_q <= qreg_rsp_i.rdata;
    end
  end

  assign read_wants_qreg = (read_state_q == ReadQueue) && (qreg_state_q == QregIdle) &&
      !qreg_done_read;

  always_comb begin
    read_qreg_req          = '0;
    read_qreg_req.queue_id = read_decode.queue_id;
    read_qreg_req.word     = read_decode.queue_word;
  end

  assign s_axil_rvalid = (read_state_q == ReadResponse);
  assign s_axil_rresp  = rresp_q;
  assign s_axil_rdata  = rdata_q;

  // ===========================================================================
  // Global registers
  // ===========================================================================

  logic               enable_q;
  logic [       31:0] backoff_q;
  logic [       31:0] poll_interval_q;
  logic [IrqBits-1:0] irq_status_q;
  logic [IrqBits-1:0] irq_enable_q;
  logic [IrqBits-1:0] irq_set;
  logic               write_ctrl;
  logic               write_irq_status;
  logic               write_irq_enable;
  logic               write_backoff;
  logic               write_poll;
  logic               write_pop;
  logic               write_ecc_corrected;
  logic               write_ecc_uncorrectable;
  logic               write_perf;

  assign write_ctrl = global_write && (write_decode.word == RegCtrl);
  assign write_irq_status = global_write && (write_decode.word == RegIrqStatus);
  assign write_irq_enable = global_write && (write_decode.word == RegIrqEnable);
  assign write_backoff = global_write && (write_decode.word == RegFetchBackoff);
  assign write_poll = global_write && (write_decode.word == RegSignalPoll);
  assign write_pop = global_write && (write_decode.word == RegErrlogPop);
  assign write_ecc_corrected = global_write && (write_decode.word == RegEccCorrected);
  assign write_ecc_uncorrectable = global_write && (write_decode.word == RegEccUncorrect);
  assign write_perf = global_write && (write_decode.word inside {RegPerfDoorbells,
      RegPerfLaunched, RegPerfRetired, RegPerfRdBeats, RegPerfWrBeats, RegPerfCyclesLo,
      RegPerfCyclesHi});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q        <= 1'b0;
      backoff_q       <= Cfg.FetchBackoff;
      poll_interval_q <= Cfg.SignalPollCycles;
      irq_status_q    <= '0;
      irq_enable_q    <= '0;
    end else begin
      if (write_ctrl) enable_q <= wdata_q[0];
      if (write_backoff) backoff_q <= wdata_q;
      if (write_poll) poll_interval_q <= wdata_q;
      if (write_irq_enable) irq_enable_q <= wdata_q[IrqBits-1:0];

      // A cause raised in the cycle of a clear stays set
      irq_status_q <= (irq_status_q & ~(write_irq_status ? wdata_q[IrqBits-1:0] : '0)) | irq_set;
    end
  end

  assign enable_o        = enable_q;
  assign backoff_o       = backoff_q;
  assign poll_interval_o = poll_interval_q;
  assign irq_o           = |(irq_status_q & irq_enable_q);

  // ===========================================================================
  // Error log
  // ===========================================================================

  err_event_t                     log_head;
  logic                           log_head_valid;
  logic                           log_in_ready;
  logic       [LogCountWidth-1:0] log_count;
  logic                           log_push;
  logic                           log_lost;
  logic                           log_overflow_q;

  // The log takes every event and drops the ones that find it full
  assign err_event_ready_o = alive_q;
  assign log_push          = err_event_valid_i && alive_q && log_in_ready;
  assign log_lost          = err_event_valid_i && alive_q && !log_in_ready;

  opw_fifo #(
      .T    (err_event_t),
      .Depth(Cfg.ErrLogDepth)
  ) u_errlog (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (err_event_i),
      .in_valid_i (log_push),
      .in_ready_o (log_in_ready),
      .out_data_o (log_head),
      .out_valid_o(log_head_valid),
      .out_ready_i(write_pop),
      .count_o    (log_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_overflow_q <= 1'b0;
    end else if (log_lost) begin
      log_overflow_q <= 1'b1;
    end else if (write_pop) begin
      log_overflow_q <= 1'b0;
    end
  end

  // ===========================================================================
  // ECC and performance counters
  // ===========================================================================

  logic [31:0] ecc_corrected_q;
  logic [31:0] ecc_uncorrectable_q;
  logic [31:0] perf_doorbells_q;
  logic [31:0] perf_launched_q;
  logic [31:0] perf_retired_q;
  logic [31:0] perf_rd_beats_q;
  logic [31:0] perf_wr_beats_q;
  logic [31:0] cycles_lo_q;
  logic [31:0] cycles_hi_q;
  logic        cycles_carry_q;
  logic        doorbell_taken;

  assign doorbell_taken = doorbell_valid_q && doorbell_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_corrected_q     <= '0;
      ecc_uncorrectable_q <= '0;
    end else begin
      if (write_ecc_corrected) begin
        ecc_corrected_q <= '0;
      end else if (ecc_corrected_i && ecc_corrected_q != '1) begin
        ecc_corrected_q <= ecc_corrected_q + 32'd1;
      end
      if (write_ecc_uncorrectable) begin
        ecc_uncorrectable_q <= '0;
      end else if (ecc_uncorrectable_i && ecc_uncorrectable_q != '1) begin
        ecc_uncorrectable_q <= ecc_uncorrectable_q + 32'd1;
      end
    end
  end

  // The upper cycle word steps on a carry computed one cycle ahead, which
  // keeps the adders at 32 bits and the 64-bit value exact in every cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_doorbells_q <= '0;
      perf_launched_q  <= '0;
      perf_retired_q   <= '0;
      perf_rd_beats_q  <= '0;
      perf_wr_beats_q  <= '0;
      cycles_lo_q      <= '0;
      cycles_hi_q      <= '0;
      cycles_carry_q   <= 1'b0;
    end else if (write_perf) begin
      perf_doorbells_q <= '0;
      perf_launched_q  <= '0;
      perf_retired_q   <= '0;
      perf_rd_beats_q  <= '0;
      perf_wr_beats_q  <= '0;
      cycles_lo_q      <= '0;
      cycles_hi_q      <= '0;
      cycles_carry_q   <= 1'b0;
    end else begin
      perf_doorbells_q <= perf_doorbells_q + 32'(doorbell_taken);
      perf_launched_q  <= perf_launched_q + 32'(perf_i.launched);
      perf_retired_q   <= perf_retired_q + 32'(perf_i.retired);
      perf_rd_beats_q  <= perf_rd_beats_q + 32'(perf_i.rd_beat);
      perf_wr_beats_q  <= perf_wr_beats_q + 32'(perf_i.wr_beat);
      cycles_lo_q      <= cycles_lo_q + 32'd1;
      cycles_hi_q      <= cycles_hi_q + 32'(cycles_carry_q);
      cycles_carry_q   <= (cycles_lo_q == 32'hFFFF_FFFE);
    end
  end

  // ===========================================================================
  // Interrupt causes and read data
  // ===========================================================================

  always_comb begin
    irq_set                      = '0;
    irq_set[IrqErrlog]           = log_push;
    irq_set[IrqErrlogOverflow]   = log_lost;
    irq_set[IrqEccCorrected]     = ecc_corrected_i;
    irq_set[IrqEccUncorrectable] = ecc_uncorrectable_i;
  end

  always_comb begin
    global_rdata = '0;
    case (read_decode.word)
      RegId:            global_rdata = IdValue;
      RegCtrl:          global_rdata = 32'(enable_q);
      RegStatus:        global_rdata = 32'(busy_i);
      RegConfig:        global_rdata = ConfigValue;
      RegIrqStatus:     global_rdata = 32'(irq_status_q);
      RegIrqEnable:     global_rdata = 32'(irq_enable_q);
      RegFetchBackoff:  global_rdata = backoff_q;
      RegSignalPoll:    global_rdata = poll_interval_q;
      RegErrlogCount:   global_rdata = {log_overflow_q, 23'd0, 8'(log_count)};
      RegErrlogInfo: begin
        if (log_head_valid) global_rdata = {log_head.code, 10'd0, log_head.queue_id};
      end
      RegErrlogIndex: begin
        if (log_head_valid) global_rdata = log_head.packet_index;
      end
      RegErrlogAddrLo: begin
        if (log_head_valid) global_rdata = log_head.addr[31:0];
      end
      RegErrlogAddrHi: begin
        if (log_head_valid) global_rdata = log_head.addr[63:32];
      end
      RegEccCorrected:  global_rdata = ecc_corrected_q;
      RegEccUncorrect:  global_rdata = ecc_uncorrectable_q;
      RegPerfDoorbells: global_rdata = perf_doorbells_q;
      RegPerfLaunched:  global_rdata = perf_launched_q;
      RegPerfRetired:   global_rdata = perf_retired_q;
      RegPerfRdBeats:   global_rdata = perf_rd_beats_q;
      RegPerfWrBeats:   global_rdata = perf_wr_beats_q;
      RegPerfCyclesLo:  global_rdata = cycles_lo_q;
      RegPerfCyclesHi:  global_rdata = cycles_hi_q;
      default:          global_rdata = '0;
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rresp
  ) && $stable(
      s_axil_rdata
  ));

  doorbell_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      doorbell_valid_o && !doorbell_ready_i |=> doorbell_valid_o && $stable(
      doorbell_o
  ));

  qreg_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      qreg_req_valid_o && !qreg_req_ready_i |=> qreg_req_valid_o && $stable(
      qreg_req_o
  ));

  qreg_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      qreg_rsp_valid_i |-> qreg_state_q != QregIdle);

  qreg_response_after_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      qreg_rsp_valid_i && qreg_state_q == QregRequest |-> qreg_req_ready_i);

  errlog_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(log_count) <= Cfg.ErrLogDepth);

  queues_fit :
  assert property (@(posedge clk_i) Cfg.NumQueues <= MaxQueues);
`endif

endmodule
