# ============================================================================
# ctrl_rec.sby
# glj_ctrl_rec record path proofs
# ============================================================================

[tasks]
prove_framing prove framing pdr
prove_order prove order pdr
prove_entry prove entry
prove_grant prove grant
prove_hold prove hold pdr
cover_live cover live
cover_channel channel_cover
prove_channel_order prove channel kind

[options]
prove: mode prove
entry: depth 8
grant: depth 2
kind: depth 6
cover: mode cover
cover: depth 24
channel_cover: mode cover
channel_cover: depth 24

[engines]
pdr: abc pdr
entry: smtbmc yices
grant: smtbmc yices
kind: smtbmc yices
cover: smtbmc yices
channel_cover: smtbmc yices

[script]
framing: read_slang -D FORMAL -D SYNTHESIS -G QUEUE_DEPTH=1 -G LIVE_ONLY=0 -G CHECK_FRAMING=1 -G CHECK_ORDER=0 -G CHECK_BALANCE=0 -G CHECK_ENTRY=0 -G CHECK_HOLD=0 -G CHECK_GRANT=0 --top glj_ctrl_rec_formal glj_pkg.sv glj_reg_pkg.sv glj_ctrl_pkg.sv glj_ram_1r1w.sv glj_fifo.sv glj_ctrl_rec.sv glj_ctrl_rec_formal.sv
order: read_slang -D FORMAL -D SYNTHESIS -G QUEUE_DEPTH=1 -G LIVE_ONLY=0 -G CHECK_FRAMING=0 -G CHECK_ORDER=1 -G CHECK_BALANCE=0 -G CHECK_ENTRY=0 -G CHECK_HOLD=0 -G CHECK_GRANT=0 --top glj_ctrl_rec_formal glj_pkg.sv glj_reg_pkg.sv glj_ctrl_pkg.sv glj_ram_1r1w.sv glj_fifo.sv glj_ctrl_rec.sv glj_ctrl_rec_formal.sv
channel: read_slang -D FORMAL -D SYNTHESIS -G QUEUE_DEPTH=1 -G LIVE_ONLY=0 -G ORDER_ACROSS=1 -G CHECK_CHANNEL=1 -G CHECK_FRAMING=0 -G CHECK_ORDER=1 -G CHECK_BALANCE=0 -G CHECK_ENTRY=0 -G CHECK_HOLD=0 -G CHECK_GRANT=1 --top glj_ctrl_rec_formal glj_pkg.sv glj_reg_pkg.sv glj_ctrl_pkg.sv glj_ram_1r1w.sv glj_fifo.sv glj_ctrl_rec.sv glj_ctrl_rec_formal.sv
entry: read_slang -D FORMAL -D SYNTHESIS -G LIVE_ONLY=0 -G CHECK_FRAMING=0 -G CHECK_ORDER=0 -G CHECK_BALANCE=0 -G CHECK_ENTRY=1 -G CHECK_HOLD=0 -G CHECK_GRANT=0 --top glj_ctrl_rec_formal glj_pkg.sv glj_reg_pkg.sv glj_ctrl_pkg.sv glj_ram_1r1w.sv glj_fifo.sv glj_ctrl_rec.sv glj_ctrl_rec_formal.sv
grant: read_slang -D FORMAL -D SYNTHESIS -G QUEUE_DEPTH=1 -G LIVE_ONLY=0 -G ORDER_ACROSS=1 -G CHECK_FRAMING=0 -G CHECK_ORDER=0 -G CHECK_BALANCE=0 -G CHECK_ENTRY=0 -G CHECK_HOLD=0 -G CHECK_GRANT=1 --top glj_ctrl_rec_formal glj_pkg.sv glj_reg_pkg.sv glj_ctrl_pkg.sv glj_ram_1r1w.sv glj_fifo.sv glj_ctrl_rec.sv glj_ctrl_rec_formal.sv
hold: read_slang -D FORMAL -D SYNTHESIS -G LIVE_ONLY=0 -G CHECK_FRAMING=0 -G CHECK_ORDER=0 -G CHECK_BALANCE=0 -G CHECK_ENTRY=0 -G CHECK_HOLD=1 -G CHECK_GRANT=0 --top glj_ctrl_rec_formal glj_pkg.sv glj_reg_pkg.sv glj_ctrl_pkg.sv glj_ram_1r1w.sv glj_fifo.sv glj_ctrl_rec.sv glj_ctrl_rec_formal.sv
cover: read_slang -D FORMAL -D SYNTHESIS -G LIVE_ONLY=1 -G CHECK_FRAMING=0 -G CHECK_ORDER=0 -G CHECK_BALANCE=0 -G CHECK_ENTRY=0 -G CHECK_HOLD=0 -G CHECK_GRANT=0 --top glj_ctrl_rec_formal glj_pkg.sv glj_reg_pkg.sv glj_ctrl_pkg.sv glj_ram_1r1w.sv glj_fifo.sv glj_ctrl_rec.sv glj_ctrl_rec_formal.sv
channel_cover: read_slang -D FORMAL -D SYNTHESIS -G LIVE_ONLY=1 -G ORDER_ACROSS=1 -G CHECK_FRAMING=0 -G CHECK_ORDER=0 -G CHECK_BALANCE=0 -G CHECK_ENTRY=0 -G CHECK_HOLD=0 -G CHECK_GRANT=0 --top glj_ctrl_rec_formal glj_pkg.sv glj_reg_pkg.sv glj_ctrl_pkg.sv glj_ram_1r1w.sv glj_fifo.sv glj_ctrl_rec.sv glj_ctrl_rec_formal.sv
prep -top glj_ctrl_rec_formal
memory_map
opt_clean

[files]
../../rtl/pkg/glj_pkg.sv
../../rtl/pkg/glj_reg_pkg.sv
../../rtl/ctrl/glj_ctrl_pkg.sv
../../rtl/common/glj_ram_1r1w.sv
../../rtl/common/glj_fifo.sv
../../rtl/ctrl/glj_ctrl_rec.sv
glj_ctrl_rec_formal.sv
