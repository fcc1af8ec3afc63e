rtl/pkg/glj_pkg.sv
-f rtl/common.f
-f rtl/pngen.f
dv/unit/common/glj_tb_pkg.sv
dv/unit/pngen/glj_pngen_tb_pkg.sv
