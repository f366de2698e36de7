[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 8
prove: mode prove

[engines]
bmc: abc bmc3
prove: abc pdr

[script]
read_slang -I . pn_sum.v pn_sum_formal.sv --top pn_sum_formal
prep -top pn_sum_formal
async2sync

[files]
rtl/pn_sum.v
rtl/pn_params.vh
dv/formal/sum/pn_sum_formal.sv
