# ============================================================================
# m54.ys
# Mutant m54 against the clean eligibility block
# ============================================================================

# The wider cast of the site work bitmap is cut back to the width of the
# padded array it is assigned to, so the array is unchanged. Every signal is
# matched by name and proven. The proof runs at 2 ports, 4 sites and 16
# services (CFG below), and the line does not depend on the sizes.

read_slang -D SYNTHESIS --keep-hierarchy -G CFG=320'h00000002000000040000001000000002000000080000000900000001000000020000000100000002 --top bqt_sched_elig gold/common/bqt_pkg.sv gold/sched/bqt_sched_pkg.sv gold/sched/bqt_sched_elig.sv
hierarchy -top bqt_sched_elig
proc
flatten
opt_clean
async2sync
rename bqt_sched_elig gold
design -stash gold

read_slang -D SYNTHESIS --keep-hierarchy -G CFG=320'h00000002000000040000001000000002000000080000000900000001000000020000000100000002 --top bqt_sched_elig rtl/common/bqt_pkg.sv rtl/sched/bqt_sched_pkg.sv rtl/sched/bqt_sched_elig.sv
hierarchy -top bqt_sched_elig
proc
flatten
opt_clean
async2sync
rename bqt_sched_elig gate
design -stash gate

# Equivalence of every matched signal
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_status -assert
