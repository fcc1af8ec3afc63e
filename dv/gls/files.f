rtl/pkg/glj_pkg.sv
rtl/pkg/glj_reg_pkg.sv
-f rtl/macros/macros.f
-f dv/top/env.f
dv/gls/glj_top_dut.sv
dv/top/tb_top.sv
