[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 12
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
bmc: abc bmc3
prove: abc pdr
cover: smtbmc yices

[script]
bmc: read_slang -I . -G FREE_START=1 pn_csr.v pn_csr_formal.sv --top pn_csr_formal
cover: read_slang -I . -G FREE_START=1 pn_csr.v pn_csr_formal.sv --top pn_csr_formal
prove: read_slang -I . pn_csr.v pn_csr_formal.sv --top pn_csr_formal
prep -top pn_csr_formal
async2sync

[files]
rtl/pn_csr.v
rtl/pn_params.vh
dv/formal/csr/pn_csr_formal.sv
