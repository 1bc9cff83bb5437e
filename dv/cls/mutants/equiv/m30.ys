# ============================================================================
# m30.ys
# Mutant m30 against the clean service counter block
# ============================================================================

# The default of csr_rsp is overwritten in the same block by done, error and
# rdata, which are every field of the response struct, so no bit of the
# default reaches the output. The counter RAM is turned into ports of the
# module, so its read data is free and the same on both sides. Every signal
# is matched by name and proven. The proof runs at full size (the module's
# default CFG), and the line does not depend on the sizes.

read_verilog -lib dv/macros/fakeram7_*.v dv/macros/fakeregfile_*.v
read_slang -D SYNTHESIS --keep-hierarchy --top bqt_cls_regs_svc gold/common/bqt_pkg.sv gold/cls/bqt_cls_pkg.sv gold/common/bqt_ram_1r1w.sv gold/cls/regs/bqt_cls_regs_svc.sv
blackbox bqt_ram_1r1w*
prep -top bqt_cls_regs_svc
flatten
expose -evert t:bqt_ram_1r1w*
select -assert-none t:bqt_ram_1r1w*
async2sync
rename bqt_cls_regs_svc gold
design -stash gold

read_verilog -lib dv/macros/fakeram7_*.v dv/macros/fakeregfile_*.v
read_slang -D SYNTHESIS --keep-hierarchy --top bqt_cls_regs_svc rtl/common/bqt_pkg.sv rtl/cls/bqt_cls_pkg.sv rtl/common/bqt_ram_1r1w.sv rtl/cls/regs/bqt_cls_regs_svc.sv
blackbox bqt_ram_1r1w*
prep -top bqt_cls_regs_svc
flatten
expose -evert t:bqt_ram_1r1w*
select -assert-none t:bqt_ram_1r1w*
async2sync
rename bqt_cls_regs_svc gate
design -stash gate

# Equivalence of every matched signal
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_status -assert
