rtl/agc/glj_agc_pkg.sv
rtl/agc/glj_agc_log2_table.sv
rtl/agc/glj_agc_level.sv
rtl/agc/glj_agc_words.sv
rtl/agc/glj_agc.sv
