rtl/nco/glj_nco_pkg.sv
rtl/nco/glj_sincos_table.sv
rtl/nco/glj_nco_sincos.sv
rtl/nco/glj_nco.sv
