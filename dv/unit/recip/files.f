rtl/pkg/glj_pkg.sv
rtl/freq/glj_freq_pkg.sv
rtl/freq/glj_recip_table.sv
