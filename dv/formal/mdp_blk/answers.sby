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
bmc: read_slang -I . -D CHECK_ANSWERS -f files.f --top pn_mdp_formal
prove: read_slang -I . -D CHECK_ANSWERS -f files.f --top pn_mdp_formal
cover: read_slang -I . -D COVER_ANSWERS -f files.f --top pn_mdp_formal
chformal -assert -remove a:src=*pn_mdp_inv_chk.sv*
prep -flatten -top pn_mdp_formal
# Any table: the sets of every slot are free in every cycle.
cutpoint w:dut.pn_mtab_set_d1 w:dut.pn_mtab_ssid_d1
memory_map
opt_clean
bmc: techmap t:$shiftx
bmc: setundef -anyseq
prove: techmap t:$shiftx
prove: setundef -anyseq
async2sync

[files]
rtl/pn_rst_sync.v
rtl/pn_ram_1r1w.v
rtl/pn_mreq.v
rtl/pn_mtab.v
rtl/pn_mtrk.v
rtl/pn_mtrn.v
rtl/pn_mcsr.v
rtl/pn_mdp.v
rtl/pn_mdp_params.vh
rtl/pn_mdp_hash.vh
dv/sva/pn_mdp_inv_chk.sv
dv/formal/mdp_blk/pn_mdp_formal.sv
dv/formal/mdp_blk/files.f
