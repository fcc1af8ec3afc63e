dv/unit/common/glj_tb_pkg.sv
rtl/pkg/glj_pkg.sv
-f rtl/common.f
-f rtl/pngen.f
-f rtl/acq.f
dv/unit/acq/glj_acq_model_pkg.sv
dv/unit/acq/glj_acq_tb_pkg.sv
