rtl/pkg/glj_pkg.sv
rtl/pkg/glj_reg_pkg.sv
rtl/common/glj_ram_1r1w.sv
rtl/common/glj_ram_hold.sv
rtl/common/glj_ram_1p.sv
rtl/common/glj_fifo.sv
rtl/common/glj_mult.sv
-f rtl/pngen.f
-f rtl/interp.f
-f rtl/nco.f
-f rtl/track.f
-f rtl/freq.f
-f rtl/agc.f
-f rtl/acq.f
rtl/head/glj_head.sv
rtl/ctrl/glj_ctrl_pkg.sv
rtl/ctrl/glj_ctrl_load.sv
rtl/ctrl/glj_ctrl_regs.sv
rtl/ctrl/glj_ctrl_rec.sv
rtl/ctrl/glj_ctrl_acq.sv
rtl/ctrl/glj_ctrl.sv
rtl/top/glj_jump_arb.sv
rtl/top/glj_top.sv
