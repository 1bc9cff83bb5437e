# ============================================================================
# m37.ys
# Mutant m37 against the clean decision stage
# ============================================================================

# The default of pick_port_enabled is read only for an express frame whose
# queue names no port, and the entry test marks a frame express only if its
# queue number is below CFG.ports. The qid and express flags enter stage 1
# from one entry_qid and move down to stage 6 every cycle without a hold,
# so the port loop always finds the frame's port. The stage registers s1 to
# s6 and pick_port_enabled are left unmatched, and the SAT step looks seven
# cycles back, through the stages to the entry. Every other signal is
# matched by name and proven. The tables and the WRED stage are turned into
# ports of the module, so their outputs are free and the same on both
# sides. The proof runs at 2 ports, 4 sites and 16 services (CFG below),
# because at 16 ports the loop covers every port number and the default is
# never used.

read_slang -D SYNTHESIS --keep-hierarchy -G CFG=320'h00000002000000040000001000000002000000080000000900000001000000020000000100000002 --top bqt_adm_decide gold/common/bqt_pkg.sv gold/common/bqt_ram_sp.sv gold/common/bqt_ram_1r1w.sv gold/adm/bqt_adm_tables.sv gold/adm/bqt_adm_wred.sv gold/adm/bqt_adm_decide.sv
blackbox bqt_adm_tables* bqt_adm_wred*
hierarchy -top bqt_adm_decide
proc
flatten
expose -evert t:bqt_adm_tables* t:bqt_adm_wred*
select -assert-none t:bqt_adm_tables* t:bqt_adm_wred*
opt_clean
async2sync
cd bqt_adm_decide
rename pick_port_enabled gold_pick_port_enabled
rename s1 gold_s1
rename s2 gold_s2
rename s3 gold_s3
rename s4 gold_s4
rename s5 gold_s5
rename s6 gold_s6
cd ..
rename bqt_adm_decide gold
design -stash gold

read_slang -D SYNTHESIS --keep-hierarchy -G CFG=320'h00000002000000040000001000000002000000080000000900000001000000020000000100000002 --top bqt_adm_decide rtl/common/bqt_pkg.sv rtl/common/bqt_ram_sp.sv rtl/common/bqt_ram_1r1w.sv rtl/adm/bqt_adm_tables.sv rtl/adm/bqt_adm_wred.sv rtl/adm/bqt_adm_decide.sv
blackbox bqt_adm_tables* bqt_adm_wred*
hierarchy -top bqt_adm_decide
proc
flatten
expose -evert t:bqt_adm_tables* t:bqt_adm_wred*
select -assert-none t:bqt_adm_tables* t:bqt_adm_wred*
opt_clean
async2sync
rename bqt_adm_decide gate
design -stash gate

# Equivalence of every matched signal
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 7
equiv_status -assert
