rtl/pn_ram_1r1w.v
rtl/pn_trk.v
rtl/pn_rcv.v
dv/sva/pn_trk_chk.sv
dv/sva/pn_rcv_chk.sv
dv/unit/trk/tb_trk.sv
