+incdir+rtl
+incdir+dv/tb_itp
dv/gl/pn_itp_shell.sv
dv/gl/pn_itp_known_chk.sv
dv/sva/pn_itp_proto_chk.sv
dv/tb_itp/pn_itp_if.sv
dv/tb_itp/pn_itp_tb_pkg.sv
dv/tb_itp/tb_itp_top.sv
