rtl/track/glj_track_pkg.sv
rtl/track/glj_track.sv
