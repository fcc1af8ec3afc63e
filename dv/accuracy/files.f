-f rtl/glj_top.f
-f dv/top/env.f
+incdir+dv/accuracy
dv/top/glj_top_dut.sv
dv/accuracy/glj_accuracy_pkg.sv
dv/accuracy/tb_accuracy.sv
