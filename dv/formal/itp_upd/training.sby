[tasks]
bmc
prove
cover

[options]
# The ring is full with a recovery in cycle 8 and the queue at its deepest in
# cycle 10. A clocked check of cycle n is made at step n + 1.
bmc: mode bmc
bmc: depth 13
prove: mode prove
cover: mode cover
cover: depth 13

[engines]
bmc: smtbmc bitwuzla
prove: abc pdr
cover: smtbmc bitwuzla

[script]
bmc: read_slang -I . -D CHECK_COUNT -D CHECK_ORDER -D ANY_TABLES -f files.f --top pn_itp_upd_formal
prove: read_slang -I . -D CHECK_COUNT -f files.f --top pn_itp_upd_formal
cover: read_slang -I . -D COVER_TRAINING -D ANY_TABLES -f files.f --top pn_itp_upd_formal
prep -flatten -top pn_itp_upd_formal
# The tables start from any contents instead of the clear sweep.
bmc: cutpoint w:dut.u_itab.pn_itab_sweep_q
cover: cutpoint w:dut.u_itab.pn_itab_sweep_q
async2sync
# abc takes no undefined constants, which out-of-range selects leave.
prove: techmap t:$shiftx
prove: setundef -anyseq

[files]
rtl/pn_rst_sync.v
rtl/pn_ram_1r1w.v
rtl/pn_ireq.v
rtl/pn_itab.v
rtl/pn_itrk.v
rtl/pn_ircv.v
rtl/pn_iupd.v
rtl/pn_icsr.v
rtl/pn_itp.v
rtl/pn_itp_params.vh
rtl/pn_itp_hash.vh
dv/formal/itp_upd/pn_itp_upd_formal.sv
dv/formal/itp_upd/files.f
