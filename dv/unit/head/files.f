rtl/pkg/glj_pkg.sv
rtl/head/glj_head.sv
dv/unit/common/glj_tb_pkg.sv
