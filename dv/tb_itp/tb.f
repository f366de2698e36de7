+incdir+rtl
+incdir+dv/tb_itp
-f rtl/pn_itp.f
dv/sva/pn_ireq_chk.sv
dv/sva/pn_itab_chk.sv
dv/sva/pn_itrk_chk.sv
dv/sva/pn_ircv_chk.sv
dv/sva/pn_iupd_chk.sv
dv/sva/pn_icsr_chk.sv
dv/sva/pn_itp_proto_chk.sv
dv/sva/pn_itp_inv_chk.sv
dv/sva/pn_itp_rcv_formal_chk.sv
dv/tb_itp/pn_itp_if.sv
dv/tb_itp/pn_itp_tb_pkg.sv
dv/tb_itp/tb_itp_top.sv
