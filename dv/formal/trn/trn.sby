[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 20
prove: mode prove
prove: depth 12

[engines]
bmc: abc bmc3
prove: abc pdr

[script]
read_slang -I . pn_trn.v pn_trn_formal.sv --top pn_trn_formal
prep -top pn_trn_formal
async2sync

[files]
rtl/pn_trn.v
rtl/pn_params.vh
dv/formal/trn/pn_trn_formal.sv
