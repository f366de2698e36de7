rtl/pn_ram_1r1w.v
rtl/pn_itab.v
dv/sva/pn_itab_chk.sv
dv/unit/itab/itab_pkg.sv
dv/unit/itab/tb_itab.sv
