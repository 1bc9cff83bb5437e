+incdir+.
+incdir+../tests
../../tb/bqt_tb_axis_check.sv
bqt_cls_tb_pkg.sv
bqt_cls_tm_tb.sv
bqt_cls_buf_check.sv
bqt_cls_police_check.sv
bqt_cls_bind.sv
bqt_cls_police_bind.sv
