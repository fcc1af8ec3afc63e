# ============================================================================
# m19.eqy
# DLL discriminator, mutant m19
# ============================================================================

[gold]
read_slang -D SYNTHESIS --top glj_freq_disc gold/rtl/pkg/glj_pkg.sv gold/rtl/freq/glj_freq_pkg.sv gold/rtl/freq/glj_divider.sv gold/rtl/freq/glj_freq_disc.sv
prep -top glj_freq_disc

[gate]
read_slang -D SYNTHESIS --top glj_freq_disc gate/rtl/pkg/glj_pkg.sv gate/rtl/freq/glj_freq_pkg.sv gate/rtl/freq/glj_divider.sv gate/rtl/freq/glj_freq_disc.sv
prep -top glj_freq_disc

[strategy sat]
use sat
depth 5
