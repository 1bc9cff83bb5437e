# Every task drives one policer level of two policers and two profiles, with
# one policer tracked against a reference written from sections 4.2 to 4.5
# and 4.7 of the specification. Operations, sweeps, policer writes (any
# levels, profile and stamp) and profile commits come in any order the level
# allows, and the final color is any color no better than the level's own.
#
# loop checks that every operation on the tracked policer enters the update
# loop with the levels that the operation before it in issue order left, or
# that a write set, with its profile and the time since that one's stamp.
# Rates, bursts, lengths, tokens and times take any value. It is a bounded
# proof from reset to depth 34: the post-reset sweep takes 2 cycles and a
# profile commit and a policer write 4 more, the bypass spans the 5 slots
# before an operation and the write-back comes 10 cycles after its issue, so
# 14 slots of operations fit, and cover reaches every bypass source, a kill
# and a read of the state RAM after a write-back by step 16.
#
# update checks the color and both levels of one operation from any written
# state against the reference, to depth 18. Rates are held below 256, which
# keeps the product of one rate byte, and elapsed times below 64 cycles.
# Bursts, lengths, adjust and tokens keep their full range. Together the two
# tasks give for every operation the color and levels of updating the
# tracked policer one operation at a time in order.

[tasks]
loop
update
cover

[options]
loop: mode bmc
loop: depth 34
update: mode bmc
update: depth 18
cover: mode cover
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
loop: read_slang -D FORMAL -D SYNTHESIS --top bqt_cls_police_formal -G LOOP=1 -G UPDATE=0 -G LAG=1048575 -G ELAPSED_W=19 -G RATE_BITS=32 bqt_pkg.sv bqt_cls_pkg.sv bqt_ram_1r1w.sv bqt_cls_police_level.sv bqt_cls_police_check.sv bqt_cls_police_formal.sv
update: read_slang -D FORMAL -D SYNTHESIS --top bqt_cls_police_formal -G LOOP=0 -G UPDATE=1 bqt_pkg.sv bqt_cls_pkg.sv bqt_ram_1r1w.sv bqt_cls_police_level.sv bqt_cls_police_check.sv bqt_cls_police_formal.sv
cover: read_slang -D FORMAL -D SYNTHESIS -D BQT_CLS_POLICE_COVER --top bqt_cls_police_formal -G LOOP=1 -G UPDATE=0 -G LAG=1048575 -G ELAPSED_W=19 bqt_pkg.sv bqt_cls_pkg.sv bqt_ram_1r1w.sv bqt_cls_police_level.sv bqt_cls_police_check.sv bqt_cls_police_formal.sv
prep -top bqt_cls_police_formal
memory_map
opt -fast
splitcells
opt_clean -purge

[files]
../../rtl/common/bqt_pkg.sv
../../rtl/cls/bqt_cls_pkg.sv
../../rtl/common/bqt_ram_1r1w.sv
../../rtl/cls/police/bqt_cls_police_level.sv
../../dv/cls/tb/bqt_cls_police_check.sv
bqt_cls_police_formal.sv
