-f dv/top/files.f
+incdir+dv/accuracy
dv/accuracy/glj_accuracy_pkg.sv
dv/accuracy/tb_accuracy.sv
