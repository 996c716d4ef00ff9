// =============================================================================
// lib_ram_1r1w_check.sv : opw_ram_1r1w against an array model
// =============================================================================

module lib_ram_1r1w_check #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64
) (
    input  logic clk_i,
    input  logic run_i,
    output int   errors_o,
    output int   reads_o,
    output int   collisions_o
);

  localparam int unsigned AddrWidth = $clog2(Depth);

  logic                 we;
  logic [AddrWidth-1:0] waddr;
  logic [    Width-1:0] wdata;
  logic                 re;
  logic [AddrWidth-1:0] raddr;
  logic [    Width-1:0] rdata;

  opw_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  logic [Width-1:0] model      [Depth];
  bit               written    [Depth];
  logic [Width-1:0] expected;
  bit               check_next;
  int               errors;
  int               reads;
  int               collisions;

  assign errors_o     = errors;
  assign reads_o      = reads;
  assign collisions_o = collisions;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] value;
    for (int i = 0; i < Width; i += 32) value = (value << 32) | Width'($urandom());
    return value;
  endfunction

  initial begin
    errors     = 0;
    reads      = 0;
    collisions = 0;
    check_next = 0;
    we         = 1'b0;
    re         = 1'b0;
    waddr      = '0;
    raddr      = '0;
    wdata      = '0;

    forever begin
      @(negedge clk_i);

      if (check_next) begin
        reads++;
        if (rdata !== expected) begin
          errors++;
          if (errors <= 10) $display("ram_1r1w %0dx%0d: read data differs", Depth, Width);
        end
      end
      check_next = 0;

      we    = run_i && ($urandom_range(99) < 60);
      re    = run_i && ($urandom_range(99) < 60);
      waddr = AddrWidth'($urandom_range(Depth - 1));
      raddr = AddrWidth'($urandom_range(Depth - 1));
      wdata = random_word();

      // One read in eight targets the address being written and expects old data
      if ($urandom_range(7) == 0) raddr = waddr;
      if (re && we && raddr == waddr && written[raddr]) collisions++;

      if (re && written[raddr]) begin
        expected   = model[raddr];
        check_next = 1;
      end
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1;
      end
    end
  end

endmodule
