[tasks]
one
two

[options]
mode prove

[engines]
abc pdr

[script]
one: read_slang -DFORMAL -DSYNTHESIS -G NumQueues=1 --top fv_cmdq opw_pkg.sv opw_rst_pipe.sv opw_fifo.sv opw_ram_1r1w.sv opw_rr_arb.sv opw_cmdq_access.sv opw_cmdq_barrier.sv opw_cmdq_core.sv opw_cmdq_fetch.sv opw_cmdq_index.sv opw_cmdq_launch.sv opw_cmdq_release.sv opw_cmdq_state.sv opw_cmdq_table.sv opw_cmdq.sv fv_cmdq.sv
two: read_slang -DFORMAL -DSYNTHESIS -G NumQueues=2 --top fv_cmdq opw_pkg.sv opw_rst_pipe.sv opw_fifo.sv opw_ram_1r1w.sv opw_rr_arb.sv opw_cmdq_access.sv opw_cmdq_barrier.sv opw_cmdq_core.sv opw_cmdq_fetch.sv opw_cmdq_index.sv opw_cmdq_launch.sv opw_cmdq_release.sv opw_cmdq_state.sv opw_cmdq_table.sv opw_cmdq.sv fv_cmdq.sv
prep -top fv_cmdq

[files]
../../rtl/pkg/opw_pkg.sv
../../rtl/lib/opw_rst_pipe.sv
../../rtl/lib/opw_fifo.sv
../../rtl/lib/opw_ram_1r1w.sv
../../rtl/lib/opw_rr_arb.sv
../../rtl/cmdq/opw_cmdq_access.sv
../../rtl/cmdq/opw_cmdq_barrier.sv
../../rtl/cmdq/opw_cmdq_core.sv
../../rtl/cmdq/opw_cmdq_fetch.sv
../../rtl/cmdq/opw_cmdq_index.sv
../../rtl/cmdq/opw_cmdq_launch.sv
../../rtl/cmdq/opw_cmdq_release.sv
../../rtl/cmdq/opw_cmdq_state.sv
../../rtl/cmdq/opw_cmdq_table.sv
../../rtl/cmdq/opw_cmdq.sv
fv_cmdq.sv
