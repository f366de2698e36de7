[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 15

[engines]
bmc: smtbmc bitwuzla

[script]
read_slang -I . -D CHECK_WEIGHTS -f files.f --top pn_bpu_formal
chformal -assert -remove a:src=*pn_bpu_inv_chk.sv*
prep -flatten -top pn_bpu_formal
async2sync

[files]
rtl/pn_rst_sync.v
rtl/pn_ram_sp.v
rtl/pn_ram_1r1w.v
rtl/pn_req.v
rtl/pn_wgt.v
rtl/pn_wgt_lane.v
rtl/pn_sum.v
rtl/pn_trk.v
rtl/pn_rcv.v
rtl/pn_trn.v
rtl/pn_csr.v
rtl/pn_bpu.v
rtl/pn_params.vh
dv/sva/pn_bpu_inv_chk.sv
dv/formal/bpu/pn_bpu_formal.sv
dv/formal/bpu/files.f
