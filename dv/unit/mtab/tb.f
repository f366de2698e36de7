rtl/pn_ram_1r1w.v
rtl/pn_mtab.v
dv/sva/pn_mtab_chk.sv
dv/unit/mtab/tb_mtab.sv
