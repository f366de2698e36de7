+incdir+rtl
rtl/pn_rst_sync.v
rtl/pn_ram_1r1w.v
rtl/pn_ireq.v
rtl/pn_itab.v
rtl/pn_itrk.v
rtl/pn_ircv.v
rtl/pn_iupd.v
rtl/pn_icsr.v
rtl/pn_itp.v
