rtl/pngen/glj_pngen_pkg.sv
rtl/pngen/glj_xor_tree.sv
rtl/pngen/glj_pngen.sv
rtl/pngen/glj_jump.sv
