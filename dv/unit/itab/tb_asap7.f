+define+PN_ASAP7
dv/models/fakeregfile_32x46.v
dv/models/fakeregfile_128x64.v
rtl/pn_ram_1r1w.v
rtl/pn_itab.v
dv/sva/pn_itab_chk.sv
dv/unit/itab/itab_pkg.sv
dv/unit/itab/tb_itab.sv
