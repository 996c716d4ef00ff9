[tasks]
depth1
depth4
ram

[options]
mode prove

[engines]
abc pdr

[script]
depth1: read_slang -DFORMAL -DSYNTHESIS -G Depth=1 --top fv_fifo opw_pkg.sv opw_fifo.sv opw_ram_1r1w.sv fv_fifo.sv
depth4: read_slang -DFORMAL -DSYNTHESIS -G Depth=4 --top fv_fifo opw_pkg.sv opw_fifo.sv opw_ram_1r1w.sv fv_fifo.sv
ram: read_slang -DFORMAL -DSYNTHESIS -G Depth=4 -G Width=1025 --top fv_fifo opw_pkg.sv opw_fifo.sv opw_ram_1r1w.sv fv_fifo.sv
prep -top fv_fifo

[files]
../../rtl/pkg/opw_pkg.sv
../../rtl/lib/opw_fifo.sv
../../rtl/lib/opw_ram_1r1w.sv
fv_fifo.sv
