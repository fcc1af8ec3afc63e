rtl/interp/glj_interp_pkg.sv
rtl/interp/glj_interp_table.sv
rtl/interp/glj_interp_halfband.sv
rtl/interp/glj_interp_farrow.sv
rtl/interp/glj_dll.sv
rtl/interp/glj_interp.sv
