rtl/pkg/glj_pkg.sv
dv/unit/common/glj_tb_pkg.sv
dv/tb/glj_axis_if.sv
dv/tb/glj_channelizer_base_pkg.sv
dv/tb/glj_channelizer_pkg.sv
dv/tb/glj_stim_pkg.sv
dv/tb/glj_stim_axis_pkg.sv
dv/unit/channelizer/tb_channelizer_pkg.sv
