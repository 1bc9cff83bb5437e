rtl/common/bqt_pkg.sv
dv/macros/macro_regfile_model.v
dv/macros/fakeregfile_128x64.v
dv/macros/fakeregfile_64x64.v
dv/macros/fakeregfile_32x46.v
rtl/common/bqt_ram_1r1w.sv
rtl/shp/bqt_shp_bank.sv
rtl/shp/bqt_shp_port.sv
rtl/shp/bqt_shp.sv
dv/unit/shp/tb_shp.sv
