// =============================================================================
// opw_tb_if.sv : Host-side signals shared by the testbench classes
// =============================================================================

interface opw_tb_if (
    input logic clk
);

  import opw_pkg::*;

  logic                       rst_n;
  longint                     cycle;
  logic   [AxilAddrWidth-1:0] s_axil_awaddr;
  logic                       s_axil_awvalid;
  logic                       s_axil_awready;
  logic   [AxilDataWidth-1:0] s_axil_wdata;
  logic   [AxilStrbWidth-1:0] s_axil_wstrb;
  logic                       s_axil_wvalid;
  logic                       s_axil_wready;
  logic   [              1:0] s_axil_bresp;
  logic                       s_axil_bvalid;
  logic                       s_axil_bready;
  logic   [AxilAddrWidth-1:0] s_axil_araddr;
  logic                       s_axil_arvalid;
  logic                       s_axil_arready;
  logic   [AxilDataWidth-1:0] s_axil_rdata;
  logic   [              1:0] s_axil_rresp;
  logic                       s_axil_rvalid;
  logic                       s_axil_rready;
  logic                       irq;

  // Dispatch measurement
  longint                     watch_addr;
  longint                     fetch_cycle;

  // Join probe measurement
  longint                     probe_pass_cycles;

  // Scratchpad fault injection
  int                         ecc_flips_left;
  int                         ecc_flip_bits;
  int                         ecc_flip_every;
  longint                     ecc_word_writes;
  longint                     ecc_flips_placed;
  longint                     ecc_single_reads;
  longint                     ecc_double_reads;
  int                         ecc_fail_queue;
  int                         ecc_fail_index;

endinterface
