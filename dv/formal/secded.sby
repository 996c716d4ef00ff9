[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS --top fv_secded opw_secded_pkg.sv opw_secded_enc.sv opw_secded_dec.sv fv_secded.sv
prep -top fv_secded

[files]
../../rtl/lib/opw_secded_pkg.sv
../../rtl/lib/opw_secded_enc.sv
../../rtl/lib/opw_secded_dec.sv
fv_secded.sv
