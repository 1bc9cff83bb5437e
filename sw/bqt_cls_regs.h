/* ============================================================================
 * bqt_cls_regs.h
 * Classifier register map for software
 * ============================================================================ */

#ifndef BQT_CLS_REGS_H
#define BQT_CLS_REGS_H

#include <stdint.h>

/* ==========================================================================
 * Sizes at full size
 * ========================================================================== */

#define BQT_CLS_NUM_PORTS        16u
#define BQT_CLS_NUM_SERVICES     1024u
#define BQT_CLS_NUM_POLICERS     8192u
#define BQT_CLS_NUM_SETS         1024u
#define BQT_CLS_NUM_WAYS         4u
#define BQT_CLS_NUM_ENTRIES      4096u
#define BQT_CLS_NUM_PROFILES     256u
#define BQT_CLS_NUM_COS_MAPS     16u
#define BQT_CLS_COS_ENTRIES      128u
#define BQT_CLS_MAX_FRAME        9216u

/* Queue IDs sent to the traffic manager */
#define BQT_CLS_QID(service, cls)  (8u * (service) + (cls))
#define BQT_CLS_EXPRESS_QID(p)     (8u * BQT_CLS_NUM_SERVICES + (p))

/* Flow table entry of a set and way */
#define BQT_CLS_ENTRY(set, way)    (BQT_CLS_NUM_WAYS * (set) + (way))

/* Colors */
#define BQT_CLS_COLOR_GREEN      0u
#define BQT_CLS_COLOR_YELLOW     1u
#define BQT_CLS_COLOR_RED        2u

/* Drop reasons, in order of precedence */
#define BQT_CLS_DROP_ERROR       1u
#define BQT_CLS_DROP_LONG        2u
#define BQT_CLS_DROP_KEEP        3u
#define BQT_CLS_DROP_RUNT        4u
#define BQT_CLS_DROP_MISS        5u
#define BQT_CLS_DROP_SERVICE     6u
#define BQT_CLS_DROP_RED         7u

/* Rates are bytes per core cycle x 2^26 at 360 MHz */
#define BQT_CLS_RATE_FRAC_BITS   26u
#define BQT_CLS_RATE_64K         1491u
#define BQT_CLS_RATE_100G        2330168889u

/* ==========================================================================
 * Windows
 * ========================================================================== */

#define BQT_CLS_WIN_GLOBAL       0x00000u
#define BQT_CLS_WIN_LOOKUP       0x10000u
#define BQT_CLS_WIN_POLICE       0x20000u
#define BQT_CLS_WIN_SVC_COUNT    0x30000u

/* ==========================================================================
 * Global window
 * ========================================================================== */

#define BQT_CLS_ID                    (BQT_CLS_WIN_GLOBAL + 0x0000u)
#define BQT_CLS_ID_VALUE              0x42514301u
#define BQT_CLS_ID_BLOCK_SHIFT        8u
#define BQT_CLS_ID_BLOCK_MASK         0xFFFFFF00u
#define BQT_CLS_ID_BLOCK_VALUE        0x00425143u
#define BQT_CLS_ID_MAJOR_SHIFT        4u
#define BQT_CLS_ID_MAJOR_MASK         0x000000F0u
#define BQT_CLS_ID_MINOR_SHIFT        0u
#define BQT_CLS_ID_MINOR_MASK         0x0000000Fu
#define BQT_CLS_ID_BLOCK(id)          (((id) & BQT_CLS_ID_BLOCK_MASK) >> BQT_CLS_ID_BLOCK_SHIFT)

#define BQT_CLS_STATUS                (BQT_CLS_WIN_GLOBAL + 0x0004u)
#define BQT_CLS_STATUS_READY_SHIFT    0u
#define BQT_CLS_STATUS_READY_MASK     0x00000001u

#define BQT_CLS_SCRATCH               (BQT_CLS_WIN_GLOBAL + 0x0008u)

/* 32-bit frame counters of ingress port p, any write clears */
#define BQT_CLS_PORT_COUNT(p, k)      (BQT_CLS_WIN_GLOBAL + 0x0100u + 64u * (p) + 4u * (k))
#define BQT_CLS_PORT_RX_FRAMES(p)     BQT_CLS_PORT_COUNT(p, 0u)
#define BQT_CLS_PORT_KEPT(p)          BQT_CLS_PORT_COUNT(p, 1u)
#define BQT_CLS_PORT_DROP(p, r)       BQT_CLS_PORT_COUNT(p, 1u + (r))

/* ==========================================================================
 * Lookup window
 * ========================================================================== */

#define BQT_CLS_PORT_CTRL(p)                   (BQT_CLS_WIN_LOOKUP + 0x0000u + 4u * (p))
#define BQT_CLS_PORT_CTRL_KEY_MODE_SHIFT       0u
#define BQT_CLS_PORT_CTRL_KEY_MODE_MASK        0x00000003u
#define BQT_CLS_PORT_CTRL_MISS_DROP_SHIFT      2u
#define BQT_CLS_PORT_CTRL_MISS_DROP_MASK       0x00000004u
#define BQT_CLS_PORT_CTRL_PFC_DSCP_SHIFT       3u
#define BQT_CLS_PORT_CTRL_PFC_DSCP_MASK        0x00000008u
#define BQT_CLS_PORT_CTRL_DEFAULT_PRIO_SHIFT   4u
#define BQT_CLS_PORT_CTRL_DEFAULT_PRIO_MASK    0x00000070u
#define BQT_CLS_PORT_CTRL_DEFAULT_SVC_SHIFT    16u
#define BQT_CLS_PORT_CTRL_DEFAULT_SVC_MASK     0x03FF0000u

#define BQT_CLS_KEY_MODE_PORT                  0u
#define BQT_CLS_KEY_MODE_OUTER                 1u
#define BQT_CLS_KEY_MODE_OUTER_INNER           2u

/* Word k holds the priorities of DSCP 8k to 8k + 7 */
#define BQT_CLS_PORT_DSCP(p, k)                (BQT_CLS_WIN_LOOKUP + 0x0400u + 32u * (p) + 4u * (k))
#define BQT_CLS_PORT_DSCP_WORD(dscp)           ((dscp) >> 3)
#define BQT_CLS_PORT_DSCP_SHIFT(dscp)          (4u * ((dscp) & 7u))
#define BQT_CLS_PORT_DSCP_MASK(dscp)           (0x7u << BQT_CLS_PORT_DSCP_SHIFT(dscp))

/* CoS map entry indices */
#define BQT_CLS_COS(m, i)                      (BQT_CLS_WIN_LOOKUP + 0x2000u + 512u * (m) + 4u * (i))
#define BQT_CLS_COS_PCP(pcp, dei)              (2u * (pcp) + (dei))
#define BQT_CLS_COS_DSCP(dscp)                 (16u + (dscp))
#define BQT_CLS_COS_TC(tc)                     (80u + (tc))
#define BQT_CLS_COS_CLASS_SHIFT                0u
#define BQT_CLS_COS_CLASS_MASK                 0x00000007u
#define BQT_CLS_COS_COLOR_SHIFT                3u
#define BQT_CLS_COS_COLOR_MASK                 0x00000018u

#define BQT_CLS_SERVICE(s)                     (BQT_CLS_WIN_LOOKUP + 0x6000u + 4u * (s))
#define BQT_CLS_SERVICE_ENABLE_SHIFT           0u
#define BQT_CLS_SERVICE_ENABLE_MASK            0x00000001u
#define BQT_CLS_SERVICE_TRUST_SHIFT            1u
#define BQT_CLS_SERVICE_TRUST_MASK             0x00000006u
#define BQT_CLS_SERVICE_COS_MAP_SHIFT          3u
#define BQT_CLS_SERVICE_COS_MAP_MASK           0x00000078u
#define BQT_CLS_SERVICE_COLOR_AWARE_SHIFT      7u
#define BQT_CLS_SERVICE_COLOR_AWARE_MASK       0x00000080u
#define BQT_CLS_SERVICE_RED_DROP_SHIFT         8u
#define BQT_CLS_SERVICE_RED_DROP_MASK          0x00000100u
#define BQT_CLS_SERVICE_DEFAULT_CLASS_SHIFT    9u
#define BQT_CLS_SERVICE_DEFAULT_CLASS_MASK     0x00000E00u
#define BQT_CLS_SERVICE_EXPRESS_PORT_SHIFT     12u
#define BQT_CLS_SERVICE_EXPRESS_PORT_MASK      0x0000F000u
#define BQT_CLS_SERVICE_PTP_MASK_SHIFT         16u
#define BQT_CLS_SERVICE_PTP_MASK_MASK          0xFFFF0000u

#define BQT_CLS_TRUST_DEFAULT                  0u
#define BQT_CLS_TRUST_PCP                      1u
#define BQT_CLS_TRUST_DSCP                     2u
#define BQT_CLS_TRUST_MPLS                     3u

/* Write FLOW_SERVICE first: the FLOW_KEY write stores the whole entry */
#define BQT_CLS_FLOW_SERVICE(e)                (BQT_CLS_WIN_LOOKUP + 0x8000u + 8u * (e))
#define BQT_CLS_FLOW_SERVICE_MASK              0x000003FFu
#define BQT_CLS_FLOW_KEY(e)                    (BQT_CLS_WIN_LOOKUP + 0x8004u + 8u * (e))
#define BQT_CLS_FLOW_KEY_KEY_MASK              0x3FFFFFFFu
#define BQT_CLS_FLOW_KEY_VALID_SHIFT           31u
#define BQT_CLS_FLOW_KEY_VALID_MASK            0x80000000u

/* Lookup key: {mode 2, port 4, outer VID 12, inner VID 12} */
#define BQT_CLS_KEY(mode, port, outer, inner)                                  \
  ((((uint32_t)(mode) & 3u) << 28) | (((uint32_t)(port) & 15u) << 24) |       \
   (((uint32_t)(outer) & 0xFFFu) << 12) | ((uint32_t)(inner) & 0xFFFu))

/* ==========================================================================
 * Flow table set of a key
 * ========================================================================== */

/* Set bit i is the parity of the key bits in mask i. The masks are the
 * columns of the CRC-10 of generator 0x233, zero start, key bit 29 first. */
static const uint32_t bqt_cls_set_masks[10] = {
    0x198B821Fu, 0x2A9C8621u, 0x15390C42u, 0x2A721884u, 0x0D6FB317u,
    0x0354E431u, 0x06A9C862u, 0x0D5390C4u, 0x1AA72188u, 0x2CC5C10Fu,
};

/* sets is the table's number of sets, a power of two up to 1,024 */
static inline uint32_t bqt_cls_flow_set(uint32_t key, uint32_t sets)
{
  uint32_t set = 0u;
  unsigned bit;

  for (bit = 0u; bit < 10u; bit++) {
    uint32_t bits = key & bqt_cls_set_masks[bit];
    bits ^= bits >> 16;
    bits ^= bits >> 8;
    bits ^= bits >> 4;
    bits ^= bits >> 2;
    bits ^= bits >> 1;
    set |= (bits & 1u) << bit;
  }
  return set & (sets - 1u);
}

/* ==========================================================================
 * Police window
 * ========================================================================== */

/* PROF_CIR, PROF_PIR and PROF_CBS are staged, the PROF_PBS write commits */
#define BQT_CLS_PROF(n)                   (BQT_CLS_WIN_POLICE + 0x0000u + 16u * (n))
#define BQT_CLS_PROF_CIR(n)               (BQT_CLS_PROF(n) + 0x0u)
#define BQT_CLS_PROF_PIR(n)               (BQT_CLS_PROF(n) + 0x4u)
#define BQT_CLS_PROF_CBS(n)               (BQT_CLS_PROF(n) + 0x8u)
#define BQT_CLS_PROF_PBS(n)               (BQT_CLS_PROF(n) + 0xCu)
#define BQT_CLS_PROF_BURST_MASK           0x001FFFFFu
#define BQT_CLS_PROF_ADJUST_SHIFT         24u
#define BQT_CLS_PROF_ADJUST_MASK          0xFF000000u

/* Buckets of the policer last read, in whole bytes */
#define BQT_CLS_LEVEL_C                   (BQT_CLS_WIN_POLICE + 0x2000u)
#define BQT_CLS_LEVEL_P                   (BQT_CLS_WIN_POLICE + 0x2004u)
#define BQT_CLS_LEVEL_MASK                0x001FFFFFu

/* A write sets the profile and fills both buckets to its bursts */
#define BQT_CLS_SPOLICER(s)               (BQT_CLS_WIN_POLICE + 0x4000u + 4u * (s))
#define BQT_CLS_CPOLICER(q)               (BQT_CLS_WIN_POLICE + 0x8000u + 4u * (q))
#define BQT_CLS_POLICER_PROFILE_MASK      0x000000FFu

/* ==========================================================================
 * Service counters
 * ========================================================================== */

/* A lo read captures the hi word, so read lo first. A write to a lo word
 * clears the counter. */
#define BQT_CLS_SVC_COUNT(s)              (BQT_CLS_WIN_SVC_COUNT + 64u * (s))
#define BQT_CLS_SVC_GREEN_FRAMES(s)       (BQT_CLS_SVC_COUNT(s) + 0x00u)
#define BQT_CLS_SVC_YELLOW_FRAMES(s)      (BQT_CLS_SVC_COUNT(s) + 0x04u)
#define BQT_CLS_SVC_RED_FRAMES(s)         (BQT_CLS_SVC_COUNT(s) + 0x08u)
#define BQT_CLS_SVC_GREEN_BYTES_LO(s)     (BQT_CLS_SVC_COUNT(s) + 0x10u)
#define BQT_CLS_SVC_GREEN_BYTES_HI(s)     (BQT_CLS_SVC_COUNT(s) + 0x14u)
#define BQT_CLS_SVC_YELLOW_BYTES_LO(s)    (BQT_CLS_SVC_COUNT(s) + 0x18u)
#define BQT_CLS_SVC_YELLOW_BYTES_HI(s)    (BQT_CLS_SVC_COUNT(s) + 0x1Cu)
#define BQT_CLS_SVC_RED_BYTES_LO(s)       (BQT_CLS_SVC_COUNT(s) + 0x20u)
#define BQT_CLS_SVC_RED_BYTES_HI(s)       (BQT_CLS_SVC_COUNT(s) + 0x24u)
#define BQT_CLS_SVC_BYTES_HI_MASK         0x0000FFFFu

#endif /* BQT_CLS_REGS_H */
