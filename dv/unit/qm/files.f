rtl/common/bqt_pkg.sv
rtl/common/bqt_ram_1r1w.sv
rtl/common/bqt_ram_sp.sv
rtl/qm/bqt_qm_links.sv
rtl/qm/bqt_qm_head.sv
rtl/qm/bqt_qm.sv
-y dv/macros
+libext+.v
dv/unit/qm/bqt_qm_check.sv
dv/unit/qm/tb.sv
