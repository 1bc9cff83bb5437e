rtl/common/bqt_pkg.sv
rtl/cls/bqt_cls_pkg.sv
rtl/common/bqt_ram_sp.sv
rtl/common/bqt_ram_1r1w.sv
rtl/cls/police/bqt_cls_police_fifo.sv
rtl/cls/police/bqt_cls_police_level.sv
rtl/cls/police/bqt_cls_police_csr.sv
rtl/cls/police/bqt_cls_police.sv
-y dv/macros
+libext+.v
dv/cls/tb/bqt_cls_police_check.sv
dv/cls/tb/bqt_cls_police_bind.sv
dv/cls/unit/police/bqt_cls_police_tb.sv
dv/cls/model/bqt_cls_model.c
