# ============================================================================
# m32.ys
# Mutant m32 against the clean scheduler tables
# ============================================================================

# Only the CSR targets that wait for a free read port enter CSR_WAIT, and
# each has its own case item, so the default of csr_free is never read by
# csr_issue. The proof needs the register transitions across cycles, which
# eqy's partitions cut at every register, so it runs on the whole module as
# one equivalence problem. Every register is matched by name, and the SAT
# step looks four cycles back, which rules out a waiting access that holds
# any other target. Only csr_free is left unmatched, because it differs in
# cycles when nothing reads it. The RAM wrappers are turned into ports of
# the module, so their read data is free and the same on both sides. The
# proof runs at 2 ports, 4 sites and 16 services (CFG below).

read_slang -D SYNTHESIS --keep-hierarchy -G CFG=320'h00000002000000040000001000000002000000080000000900000001000000020000000100000002 --top bqt_sched_tables gold/common/bqt_pkg.sv gold/common/bqt_ram_1r1w.sv gold/sched/bqt_sched_pkg.sv gold/sched/bqt_sched_tables.sv
blackbox bqt_ram_1r1w*
prep -top bqt_sched_tables
flatten
expose -evert t:bqt_ram_1r1w*
select -assert-none t:bqt_ram_1r1w*
async2sync
cd bqt_sched_tables
rename csr_free gold_csr_free
cd ..
rename bqt_sched_tables gold
design -stash gold

read_slang -D SYNTHESIS --keep-hierarchy -G CFG=320'h00000002000000040000001000000002000000080000000900000001000000020000000100000002 --top bqt_sched_tables rtl/common/bqt_pkg.sv rtl/common/bqt_ram_1r1w.sv rtl/sched/bqt_sched_pkg.sv rtl/sched/bqt_sched_tables.sv
blackbox bqt_ram_1r1w*
prep -top bqt_sched_tables
flatten
expose -evert t:bqt_ram_1r1w*
select -assert-none t:bqt_ram_1r1w*
async2sync
rename bqt_sched_tables gate
design -stash gate

# Equivalence of every matched signal
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 4
equiv_status -assert
