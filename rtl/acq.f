rtl/acq/glj_acq_pkg.sv
rtl/pngen/glj_replica.sv
rtl/acq/glj_acq_remainder.sv
rtl/acq/glj_acq_corr.sv
rtl/acq/glj_acq_energy.sv
rtl/acq/glj_acq_peaks.sv
rtl/acq/glj_acq_decide.sv
rtl/acq/glj_acq.sv
