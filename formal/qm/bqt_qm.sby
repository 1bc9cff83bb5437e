# Every task drives four queues, two pairs that share a head word, and
# packets of four cells (two banks of two), with one service, or two in view2.
#
# order, view and view2 are unbounded proofs by induction of length one. The
# harness's invariants tie the state table, packet links, attributes, head
# copy and pipeline to the reference lists, so the checks hold after any
# traffic the assumptions allow: every interleaving of enqueues and pops on
# the four queues, each list filled up to all four cells, drained and refilled
# without limit. view and view2 also carry the order checks, which the head
# view invariants lean on. links is an unbounded PDR proof. cover shows in 24
# steps that the overlaps the checks care about are reachable.

[tasks]
order
view
view2
links
cover

[options]
order: mode prove
order: depth 1
view: mode prove
view: depth 1
view2: mode prove
view2: depth 1
links: mode prove
cover: mode cover
cover: depth 24

[engines]
order: smtbmc bitwuzla
view: smtbmc bitwuzla
view2: smtbmc bitwuzla
links: abc pdr
cover: smtbmc yices

[script]
order: read_slang -D SYNTHESIS -D BQT_QM_FORMAL_SERVICES=1 -D BQT_QM_FORMAL_BANK_CELLS=2 -D BQT_QM_CHECK_ORDER -D BQT_QM_INDUCT bqt_pkg.sv bqt_ram_1r1w.sv bqt_ram_sp.sv bqt_qm_links.sv bqt_qm_head.sv bqt_qm.sv bqt_qm_formal.sv
view: read_slang -D SYNTHESIS -D BQT_QM_FORMAL_SERVICES=1 -D BQT_QM_FORMAL_BANK_CELLS=2 -D BQT_QM_CHECK_ORDER -D BQT_QM_CHECK_VIEW -D BQT_QM_INDUCT bqt_pkg.sv bqt_ram_1r1w.sv bqt_ram_sp.sv bqt_qm_links.sv bqt_qm_head.sv bqt_qm.sv bqt_qm_formal.sv
view2: read_slang -D SYNTHESIS -D BQT_QM_FORMAL_SERVICES=2 -D BQT_QM_FORMAL_BANK_CELLS=2 -D BQT_QM_CHECK_ORDER -D BQT_QM_CHECK_VIEW -D BQT_QM_INDUCT bqt_pkg.sv bqt_ram_1r1w.sv bqt_ram_sp.sv bqt_qm_links.sv bqt_qm_head.sv bqt_qm.sv bqt_qm_formal.sv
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
