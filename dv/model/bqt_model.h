// ============================================================================
// bqt_model.h
// Transaction-level reference model, DPI-C entry points
// ============================================================================

#ifndef BQT_MODEL_H
#define BQT_MODEL_H

#include <svdpi.h>

#ifdef __cplusplus
extern "C" {
#endif

// ============================================================================
// Register read outcomes
// ============================================================================

#define BQT_READ_EXACT   0
#define BQT_READ_ANY     1
#define BQT_READ_SLVERR  2
#define BQT_READ_RANGE   3

// Statistics selectors for bqt_model_stat
#define BQT_STAT_Q_ACCEPTED     0
#define BQT_STAT_Q_DROPPED      1
#define BQT_STAT_Q_TX_FRAMES    2
#define BQT_STAT_Q_TX_BYTES     3
#define BQT_STAT_P_TX_FRAMES    4
#define BQT_STAT_P_TX_BYTES     5
#define BQT_STAT_P_EXPRESS      6
#define BQT_STAT_DROP_REASON    7
#define BQT_STAT_DECISIONS      8
#define BQT_STAT_AMBIGUOUS      9
#define BQT_STAT_EXPRESS_WORST  10
#define BQT_STAT_EXPRESS_COUNT  11
#define BQT_STAT_ADMITTED       12
#define BQT_STAT_POOL_USED      13
#define BQT_STAT_PAIR_SHARED    14
#define BQT_STAT_PAIR_HEADROOM  15
#define BQT_STAT_LOSSLESS_DROPS 16
#define BQT_STAT_EXPRESS_SLACK  17
#define BQT_STAT_XOFF_CHECKED   18
#define BQT_STAT_RANGE_READS    19
#define BQT_STAT_XOFF_ASSERTED  20
#define BQT_STAT_RACE_DECISIONS 21
#define BQT_STAT_RACE_SPLIT     22
#define BQT_STAT_RACE_OLD       23
#define BQT_STAT_RACE_NEW       24

// ============================================================================
// Setup and configuration mirror
// ============================================================================

void bqt_model_init(int ports, int sites, int services);
void bqt_model_reset(void);
void bqt_model_apb_reset(void);
int  bqt_model_reg_write(int addr, int data);
int  bqt_model_reg_read(int addr, int *data);
void bqt_model_read_begin(int addr);
int  bqt_model_read_end(int addr, int value, int slverr, int compare);
void bqt_model_write_end(int addr);
void bqt_model_port_rate(int port, int mbps);
void bqt_model_latency_check(int enable);
void bqt_model_mac_held(int port, int held);
void bqt_model_race_begin(int addr, int data, long long cycle);
void bqt_model_race_end(int addr, long long cycle);

// ============================================================================
// Events, one call per observed transfer
// ============================================================================

int  bqt_model_in_beat(long long cycle, const svBitVecVal *data, long long keep,
                       int last, const svBitVecVal *tuser);
int  bqt_model_decision(long long cycle, int qid, int in_port, int accepted,
                        int reason);
int  bqt_model_enq_pool(int queue, int pool);
int  bqt_model_out_beat(long long cycle, int port, const svBitVecVal *data,
                        long long keep, int last, const svBitVecVal *tuser);
int  bqt_model_tick(long long cycle);
int  bqt_model_xoff_sample(long long cycle, const svBitVecVal *xoff);

// ============================================================================
// Queries
// ============================================================================

int         bqt_model_outstanding(void);
int         bqt_model_errors(void);
const char *bqt_model_message(void);
long long   bqt_model_stat(int kind, int index);
int         bqt_model_xoff(int pair);
int         bqt_model_egress_port(int queue);
int         bqt_model_port_frames(int port);

// ============================================================================
// Long-run shares
// ============================================================================

void   bqt_model_fluid_clear(void);
void   bqt_model_fluid_backlog(int queue, double mean_frame);
void   bqt_model_fluid_solve(void);
double bqt_model_fluid_queue(int queue);
double bqt_model_fluid_node(int node);

// ============================================================================
// Service bound
// ============================================================================

long long bqt_model_service_bound(int service, int max_frame);

// ============================================================================
// Express limits written under traffic
// ============================================================================

void      bqt_model_express_race(int open);
long long bqt_model_express_race_decisions(void);

// ============================================================================
// LFSR write against decision steps
// ============================================================================

void      bqt_model_lfsr_race(int open);
long long bqt_model_lfsr_race_checked(void);

// ============================================================================
// Length limit written while frames arrive
// ============================================================================

long long bqt_model_limit_race_frames(int alternative);

// ============================================================================
// Frame check sequence
// ============================================================================

void bqt_crc_begin(void);
void bqt_crc_beat(const svBitVecVal *data, int bytes);
int  bqt_crc_end(void);

#ifdef __cplusplus
}
#endif

#endif
