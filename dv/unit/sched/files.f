rtl/common/bqt_pkg.sv
rtl/sched/bqt_sched_pkg.sv
rtl/sched/bqt_sched_port.sv
dv/unit/sched/tb_port.sv
