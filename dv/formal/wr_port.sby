[options]
mode prove

[engines]
# The run time of PDR on this model varies widely from run to run, so two
# copies race and the first verdict stands
abc pdr
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS --top fv_wr_port opw_pkg.sv opw_rst_pipe.sv opw_fifo.sv opw_ram_1r1w.sv opw_err_pick.sv opw_wr_port_w.sv opw_wr_port_err.sv opw_wr_port.sv fv_wr_port.sv
prep -top fv_wr_port

[files]
../../rtl/pkg/opw_pkg.sv
../../rtl/lib/opw_rst_pipe.sv
../../rtl/lib/opw_fifo.sv
../../rtl/lib/opw_ram_1r1w.sv
../../rtl/lib/opw_err_pick.sv
../../rtl/wr/opw_wr_port_w.sv
../../rtl/wr/opw_wr_port_err.sv
../../rtl/wr/opw_wr_port.sv
fv_wr_port.sv
