rtl/freq/glj_freq_pkg.sv
rtl/freq/glj_recip_table.sv
rtl/freq/glj_cordic.sv
rtl/freq/glj_divider.sv
rtl/freq/glj_freq_input.sv
rtl/freq/glj_freq_disc.sv
rtl/freq/glj_freq_seg_state.sv
rtl/freq/glj_freq_segment.sv
rtl/freq/glj_fll.sv
rtl/freq/glj_fin_divide.sv
rtl/freq/glj_fin_slope.sv
rtl/freq/glj_fin_record.sv
rtl/freq/glj_finalise.sv
rtl/freq/glj_freq.sv
