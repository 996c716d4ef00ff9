// =============================================================================
// lib_ram_sp_check.sv : opw_ram_sp against an array model
// =============================================================================

module lib_ram_sp_check #(
    parameter int unsigned Depth = 2048,
    parameter int unsigned Width = 39
) (
    input  logic clk_i,
    input  logic run_i,
    output int   errors_o,
    output int   reads_o
);

  localparam int unsigned AddrWidth = $clog2(Depth);

  logic                 req;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [    Width-1:0] wdata;
  logic [    Width-1:0] rdata;

  opw_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  logic [Width-1:0] model      [Depth];
  bit               written    [Depth];
  logic [Width-1:0] expected;
  bit               check_next;
  int               errors;
  int               reads;

  assign errors_o = errors;
  assign reads_o  = reads;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] value;
    for (int i = 0; i < Width; i += 32) value = (value << 32) | Width'($urandom());
    return value;
  endfunction

  initial begin
    errors     = 0;
    reads      = 0;
    check_next = 0;
    req        = 1'b0;
    we         = 1'b0;
    addr       = '0;
    wdata      = '0;

    forever begin
      @(negedge clk_i);

      if (check_next) begin
        reads++;
        if (rdata !== expected) begin
          errors++;
          if (errors <= 10) $display("ram_sp %0dx%0d: read data differs", Depth, Width);
        end
      end
      check_next = 0;

      req   = run_i && ($urandom_range(99) < 80);
      we    = ($urandom_range(99) < 50);
      addr  = AddrWidth'($urandom_range(Depth - 1));
      wdata = random_word();

      if (req && we) begin
        model[addr]   = wdata;
        written[addr] = 1;
      end else if (req && written[addr]) begin
        expected   = model[addr];
        check_next = 1;
      end
    end
  end

endmodule
