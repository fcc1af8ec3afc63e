-f dv/top/files.f
+incdir+dv/acquisition
dv/acquisition/glj_acquisition_pkg.sv
dv/acquisition/tb_acquisition.sv
