[tasks]
bmc
cover
prove

[options]
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 20
prove: mode prove
prove: depth 3

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla
prove: smtbmc bitwuzla

[script]
bmc: read_slang -I . -f files.f --top pn_itp_rcv_formal
cover: read_slang -I . -f files.f --top pn_itp_rcv_formal
prove: read_slang -I . -D INDUCTION -f files.f --top pn_itp_rcv_formal
chformal -assert -remove a:src=*pn_itp_rcv_formal_chk.sv*
prep -flatten -top pn_itp_rcv_formal
check -assert
# Table entries and bypass data are free in every cycle. The history and the
# winner are taken from the answers as given, so any contents will do. The
# covers keep the real tables, so that what they reach is reachable.
bmc: cutpoint w:dut.u_itab.*pn_ram_rd_data_q w:dut.u_itab.*pn_itab_byp_data_q
prove: cutpoint w:dut.u_itab.*pn_ram_rd_data_q w:dut.u_itab.*pn_itab_byp_data_q
# The AIG engine needs the undefined bits of out-of-range selects made free.
bmc: techmap t:$shiftx
bmc: setundef -anyseq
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
dv/sva/pn_itp_rcv_formal_chk.sv
dv/formal/itp_rcv/pn_itp_rcv_formal.sv
dv/formal/itp_rcv/files.f
