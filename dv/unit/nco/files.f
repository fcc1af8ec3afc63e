rtl/pkg/glj_pkg.sv
-f rtl/common.f
-f rtl/nco.f
dv/unit/common/glj_tb_pkg.sv
