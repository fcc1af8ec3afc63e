rtl/common/glj_ram_1r1w.sv
rtl/common/glj_ram_hold.sv
rtl/common/glj_ram_1p.sv
rtl/common/glj_fifo.sv
rtl/common/glj_mult.sv
dv/unit/common/glj_tb_pkg.sv
