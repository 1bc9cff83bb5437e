# ============================================================================
# m23.ys
# Mutant m23 against the clean policer levels
# ============================================================================

# The profile index has index_w(CFG.profiles) bits, and with a power of two
# profiles every value of it is below CFG.profiles, so the bound always holds
# and its default is never chosen. The levels are proven inside bqt_cls_police
# because their policer and profile types come from there. The RAM wrappers,
# the frame FIFO and the register window are turned into ports of the module,
# so their outputs are free and the same on both sides. Every signal is matched
# by name and proven. The proof runs at full size (256 profiles), then at the
# reduced size of the unit testbench (8 profiles, CFG below).

# Full size
read_verilog -lib dv/macros/fakeram7_*.v dv/macros/fakeregfile_*.v
read_slang -D SYNTHESIS --keep-hierarchy --top bqt_cls_police gold/common/bqt_pkg.sv gold/cls/bqt_cls_pkg.sv gold/common/bqt_ram_1r1w.sv gold/cls/police/bqt_cls_police_fifo.sv gold/cls/police/bqt_cls_police_level.sv gold/cls/police/bqt_cls_police_csr.sv gold/cls/police/bqt_cls_police.sv
blackbox bqt_ram_1r1w* bqt_cls_police_fifo* bqt_cls_police_csr*
hierarchy -top bqt_cls_police
proc
memory
flatten
expose -evert t:bqt_ram_1r1w* t:bqt_cls_police_fifo* t:bqt_cls_police_csr*
select -assert-none t:bqt_ram_1r1w* t:bqt_cls_police_fifo* t:bqt_cls_police_csr*
opt_clean
async2sync
rename bqt_cls_police gold
design -stash gold

read_verilog -lib dv/macros/fakeram7_*.v dv/macros/fakeregfile_*.v
read_slang -D SYNTHESIS --keep-hierarchy --top bqt_cls_police rtl/common/bqt_pkg.sv rtl/cls/bqt_cls_pkg.sv rtl/common/bqt_ram_1r1w.sv rtl/cls/police/bqt_cls_police_fifo.sv rtl/cls/police/bqt_cls_police_level.sv rtl/cls/police/bqt_cls_police_csr.sv rtl/cls/police/bqt_cls_police.sv
blackbox bqt_ram_1r1w* bqt_cls_police_fifo* bqt_cls_police_csr*
hierarchy -top bqt_cls_police
proc
memory
flatten
expose -evert t:bqt_ram_1r1w* t:bqt_cls_police_fifo* t:bqt_cls_police_csr*
select -assert-none t:bqt_ram_1r1w* t:bqt_cls_police_fifo* t:bqt_cls_police_csr*
opt_clean
async2sync
rename bqt_cls_police gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_status -assert

# Reduced size
design -reset
read_verilog -lib dv/macros/fakeram7_*.v dv/macros/fakeregfile_*.v
read_slang -D SYNTHESIS --keep-hierarchy -G CFG=256'h0000000400000010000000100000000800000004000000400000001000000800 --top bqt_cls_police gold/common/bqt_pkg.sv gold/cls/bqt_cls_pkg.sv gold/common/bqt_ram_1r1w.sv gold/cls/police/bqt_cls_police_fifo.sv gold/cls/police/bqt_cls_police_level.sv gold/cls/police/bqt_cls_police_csr.sv gold/cls/police/bqt_cls_police.sv
blackbox bqt_ram_1r1w* bqt_cls_police_fifo* bqt_cls_police_csr*
hierarchy -top bqt_cls_police
proc
memory
flatten
expose -evert t:bqt_ram_1r1w* t:bqt_cls_police_fifo* t:bqt_cls_police_csr*
select -assert-none t:bqt_ram_1r1w* t:bqt_cls_police_fifo* t:bqt_cls_police_csr*
opt_clean
async2sync
rename bqt_cls_police gold
design -stash gold

read_verilog -lib dv/macros/fakeram7_*.v dv/macros/fakeregfile_*.v
read_slang -D SYNTHESIS --keep-hierarchy -G CFG=256'h0000000400000010000000100000000800000004000000400000001000000800 --top bqt_cls_police rtl/common/bqt_pkg.sv rtl/cls/bqt_cls_pkg.sv rtl/common/bqt_ram_1r1w.sv rtl/cls/police/bqt_cls_police_fifo.sv rtl/cls/police/bqt_cls_police_level.sv rtl/cls/police/bqt_cls_police_csr.sv rtl/cls/police/bqt_cls_police.sv
blackbox bqt_ram_1r1w* bqt_cls_police_fifo* bqt_cls_police_csr*
hierarchy -top bqt_cls_police
proc
memory
flatten
expose -evert t:bqt_ram_1r1w* t:bqt_cls_police_fifo* t:bqt_cls_police_csr*
select -assert-none t:bqt_ram_1r1w* t:bqt_cls_police_fifo* t:bqt_cls_police_csr*
opt_clean
async2sync
rename bqt_cls_police gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_status -assert
