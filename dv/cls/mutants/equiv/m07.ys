# ============================================================================
# m07.ys
# Mutant m07 against the clean lookup
# ============================================================================

# At full size the table holds 1,024 services, which is every value of the
# 10-bit service number, so the compare stage always marks a service in range
# and a frame's record never takes the default. The stage registers carry no
# reset, so before the first frame the resolve stage may hold a flag that is
# clear, but its output is then never loaded and the CoS read address is
# passed to the RAM only with a valid stage. The record, the resolve stage's
# work and CoS entry, stage_next and the CoS lookup address are left
# unmatched, and the SAT step looks four cycles back, through the stages to
# the compare. Every other signal is matched by name and proven. The RAM wrappers are turned
# into ports of the module, so their read data is free and the same on both
# sides. At the reduced size a service can be out of range, so the proof runs
# at full size only (the module's default CFG).

read_verilog -lib dv/macros/fakeram7_*.v dv/macros/fakeregfile_*.v
read_slang -D SYNTHESIS --keep-hierarchy --top bqt_cls_lookup gold/common/bqt_pkg.sv gold/cls/bqt_cls_pkg.sv gold/common/bqt_ram_1r1w.sv gold/cls/lookup/bqt_cls_lookup_table.sv gold/cls/lookup/bqt_cls_lookup.sv
blackbox bqt_ram_1r1w*
hierarchy -top bqt_cls_lookup
proc
memory
flatten
expose -evert t:bqt_ram_1r1w*
select -assert-none t:bqt_ram_1r1w*
opt_clean
async2sync
cd bqt_cls_lookup
rename b_resolve.record gold_b_resolve.record
rename b_resolve.work gold_b_resolve.work
rename b_resolve.entry gold_b_resolve.entry
rename stage_next gold_stage_next
rename cos_lookup_addr gold_cos_lookup_addr
rename u_cos.lookup_addr gold_u_cos.lookup_addr
cd ..
rename bqt_cls_lookup gold
design -stash gold

read_verilog -lib dv/macros/fakeram7_*.v dv/macros/fakeregfile_*.v
read_slang -D SYNTHESIS --keep-hierarchy --top bqt_cls_lookup rtl/common/bqt_pkg.sv rtl/cls/bqt_cls_pkg.sv rtl/common/bqt_ram_1r1w.sv rtl/cls/lookup/bqt_cls_lookup_table.sv rtl/cls/lookup/bqt_cls_lookup.sv
blackbox bqt_ram_1r1w*
hierarchy -top bqt_cls_lookup
proc
memory
flatten
expose -evert t:bqt_ram_1r1w*
select -assert-none t:bqt_ram_1r1w*
opt_clean
async2sync
rename bqt_cls_lookup gate
design -stash gate

# Equivalence of every matched signal
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_simple -seq 4
equiv_status -assert
