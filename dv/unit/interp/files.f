rtl/pkg/glj_pkg.sv
-f rtl/common.f
-f rtl/interp.f
dv/unit/common/glj_tb_pkg.sv
dv/unit/interp/glj_interp_model_pkg.sv
dv/unit/interp/glj_interp_tb_if.sv
dv/unit/interp/glj_interp_tb_pkg.sv
