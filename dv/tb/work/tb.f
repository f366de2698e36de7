-f dv/tb/tb.f
+incdir+dv/tb/work
dv/tb/work/pn_work_pkg.sv
dv/tb/work/tb_work.sv
