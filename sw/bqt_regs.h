/* ============================================================================
 * bqt_regs.h
 * Bequia-TM register map for software
 * ============================================================================ */

#ifndef BQT_REGS_H
#define BQT_REGS_H

/* ==========================================================================
 * Sizes
 * ========================================================================== */

#define BQT_NUM_PORTS          16u
#define BQT_NUM_SITES          256u
#define BQT_NUM_SERVICES       1024u
#define BQT_NUM_QUEUES         8192u
#define BQT_NUM_NODES          1296u
#define BQT_NUM_PAIRS          32u
#define BQT_NUM_WRED_PROFILES  16u
#define BQT_NUM_COLORS         3u
#define BQT_NUM_PRIOS          8u

#define BQT_EXPRESS_QID(p)     (8192u + (p))

/* Lossless pair of an ingress port and lossless class */
#define BQT_PAIR(port, cls)    (2u * (port) + (cls))

/* Shaper node index */
#define BQT_NODE_PORT(p)       (p)
#define BQT_NODE_SITE(s)       (BQT_NUM_PORTS + (s))
#define BQT_NODE_SERVICE(v)    (BQT_NUM_PORTS + BQT_NUM_SITES + (v))

/* Colors */
#define BQT_COLOR_GREEN        0u
#define BQT_COLOR_YELLOW       1u
#define BQT_COLOR_RED          2u

/* Drop reasons */
#define BQT_DROP_INVALID_QUEUE 1u
#define BQT_DROP_DISABLED      2u
#define BQT_DROP_SHARED_POOL   3u
#define BQT_DROP_THRESHOLD     4u
#define BQT_DROP_WRED          5u
#define BQT_DROP_HEADROOM      6u
#define BQT_DROP_EXPRESS_FIFO  7u
#define BQT_DROP_EXPRESS_POOL  8u
#define BQT_DROP_EXPRESS_PORT  9u
#define BQT_DROP_EXPRESS_SHARE 10u

/* ==========================================================================
 * Windows
 * ========================================================================== */

#define BQT_WIN_REGS     0x00000u
#define BQT_WIN_ADM      0x10000u
#define BQT_WIN_ADM_QCFG 0x20000u
#define BQT_WIN_SCHED    0x30000u
#define BQT_WIN_SHP      0x40000u
#define BQT_WIN_DEQ      0x50000u
#define BQT_WIN_QSTAT    0x80000u

/* ==========================================================================
 * Block registers and statistics
 * ========================================================================== */

#define BQT_ID                        (BQT_WIN_REGS + 0x0000u)
#define BQT_ID_VALUE                  0x42515415u
#define BQT_ID_BLOCK_SHIFT            8u
#define BQT_ID_BLOCK_MASK             0xFFFFFF00u
#define BQT_ID_BLOCK_VALUE            0x00425154u
#define BQT_ID_MAJOR_SHIFT            4u
#define BQT_ID_MAJOR_MASK             0x000000F0u
#define BQT_ID_MINOR_SHIFT            0u
#define BQT_ID_MINOR_MASK             0x0000000Fu
#define BQT_ID_BLOCK(id)              (((id) & BQT_ID_BLOCK_MASK) >> BQT_ID_BLOCK_SHIFT)
#define BQT_ID_MAJOR(id)              (((id) & BQT_ID_MAJOR_MASK) >> BQT_ID_MAJOR_SHIFT)
#define BQT_ID_MINOR(id)              (((id) & BQT_ID_MINOR_MASK) >> BQT_ID_MINOR_SHIFT)

#define BQT_STATUS                    (BQT_WIN_REGS + 0x0004u)
#define BQT_STATUS_CORE_READY_SHIFT   0u
#define BQT_STATUS_CORE_READY_MASK    0x00000001u

#define BQT_SCRATCH                   (BQT_WIN_REGS + 0x0008u)

#define BQT_FREE_CELLS                (BQT_WIN_REGS + 0x000Cu)
#define BQT_FREE_CELLS_MASK           0x00007FFFu

/* A lo read captures the hi word, and any hi read returns the word captured
 * by the latest lo read, so read lo first. r is the drop reason, 1 to 10. */
#define BQT_DROP_COUNT_LO(r)          (BQT_WIN_REGS + 0x0100u + 8u * (r))
#define BQT_DROP_COUNT_HI(r)          (BQT_DROP_COUNT_LO(r) + 0x4u)

#define BQT_PORT_STAT(p)              (BQT_WIN_REGS + 0x0200u + 32u * (p))
#define BQT_PORT_TX_FRAMES_LO(p)      (BQT_PORT_STAT(p) + 0x00u)
#define BQT_PORT_TX_FRAMES_HI(p)      (BQT_PORT_STAT(p) + 0x04u)
#define BQT_PORT_TX_BYTES_LO(p)       (BQT_PORT_STAT(p) + 0x08u)
#define BQT_PORT_TX_BYTES_HI(p)       (BQT_PORT_STAT(p) + 0x0Cu)
#define BQT_PORT_EXPRESS_FRAMES_LO(p) (BQT_PORT_STAT(p) + 0x10u)
#define BQT_PORT_EXPRESS_FRAMES_HI(p) (BQT_PORT_STAT(p) + 0x14u)

/* Regular queues only, express queues have no entry */
#define BQT_QSTAT(q)                  (BQT_WIN_QSTAT + 32u * (q))
#define BQT_QSTAT_ACCEPTED_LO(q)      (BQT_QSTAT(q) + 0x00u)
#define BQT_QSTAT_ACCEPTED_HI(q)      (BQT_QSTAT(q) + 0x04u)
#define BQT_QSTAT_DROPPED_LO(q)       (BQT_QSTAT(q) + 0x08u)
#define BQT_QSTAT_DROPPED_HI(q)       (BQT_QSTAT(q) + 0x0Cu)
#define BQT_QSTAT_TX_FRAMES_LO(q)     (BQT_QSTAT(q) + 0x10u)
#define BQT_QSTAT_TX_FRAMES_HI(q)     (BQT_QSTAT(q) + 0x14u)
#define BQT_QSTAT_TX_BYTES_LO(q)      (BQT_QSTAT(q) + 0x18u)
#define BQT_QSTAT_TX_BYTES_HI(q)      (BQT_QSTAT(q) + 0x1Cu)

/* ==========================================================================
 * Admission
 * ========================================================================== */

#define BQT_ADM_LOSSLESS                   (BQT_WIN_ADM + 0x0000u)
#define BQT_ADM_LOSSLESS_CLASS0_PRIO_SHIFT 0u
#define BQT_ADM_LOSSLESS_CLASS0_PRIO_MASK  0x00000007u
#define BQT_ADM_LOSSLESS_CLASS0_EN_SHIFT   3u
#define BQT_ADM_LOSSLESS_CLASS0_EN_MASK    0x00000008u
#define BQT_ADM_LOSSLESS_CLASS1_PRIO_SHIFT 4u
#define BQT_ADM_LOSSLESS_CLASS1_PRIO_MASK  0x00000070u
#define BQT_ADM_LOSSLESS_CLASS1_EN_SHIFT   7u
#define BQT_ADM_LOSSLESS_CLASS1_EN_MASK    0x00000080u

#define BQT_ADM_SHARED_LIMIT               (BQT_WIN_ADM + 0x0004u)
#define BQT_ADM_EXPRESS_LIMIT              (BQT_WIN_ADM + 0x0008u)
#define BQT_ADM_EXPRESS_MAX_LEN            (BQT_WIN_ADM + 0x000Cu)
#define BQT_ADM_SHARED_USED                (BQT_WIN_ADM + 0x0010u)
#define BQT_ADM_HEADROOM_USED              (BQT_WIN_ADM + 0x0014u)
#define BQT_ADM_EXPRESS_USED               (BQT_WIN_ADM + 0x0018u)
#define BQT_ADM_LFSR                       (BQT_WIN_ADM + 0x001Cu)
#define BQT_ADM_PORT_MAX_LEN(p)            (BQT_WIN_ADM + 0x0040u + 4u * (p))
#define BQT_ADM_EXPRESS_PORT_USED(p)       (BQT_WIN_ADM + 0x0080u + 4u * (p))

/* Cell counts and limits are 15 bits, lengths in bytes 14 bits */
#define BQT_ADM_CELLS_MASK                 0x00007FFFu
#define BQT_ADM_LEN_MASK                   0x00003FFFu

/* i is the pair index, see BQT_PAIR */
#define BQT_ADM_XOFF_THRESH(i)             (BQT_WIN_ADM + 0x0100u + 16u * (i))
#define BQT_ADM_XON_THRESH(i)              (BQT_ADM_XOFF_THRESH(i) + 0x4u)
#define BQT_ADM_HEADROOM(i)                (BQT_ADM_XOFF_THRESH(i) + 0x8u)
#define BQT_ADM_PAIR_STATUS(i)             (BQT_ADM_XOFF_THRESH(i) + 0xCu)
#define BQT_ADM_PAIR_STATUS_SHARED_SHIFT   0u
#define BQT_ADM_PAIR_STATUS_SHARED_MASK    0x00007FFFu
#define BQT_ADM_PAIR_STATUS_HEADROOM_SHIFT 16u
#define BQT_ADM_PAIR_STATUS_HEADROOM_MASK  0x7FFF0000u
#define BQT_ADM_PAIR_STATUS_XOFF_SHIFT     31u
#define BQT_ADM_PAIR_STATUS_XOFF_MASK      0x80000000u

#define BQT_ADM_XOFF_COUNT(i)              (BQT_WIN_ADM + 0x0300u + 8u * (i))
#define BQT_ADM_HEADROOM_HWM(i)            (BQT_ADM_XOFF_COUNT(i) + 0x4u)

#define BQT_ADM_WRED(prof)                 (BQT_WIN_ADM + 0x0400u + 64u * (prof))
#define BQT_ADM_WRED_MIN(prof, color)      (BQT_ADM_WRED(prof) + 16u * (color) + 0x0u)
#define BQT_ADM_WRED_MAX(prof, color)      (BQT_ADM_WRED(prof) + 16u * (color) + 0x4u)
#define BQT_ADM_WRED_SLOPE(prof, color)    (BQT_ADM_WRED(prof) + 16u * (color) + 0x8u)
#define BQT_ADM_WRED_WEIGHT(prof)          (BQT_ADM_WRED(prof) + 0x30u)
#define BQT_ADM_WRED_WEIGHT_MASK           0x0000000Fu

#define BQT_ADM_QCFG(q)                    (BQT_WIN_ADM_QCFG + 4u * (q))
#define BQT_ADM_QCFG_ENABLE_SHIFT          0u
#define BQT_ADM_QCFG_ENABLE_MASK           0x00000001u
#define BQT_ADM_QCFG_ALPHA_SHIFT           1u
#define BQT_ADM_QCFG_ALPHA_MASK            0x0000001Eu
#define BQT_ADM_QCFG_PROFILE_SHIFT         5u
#define BQT_ADM_QCFG_PROFILE_MASK          0x000001E0u
#define BQT_ADM_QCFG_WRED_EN_SHIFT         9u
#define BQT_ADM_QCFG_WRED_EN_MASK          0x00000200u

/* ==========================================================================
 * Scheduler
 * ========================================================================== */

#define BQT_SCHED_PRIO_MAP                  (BQT_WIN_SCHED + 0x0000u)
#define BQT_SCHED_PRIO_MAP_SHIFT(k)         (3u * (k))
#define BQT_SCHED_PRIO_MAP_MASK(k)          (0x7u << BQT_SCHED_PRIO_MAP_SHIFT(k))

#define BQT_SCHED_VMISS                     (BQT_WIN_SCHED + 0x0004u)

#define BQT_SCHED_PORT_SITES(p)             (BQT_WIN_SCHED + 0x0040u + 4u * (p))
#define BQT_SCHED_PORT_SITES_FIRST_SHIFT    0u
#define BQT_SCHED_PORT_SITES_FIRST_MASK     0x000000FFu
#define BQT_SCHED_PORT_SITES_LAST_SHIFT     8u
#define BQT_SCHED_PORT_SITES_LAST_MASK      0x0000FF00u

#define BQT_SCHED_SITE_SERVICES(s)          (BQT_WIN_SCHED + 0x0400u + 4u * (s))
#define BQT_SCHED_SITE_SERVICES_FIRST_SHIFT 0u
#define BQT_SCHED_SITE_SERVICES_FIRST_MASK  0x000003FFu
#define BQT_SCHED_SITE_SERVICES_LAST_SHIFT  16u
#define BQT_SCHED_SITE_SERVICES_LAST_MASK   0x03FF0000u

#define BQT_SCHED_SITE_QUANTUM(s)           (BQT_WIN_SCHED + 0x0800u + 4u * (s))
#define BQT_SCHED_SERVICE_PARENT(v)         (BQT_WIN_SCHED + 0x1000u + 4u * (v))
#define BQT_SCHED_SERVICE_PARENT_MASK       0x000000FFu
#define BQT_SCHED_SERVICE_QUANTUM(v)        (BQT_WIN_SCHED + 0x2000u + 4u * (v))

/* Only queues with q mod 8 in 2 to 7 hold a quantum */
#define BQT_SCHED_QUEUE_QUANTUM(q)          (BQT_WIN_SCHED + 0x8000u + 4u * (q))
#define BQT_SCHED_QUANTUM_MASK              0x000FFFFFu

/* ==========================================================================
 * Shaper
 * ========================================================================== */

/* n is the node index, see BQT_NODE_PORT, BQT_NODE_SITE, BQT_NODE_SERVICE */
#define BQT_SHP_NODE(n)       (BQT_WIN_SHP + 0x0000u + 16u * (n))
#define BQT_SHP_CIR_RATE(n)   (BQT_SHP_NODE(n) + 0x0u)
#define BQT_SHP_CIR_BURST(n)  (BQT_SHP_NODE(n) + 0x4u)
#define BQT_SHP_PIR_RATE(n)   (BQT_SHP_NODE(n) + 0x8u)
#define BQT_SHP_PIR_BURST(n)  (BQT_SHP_NODE(n) + 0xCu)

#define BQT_SHP_XCAP_RATE(p)  (BQT_WIN_SHP + 0x6000u + 16u * (p))
#define BQT_SHP_XCAP_BURST(p) (BQT_SHP_XCAP_RATE(p) + 0x4u)
#define BQT_SHP_BURST_MASK    0x000FFFFFu

#define BQT_SHP_OVERHEAD(p)   (BQT_WIN_SHP + 0x7000u + 4u * (p))
#define BQT_SHP_OVERHEAD_MASK 0x000000FFu

/* Levels are signed whole bytes, 22 bits extended to 32 */
#define BQT_SHP_CIR_LEVEL(n)  (BQT_WIN_SHP + 0x8000u + 16u * (n))
#define BQT_SHP_PIR_LEVEL(n)  (BQT_SHP_CIR_LEVEL(n) + 0x4u)
#define BQT_SHP_XCAP_LEVEL(p) (BQT_WIN_SHP + 0xE000u + 16u * (p))

/* ==========================================================================
 * Dequeue
 * ========================================================================== */

#define BQT_DEQ_PORT_CTRL(p)           (BQT_WIN_DEQ + 0x0000u + 4u * (p))
#define BQT_DEQ_PORT_CTRL_ENABLE_SHIFT 0u
#define BQT_DEQ_PORT_CTRL_ENABLE_MASK  0x00000001u
#define BQT_DEQ_PORT_CTRL_LIMIT_SHIFT  8u
#define BQT_DEQ_PORT_CTRL_LIMIT_MASK   0x0000FF00u

#define BQT_DEQ_CREDITS(p)             (BQT_WIN_DEQ + 0x0040u + 4u * (p))
#define BQT_DEQ_CREDITS_MASK           0x000000FFu

/* Sticky per port, write 1 to clear */
#define BQT_DEQ_CREDIT_ERR             (BQT_WIN_DEQ + 0x0080u)
#define BQT_DEQ_CREDIT_ERR_MASK        0x0000FFFFu

#endif /* BQT_REGS_H */
