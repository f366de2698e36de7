[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 20
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
bmc: abc bmc3
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -I . pn_trn.v pn_trn_formal.sv --top pn_trn_formal
prep -top pn_trn_formal
async2sync

[files]
rtl/pn_trn.v
rtl/pn_params.vh
dv/formal/trn/pn_trn_formal.sv
