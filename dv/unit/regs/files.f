dv/unit/common/glj_tb_pkg.sv
