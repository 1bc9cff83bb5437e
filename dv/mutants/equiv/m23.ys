# ============================================================================
# m23.ys
# Mutant m23 against the clean queue and commit stages
# ============================================================================

# A decision that is not alive in the queue stage is not alive in the commit
# stage either. There it takes no skip, charge or commit, so no turn ends and
# the quanta it carries are never added to a deficit, and the service state
# is not written. The mutant changes only those quanta, in u_queue.cfg and
# in the decision registers that carry them (queue_dec, c1_dec, c2_reg and
# its view c2_dec), which are left unmatched. Every other signal is matched
# by name and proven, with the SAT step looking four cycles back through the
# unmatched registers. The other scheduler stages are turned into ports of
# bqt_sched, so their outputs are free and the same on both sides. The proof
# runs at 2 ports, 4 sites and 16 services (CFG below).

read_slang -D SYNTHESIS --keep-hierarchy -G CFG=320'h00000002000000040000001000000002000000080000000900000001000000020000000100000002 --top bqt_sched gold/common/bqt_pkg.sv gold/common/bqt_ram_1r1w.sv gold/sched/bqt_sched_pkg.sv gold/sched/bqt_sched_pick.sv gold/sched/bqt_sched_tables.sv gold/sched/bqt_sched_elig.sv gold/sched/bqt_sched_port.sv gold/sched/bqt_sched_owed.sv gold/sched/bqt_sched_site.sv gold/sched/bqt_sched_service.sv gold/sched/bqt_sched_queue.sv gold/sched/bqt_sched_commit.sv gold/sched/bqt_sched.sv
blackbox bqt_sched_tables* bqt_sched_elig* bqt_sched_port* bqt_sched_site* bqt_sched_service*
hierarchy -top bqt_sched
proc
flatten
expose -evert t:bqt_sched_tables* t:bqt_sched_elig* t:bqt_sched_port* t:bqt_sched_site* t:bqt_sched_service*
select -assert-none t:bqt_sched_tables* t:bqt_sched_elig* t:bqt_sched_port* t:bqt_sched_site* t:bqt_sched_service*
opt_clean
async2sync
cd bqt_sched
rename u_queue.cfg gold_u_queue.cfg
rename u_queue.queue_dec gold_u_queue.queue_dec
rename queue_dec gold_queue_dec
rename u_commit.queue_dec gold_u_commit.queue_dec
rename u_commit.c1_dec gold_u_commit.c1_dec
rename u_commit.c2_reg gold_u_commit.c2_reg
rename u_commit.c2_dec gold_u_commit.c2_dec
cd ..
rename bqt_sched gold
design -stash gold

read_slang -D SYNTHESIS --keep-hierarchy -G CFG=320'h00000002000000040000001000000002000000080000000900000001000000020000000100000002 --top bqt_sched rtl/common/bqt_pkg.sv rtl/common/bqt_ram_1r1w.sv rtl/sched/bqt_sched_pkg.sv rtl/sched/bqt_sched_pick.sv rtl/sched/bqt_sched_tables.sv rtl/sched/bqt_sched_elig.sv rtl/sched/bqt_sched_port.sv rtl/sched/bqt_sched_owed.sv rtl/sched/bqt_sched_site.sv rtl/sched/bqt_sched_service.sv rtl/sched/bqt_sched_queue.sv rtl/sched/bqt_sched_commit.sv rtl/sched/bqt_sched.sv
blackbox bqt_sched_tables* bqt_sched_elig* bqt_sched_port* bqt_sched_site* bqt_sched_service*
hierarchy -top bqt_sched
proc
flatten
expose -evert t:bqt_sched_tables* t:bqt_sched_elig* t:bqt_sched_port* t:bqt_sched_site* t:bqt_sched_service*
select -assert-none t:bqt_sched_tables* t:bqt_sched_elig* t:bqt_sched_port* t:bqt_sched_site* t:bqt_sched_service*
opt_clean
async2sync
rename bqt_sched gate
design -stash gate

# Equivalence of every matched signal
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 4
equiv_status -assert
