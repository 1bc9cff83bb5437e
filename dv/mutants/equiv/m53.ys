# ============================================================================
# m53.ys
# Mutant m53 against the clean statistics block
# ============================================================================

# The wider cast of the port express counters is cut back to the width of
# the padded array it is assigned to, so the array is unchanged. The queue
# count blocks are turned into ports of the module, so their outputs are free
# and the same on both sides. Every signal is matched by name and proven. The
# proof runs at full size (the module's default CFG), and the line does not
# depend on the sizes.

read_verilog -lib dv/macros/fakeram7_*.v dv/macros/fakeregfile_*.v
read_slang -D SYNTHESIS --keep-hierarchy --top bqt_regs_stats gold/common/bqt_pkg.sv gold/common/bqt_ram_1r1w.sv gold/regs/bqt_regs_qcount.sv gold/regs/bqt_regs_stats.sv
blackbox bqt_regs_qcount*
hierarchy -top bqt_regs_stats
proc
flatten
expose -evert t:bqt_regs_qcount*
select -assert-none t:bqt_regs_qcount*
opt_clean
async2sync
rename bqt_regs_stats gold
design -stash gold

read_verilog -lib dv/macros/fakeram7_*.v dv/macros/fakeregfile_*.v
read_slang -D SYNTHESIS --keep-hierarchy --top bqt_regs_stats rtl/common/bqt_pkg.sv rtl/common/bqt_ram_1r1w.sv rtl/regs/bqt_regs_qcount.sv rtl/regs/bqt_regs_stats.sv
blackbox bqt_regs_qcount*
hierarchy -top bqt_regs_stats
proc
flatten
expose -evert t:bqt_regs_qcount*
select -assert-none t:bqt_regs_qcount*
opt_clean
async2sync
rename bqt_regs_stats gate
design -stash gate

# Equivalence of every matched signal
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_status -assert
