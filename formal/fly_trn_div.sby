[tasks]
wide
narrow
reach

[options]
wide: mode prove
narrow: mode prove
reach: mode cover
reach: depth 12

[engines]
wide: abc pdr
narrow: abc pdr
reach: smtbmc yices

[script]
wide: read_slang --top fv_trn_div -G DIVIDEND_W=9 -G DIVISOR_W=4 -G QUOTIENT_W=4 fly_trn_div.sv fv_trn_div.sv
narrow: read_slang --top fv_trn_div -G DIVIDEND_W=6 -G DIVISOR_W=4 -G QUOTIENT_W=4 fly_trn_div.sv fv_trn_div.sv
reach: read_slang --top fv_trn_div fly_trn_div.sv fv_trn_div.sv
prep -top fv_trn_div

[files]
../rtl/fly_trn_div.sv
fv_trn_div.sv
