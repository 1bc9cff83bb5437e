+incdir+.
+incdir+../tests
bqt_tb_pkg.sv
bqt_tb_axis_check.sv
bqt_tb.sv
