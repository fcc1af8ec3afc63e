# ============================================================================
# m16.eqy
# Energy accumulator with boxed RAMs, mutant m16
# ============================================================================

# The mutated slice reads two bits past the RAM word, which slang reports as
# an error unless range-oob is a warning. Both RAMs are black boxes, so their
# read data are shared inputs and their write ports are compared.
[gold]
read_slang -D SYNTHESIS --keep-hierarchy -Wno-range-oob --top glj_acq_energy gold/rtl/pkg/glj_pkg.sv gold/rtl/acq/glj_acq_pkg.sv gold/rtl/common/glj_mult.sv gold/rtl/common/glj_ram_1r1w.sv gold/rtl/acq/glj_acq_energy.sv
blackbox glj_ram_1r1w*
prep -top glj_acq_energy

[gate]
read_slang -D SYNTHESIS --keep-hierarchy -Wno-range-oob --top glj_acq_energy gate/rtl/pkg/glj_pkg.sv gate/rtl/acq/glj_acq_pkg.sv gate/rtl/common/glj_mult.sv gate/rtl/common/glj_ram_1r1w.sv gate/rtl/acq/glj_acq_energy.sv
blackbox glj_ram_1r1w*
prep -top glj_acq_energy

[strategy sat]
use sat
depth 5
