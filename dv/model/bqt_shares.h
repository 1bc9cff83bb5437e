// ============================================================================
// bqt_shares.h
// Fluid shares of the scheduling hierarchy
// ============================================================================

#ifndef BQT_SHARES_H
#define BQT_SHARES_H

#ifdef __cplusplus
extern "C" {
#endif

// ============================================================================
// Levels for bqt_shares_rate
// ============================================================================

#define BQT_SHARES_PORT     0
#define BQT_SHARES_SITE     1
#define BQT_SHARES_SERVICE  2
#define BQT_SHARES_QUEUE    3

// Rates are wire bytes (frame length plus the port's OVERHEAD) per core
// cycle. A negative queue demand marks a backlogged queue.

void   bqt_shares_clear(void);
void   bqt_shares_port(int port, double capacity, int overhead);
void   bqt_shares_site(int site, int port, double cir, double pir, int quantum);
void   bqt_shares_service(int service, int site, double cir, double pir, int quantum);
void   bqt_shares_queue(int queue, int quantum, double length, double demand);
void   bqt_shares_solve(void);
double bqt_shares_rate(int level, int index);

#ifdef __cplusplus
}
#endif

#endif
