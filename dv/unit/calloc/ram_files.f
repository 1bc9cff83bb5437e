rtl/common/bqt_ram_sp.sv
rtl/common/bqt_ram_1r1w.sv
-y dv/macros
+libext+.v
dv/unit/calloc/tb_ram.sv
