pn_rst_sync.v
pn_ram_1r1w.v
pn_ireq.v
pn_itab.v
pn_itrk.v
pn_ircv.v
pn_iupd.v
pn_icsr.v
pn_itp.v
pn_itp_upd_formal.sv
