-f rtl/glj_top.f
-f dv/top/env.f
+incdir+dv/acquisition
dv/top/glj_top_dut.sv
dv/acquisition/glj_acquisition_pkg.sv
dv/acquisition/tb_acquisition.sv
