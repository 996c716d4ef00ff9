rtl/pkg/opw_pkg.sv
rtl/lib/opw_secded_pkg.sv
rtl/lib/opw_fifo.sv
rtl/lib/opw_rr_arb.sv
rtl/lib/opw_ram_sp.sv
rtl/lib/opw_ram_1r1w.sv
rtl/lib/opw_secded_enc.sv
rtl/lib/opw_secded_dec.sv
rtl/lib/opw_rst_sync.sv
rtl/lib/opw_rst_pipe.sv
rtl/lib/opw_err_pick.sv
