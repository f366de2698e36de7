[tasks]
bmc
cover

[options]
# A provider at ctr 3 or 0 is first applied in cycle 7 and a blocked allocation
# in cycle 8. A clocked check of cycle n is made at step n + 1.
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 12

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
bmc: read_slang -I . -D CHECK_SATURATION -D ANY_TABLES -f files.f --top pn_itp_upd_formal
cover: read_slang -I . -D COVER_SATURATION -D ANY_TABLES -f files.f --top pn_itp_upd_formal
prep -flatten -top pn_itp_upd_formal
# The tables start from any contents instead of the clear sweep.
bmc: cutpoint w:dut.u_itab.pn_itab_sweep_q
cover: cutpoint w:dut.u_itab.pn_itab_sweep_q
async2sync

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
