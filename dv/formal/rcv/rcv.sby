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
read_slang -I . pn_rcv.v pn_rcv_formal.sv --top pn_rcv_formal
prep -top pn_rcv_formal
async2sync

[files]
rtl/pn_rcv.v
rtl/pn_params.vh
dv/formal/rcv/pn_rcv_formal.sv
