+incdir+rtl
rtl/pn_rst_sync.v
rtl/pn_ram_1r1w.v
rtl/pn_mreq.v
rtl/pn_mtab.v
rtl/pn_mtrk.v
rtl/pn_mtrn.v
rtl/pn_mcsr.v
rtl/pn_mdp.v
