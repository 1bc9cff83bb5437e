common/bqt_pkg.sv
sched/bqt_sched_pkg.sv
common/bqt_sync.sv
common/bqt_reset_sync.sv
common/bqt_ram_sp.sv
common/bqt_ram_1r1w.sv
adm/bqt_adm_csr.sv
adm/bqt_adm_decide.sv
adm/bqt_adm_ingress.sv
adm/bqt_adm_pools.sv
adm/bqt_adm_tables.sv
adm/bqt_adm_wred.sv
adm/bqt_adm.sv
calloc/bqt_calloc.sv
cbuf/bqt_cbuf.sv
qm/bqt_qm_head.sv
qm/bqt_qm_links.sv
qm/bqt_qm.sv
sched/bqt_sched_pick.sv
sched/bqt_sched_tables.sv
sched/bqt_sched_elig.sv
sched/bqt_sched_port.sv
sched/bqt_sched_owed.sv
sched/bqt_sched_site.sv
sched/bqt_sched_service.sv
sched/bqt_sched_queue.sv
sched/bqt_sched_commit.sv
sched/bqt_sched.sv
shp/bqt_shp_bank.sv
shp/bqt_shp_port.sv
shp/bqt_shp.sv
deq/bqt_deq_queues.sv
deq/bqt_deq_read.sv
deq/bqt_deq_egress.sv
deq/bqt_deq_csr.sv
deq/bqt_deq.sv
regs/bqt_regs_apb.sv
regs/bqt_regs_cross.sv
regs/bqt_regs_bridge.sv
regs/bqt_regs_qcount.sv
regs/bqt_regs_stats.sv
regs/bqt_regs.sv
top/bqt_top.sv
