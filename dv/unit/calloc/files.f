rtl/common/bqt_pkg.sv
rtl/common/bqt_ram_sp.sv
rtl/common/bqt_ram_1r1w.sv
rtl/calloc/bqt_calloc.sv
rtl/cbuf/bqt_cbuf.sv
-y dv/macros
+libext+.v
dv/unit/calloc/tb.sv
