-f dv/tb_itp/tb.f
+incdir+dv/tb_itp/work
dv/tb_itp/work/pn_itp_work_pkg.sv
dv/tb_itp/work/tb_itp_work.sv
