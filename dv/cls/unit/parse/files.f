rtl/common/bqt_pkg.sv
rtl/cls/bqt_cls_pkg.sv
rtl/cls/parse/bqt_cls_parse.sv
dv/cls/unit/parse/bqt_cls_parse_tb.sv
dv/cls/model/bqt_cls_model.c
