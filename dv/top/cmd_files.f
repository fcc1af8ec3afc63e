-f rtl/glj_top.f
-f dv/top/env.f
dv/top/glj_top_cmd_pkg.sv
dv/top/glj_top_dut.sv
dv/top/tb_top_cmd.sv
