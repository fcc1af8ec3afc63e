rtl/pkg/glj_pkg.sv
-f rtl/common.f
-f rtl/agc.f
dv/unit/common/glj_tb_pkg.sv
