[tasks]
two
four
five

[options]
mode prove

[engines]
abc pdr

[script]
two: read_slang -DFORMAL -DSYNTHESIS -G N=2 --top fv_rr_arb opw_rr_arb.sv fv_rr_arb.sv
four: read_slang -DFORMAL -DSYNTHESIS -G N=4 --top fv_rr_arb opw_rr_arb.sv fv_rr_arb.sv
five: read_slang -DFORMAL -DSYNTHESIS -G N=5 --top fv_rr_arb opw_rr_arb.sv fv_rr_arb.sv
prep -top fv_rr_arb

[files]
../../rtl/lib/opw_rr_arb.sv
fv_rr_arb.sv
