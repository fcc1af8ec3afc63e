# ============================================================================
# m06.eqy
# Register file at two channels, mutant m06
# ============================================================================

# The register decode becomes a ROM in prep, and eqy proves no partition
# that holds a memory, so memories are mapped to logic.
[gold]
read_slang -D SYNTHESIS -G NUM_CHANNELS=2 --top glj_ctrl_regs gold/rtl/pkg/glj_pkg.sv gold/rtl/pkg/glj_reg_pkg.sv gold/rtl/ctrl/glj_ctrl_pkg.sv gold/rtl/common/glj_ram_1r1w.sv gold/rtl/ctrl/glj_ctrl_regs.sv
prep -top glj_ctrl_regs
memory_map

[gate]
read_slang -D SYNTHESIS -G NUM_CHANNELS=2 --top glj_ctrl_regs gate/rtl/pkg/glj_pkg.sv gate/rtl/pkg/glj_reg_pkg.sv gate/rtl/ctrl/glj_ctrl_pkg.sv gate/rtl/common/glj_ram_1r1w.sv gate/rtl/ctrl/glj_ctrl_regs.sv
prep -top glj_ctrl_regs
memory_map

[strategy sat]
use sat
depth 5
