common/bqt_pkg.sv
cls/bqt_cls_pkg.sv
common/bqt_sync.sv
common/bqt_reset_sync.sv
common/bqt_ram_sp.sv
common/bqt_ram_1r1w.sv
regs/bqt_regs_apb.sv
regs/bqt_regs_cross.sv
cls/buf/bqt_cls_buf.sv
cls/parse/bqt_cls_parse.sv
cls/lookup/bqt_cls_lookup_table.sv
cls/lookup/bqt_cls_lookup.sv
cls/police/bqt_cls_police_fifo.sv
cls/police/bqt_cls_police_level.sv
cls/police/bqt_cls_police_csr.sv
cls/police/bqt_cls_police.sv
cls/egress/bqt_cls_egress.sv
cls/regs/bqt_cls_regs_port.sv
cls/regs/bqt_cls_regs_svc.sv
cls/regs/bqt_cls_regs.sv
cls/top/bqt_cls_top.sv
