dv/unit/common/glj_tb_pkg.sv
rtl/pkg/glj_pkg.sv
-f rtl/common.f
-f rtl/freq.f
dv/unit/freq/glj_freq_model_pkg.sv
dv/unit/freq/glj_freq_tb_pkg.sv
