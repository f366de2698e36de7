[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 6
prove: mode prove

[engines]
bmc: smtbmc bitwuzla
prove: abc pdr

[script]
read_verilog -formal -sv -I . pn_wgt_lane.v pn_wgt_formal.sv
prep -top pn_wgt_formal
async2sync

[files]
rtl/pn_wgt_lane.v
rtl/pn_params.vh
dv/formal/wgt/pn_wgt_formal.sv
