+incdir+dv/unit/ctrl
rtl/pkg/glj_pkg.sv
rtl/pkg/glj_reg_pkg.sv
-f rtl/common.f
rtl/ctrl/glj_ctrl_pkg.sv
rtl/ctrl/glj_ctrl_load.sv
rtl/ctrl/glj_ctrl_regs.sv
rtl/ctrl/glj_ctrl_rec.sv
rtl/ctrl/glj_ctrl_acq.sv
rtl/ctrl/glj_ctrl.sv
dv/unit/common/glj_tb_pkg.sv
dv/unit/ctrl/glj_ctrl_tb_pkg.sv
