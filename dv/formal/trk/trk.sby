[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 16
prove: mode prove

[engines]
bmc: abc bmc3
prove: abc pdr

[script]
read_slang -I . pn_trk.v pn_ram_1r1w.v pn_trk_formal.sv --top pn_trk_formal
prep -top pn_trk_formal
async2sync

[files]
rtl/pn_trk.v
rtl/pn_ram_1r1w.v
rtl/pn_params.vh
dv/formal/trk/pn_trk_formal.sv
