pn_rst_sync.v
pn_ram_1r1w.v
pn_mreq.v
pn_mtab.v
pn_mtrk.v
pn_mtrn.v
pn_mcsr.v
pn_mdp.v
pn_mdp_inv_chk.sv
pn_mdp_formal.sv
