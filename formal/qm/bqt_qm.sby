# One service and four cells keep the sweep short, so the bounded tasks reach
# further into traffic. view2 repeats view with two services.

[tasks]
order
view
view2
links
cover

[options]
order: mode bmc
order: depth 23
view: mode bmc
view: depth 21
view2: mode bmc
view2: depth 28
links: mode prove
cover: mode cover
cover: depth 24

[engines]
order: abc bmc3
view: abc bmc3
view2: abc bmc3
links: abc pdr
cover: smtbmc yices

[script]
order: read_slang -D SYNTHESIS -D BQT_QM_FORMAL_SERVICES=1 -D BQT_QM_FORMAL_BANK_CELLS=2 -D BQT_QM_CHECK_ORDER bqt_pkg.sv bqt_ram_1r1w.sv bqt_ram_sp.sv bqt_qm_links.sv bqt_qm_head.sv bqt_qm.sv bqt_qm_formal.sv
view: read_slang -D SYNTHESIS -D BQT_QM_FORMAL_SERVICES=1 -D BQT_QM_FORMAL_BANK_CELLS=2 -D BQT_QM_CHECK_VIEW bqt_pkg.sv bqt_ram_1r1w.sv bqt_ram_sp.sv bqt_qm_links.sv bqt_qm_head.sv bqt_qm.sv bqt_qm_formal.sv
view2: read_slang -D SYNTHESIS -D BQT_QM_FORMAL_SERVICES=2 -D BQT_QM_FORMAL_BANK_CELLS=2 -D BQT_QM_CHECK_VIEW bqt_pkg.sv bqt_ram_1r1w.sv bqt_ram_sp.sv bqt_qm_links.sv bqt_qm_head.sv bqt_qm.sv bqt_qm_formal.sv
links: read_slang -D SYNTHESIS -D BQT_QM_FORMAL_SERVICES=1 -D BQT_QM_FORMAL_BANK_CELLS=2 -D BQT_QM_CHECK_LINKS bqt_pkg.sv bqt_ram_1r1w.sv bqt_ram_sp.sv bqt_qm_links.sv bqt_qm_head.sv bqt_qm.sv bqt_qm_formal.sv
cover: read_slang -D SYNTHESIS -D BQT_QM_FORMAL_SERVICES=1 -D BQT_QM_FORMAL_BANK_CELLS=2 -D BQT_QM_COVER bqt_pkg.sv bqt_ram_1r1w.sv bqt_ram_sp.sv bqt_qm_links.sv bqt_qm_head.sv bqt_qm.sv bqt_qm_formal.sv
prep -top bqt_qm_formal

[files]
../../rtl/common/bqt_pkg.sv
../../rtl/common/bqt_ram_1r1w.sv
../../rtl/common/bqt_ram_sp.sv
../../rtl/qm/bqt_qm_links.sv
../../rtl/qm/bqt_qm_head.sv
../../rtl/qm/bqt_qm.sv
bqt_qm_formal.sv
