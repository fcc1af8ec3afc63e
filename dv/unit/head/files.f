rtl/pkg/glj_pkg.sv
rtl/common/glj_ram_1r1w.sv
rtl/head/glj_head.sv
dv/unit/common/glj_tb_pkg.sv
