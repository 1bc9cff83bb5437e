# Every task drives the frame buffer and egress at 8 beats, 4 records and
# frames of at most 3 written beats (192 bytes), with a stand-in for the
# policer that decides the frames in arrival order and keeps any that section
# 4.8 of the specification does not drop. One frame is tracked, with one of
# its beats and its data (2 bits of data and of tuser).
#
# frames is an unbounded proof by induction of length two. The harness's
# invariants tie the buffer's pointers and counts, egress's queue and output
# pipeline and the tracked frame to the checker's own count of the frames,
# so the checks hold after any traffic: every beat of a kept frame leaves
# once, in order, with its data, a dropped frame's beats never leave, and no
# beat slot or record is used or freed out of turn.
#
# wait is a bounded proof from reset to depth 22 of the waits, with every
# decision made within T = 3 cycles of its last beat and at most one a slot.
# At this size the bounds are 7 beats held (M + T + 1) with m_axis_tready
# always high, 3 cycles behind a full buffer and 5 cycles (H + 2) for a
# record. Depth 22 covers filling all 8 beats and all 4 records from reset,
# a further 5 frames and the longest of these waits. cover shows in 24 steps
# that the cases the checks care about are reachable.

[tasks]
frames
wait
cover

[options]
frames: mode prove
frames: depth 2
wait: mode bmc
wait: depth 22
cover: mode cover
cover: depth 24

[engines]
frames: smtbmc yices
wait: abc bmc3
cover: smtbmc yices

[script]
frames: read_slang -D FORMAL -D SYNTHESIS --top bqt_cls_buf_formal -G WAIT=0 bqt_pkg.sv bqt_cls_pkg.sv bqt_ram_1r1w.sv bqt_cls_buf.sv bqt_cls_egress.sv bqt_cls_buf_check.sv bqt_cls_buf_formal.sv
wait: read_slang -D FORMAL -D SYNTHESIS --top bqt_cls_buf_formal -G WAIT=1 bqt_pkg.sv bqt_cls_pkg.sv bqt_ram_1r1w.sv bqt_cls_buf.sv bqt_cls_egress.sv bqt_cls_buf_check.sv bqt_cls_buf_formal.sv
cover: read_slang -D FORMAL -D SYNTHESIS -D BQT_CLS_BUF_COVER --top bqt_cls_buf_formal -G WAIT=1 bqt_pkg.sv bqt_cls_pkg.sv bqt_ram_1r1w.sv bqt_cls_buf.sv bqt_cls_egress.sv bqt_cls_buf_check.sv bqt_cls_buf_formal.sv
prep -top bqt_cls_buf_formal
memory_map
opt -fast
splitcells
opt_clean -purge

[files]
../../rtl/common/bqt_pkg.sv
../../rtl/cls/bqt_cls_pkg.sv
../../rtl/common/bqt_ram_1r1w.sv
../../rtl/cls/buf/bqt_cls_buf.sv
../../rtl/cls/egress/bqt_cls_egress.sv
../../dv/cls/tb/bqt_cls_buf_check.sv
bqt_cls_buf_formal.sv
