[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 15
prove: mode prove
cover: mode cover
cover: depth 15

[engines]
bmc: smtbmc bitwuzla
prove: abc pdr
cover: smtbmc bitwuzla

[script]
bmc: read_slang -I . -D CHECK_LOOKUP -D ANY_READS -f files.f --top pn_mdp_formal
prove: read_slang -I . -D CHECK_LOOKUP -D ANY_READS -f files.f --top pn_mdp_formal
cover: read_slang -I . -D COVER_LOOKUP -D ANY_READS -f files.f --top pn_mdp_formal
chformal -assert -remove a:src=*pn_mdp_inv_chk.sv*
prep -flatten -top pn_mdp_formal
# ENABLE and the sweep requests are free, and the copies read through the
# memory model of the harness.
cutpoint w:dut.pn_mcsr_enable w:dut.pn_mcsr_clear_req w:dut.u_mtab.*pn_ram_rd_data_q
memory_map
opt_clean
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
