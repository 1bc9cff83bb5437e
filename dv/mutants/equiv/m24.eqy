# ============================================================================
# m24.eqy
# Mutant m24 against the clean queue stage
# ============================================================================

# The wider cast of the lane offset is cut back to the sum's own width, and
# the offset stays below 2**KIDX_W, so the sum is unchanged.

[gold]
read_slang -D SYNTHESIS --top bqt_sched_queue gold/common/bqt_pkg.sv gold/sched/bqt_sched_pkg.sv gold/sched/bqt_sched_queue.sv
prep -top bqt_sched_queue

[gate]
read_slang -D SYNTHESIS --top bqt_sched_queue rtl/common/bqt_pkg.sv rtl/sched/bqt_sched_pkg.sv rtl/sched/bqt_sched_queue.sv
prep -top bqt_sched_queue

[strategy sat]
use sat
depth 5
