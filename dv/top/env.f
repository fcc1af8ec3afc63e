+incdir+dv/model
+incdir+dv/top
dv/model/glj_model_pkg.sv
dv/tb/glj_axis_if.sv
dv/tb/glj_channelizer_base_pkg.sv
dv/tb/glj_channelizer_pkg.sv
dv/tb/glj_stim_pkg.sv
dv/tb/glj_stim_axis_pkg.sv
dv/top/glj_top_if.sv
dv/top/glj_top_tb_pkg.sv
