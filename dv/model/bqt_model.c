// ============================================================================
// bqt_model.c
// Transaction-level reference model of the traffic manager
// ============================================================================

#include "bqt_model.h"

#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

// ============================================================================
// Sizes and codes
// ============================================================================

#define MAX_PORTS        16
#define MAX_SITES        256
#define MAX_SERVICES     1024
#define MAX_QUEUES       (MAX_SERVICES * 8)
#define MAX_NODES        (MAX_PORTS + MAX_SITES + MAX_SERVICES)
#define MAX_PAIRS        (MAX_PORTS * 2)
#define ALL_QUEUES       (MAX_QUEUES + MAX_PORTS)
#define TOTAL_CELLS      16384
#define FRAME_CELLS      144
#define EXPRESS_DEPTH    16
#define WRED_PROFILES    16
#define JUMBO            9216
#define DECISION_WINDOW  8
#define LATENCY_BASE     120
#define MAC_OVERHEAD     20

#define POOL_SHARED      0
#define POOL_HEADROOM    1
#define POOL_EXPRESS     2
#define POOL_NONE        3

#define DROP_NONE          0
#define DROP_INVALID_QUEUE 1
#define DROP_DISABLED      2
#define DROP_SHARED_POOL   3
#define DROP_THRESHOLD     4
#define DROP_WRED          5
#define DROP_HEADROOM      6
#define DROP_EXPRESS_FIFO  7
#define DROP_EXPRESS_POOL  8
#define DROP_EXPRESS_PORT  9
#define DROP_EXPRESS_SHARE 10
#define DROP_REASONS       11

#define EVENT_RELEASE    0
#define EVENT_XFREE      1

#define PAIR_NONE        0
#define PAIR_SHARED      1
#define PAIR_HEADROOM    2

#define LOG_SIZE         (1 << 16)
#define PEND_SIZE        (1 << 12)
#define HINT_SIZE        (1 << 16)
#define MSG_SIZE         256
#define MSG_LEN          400
#define HISTORY          8
#define ERRORS_PER_FRAME 3

#define XOFF_LAG         24
#define XOFF_LATENCY     10
#define XOFF_RING        64
#define XOFF_BITS        (MAX_PORTS * 8)
#define XEVENT_SIZE      (1 << 15)
#define DEFER_SIZE       64
#define RACE_SIZE        16
#define RACE_STORES      5
#define RACE_COMBOS      64

#define DEFER_COUNT      0
#define DEFER_HWM        1
#define DEFER_ARM        2

// ============================================================================
// Types
// ============================================================================

typedef struct frame {
  struct frame *next;
  uint64_t      seq;
  int           qid;
  int           queue;
  int           express;
  int           in_port;
  int           prio;
  int           color;
  uint64_t      ts_lo;
  uint32_t      ts_hi;
  int           limit;
  int           kept;
  int           beats;
  int           cells;
  int           last_bytes;
  int           error;
  uint8_t      *data;
  uint64_t     *beat_cycle;
  int           eop;
  uint64_t      sop_cycle;
  int           decided;
  int           accepted;
  int           reason;
  int           pool;
  int           pair;
  int           charged;
  int           port;
  int           presented;
  int           reported;
  uint64_t      egress_sop;
  int           limit_raced;
  int           limit_alt;
} frame_t;

typedef struct {
  frame_t *head;
  frame_t *tail;
  int      frames;
  int      count;
  int      port;
  int      list_pos;
  int64_t  avg_lo;
  int64_t  avg_hi;
} queue_t;

typedef struct {
  uint64_t cycle;
  int      kind;
  int      pool;
  int      cells;
  int      pair;
  int      pair_kind;
  int      queue;
  int      port;
} event_t;

typedef struct {
  int qid;
  int in_port;
  int accepted;
  int reason;
} stat_event_t;

typedef struct {
  int64_t shared_used;
  int64_t express_used;
  int     express_reserved;
  int64_t port_express;
  int     pair_shared;
  int     pair_headroom;
  int     queue_count;
  int64_t avg;
} occupancy_t;

typedef struct {
  int     reason;
  int     pool;
  int     rank;
  int     path;
  int     updates_avg;
  int64_t avg;
} verdict_t;

// One configuration write in flight: the store holds after, and decisions
// from start - DECISION_WINDOW to end may still have used before
typedef struct {
  uint32_t *store;
  uint32_t  before;
  uint32_t  after;
  uint64_t  start;
  uint64_t  end;
  int       ended;
  int       settled;
} race_t;

typedef struct {
  int      active;
  int      skip;
  int      beat;
  frame_t *frame;
} egress_t;

typedef struct {
  uint64_t sop_cycle;
  uint64_t last_cycle;
  int      length;
} history_t;

typedef struct {
  uint64_t cycle;
  int      pair;
  int      shared;
  int      headroom;
} xevent_t;

typedef struct {
  int shared;
  int headroom;
  int low_headroom;
  int high_headroom;
  int must;
  int last_definite;
  int armed;
  int count_low;
  int count_high;
  int hwm_low;
  int hwm_high;
  int hwm_low_on;
  int old_xoff;
  int old_xon;
} xpair_t;

typedef struct {
  int      value;
  uint64_t since;
  int      reported;
} xbit_t;

typedef struct {
  uint64_t due;
  int      kind;
  int      pair;
  int      value;
  int      low;
} deferred_t;

typedef struct {
  uint32_t scratch;
  uint32_t lossless;
  uint32_t shared_limit;
  uint32_t express_limit;
  uint32_t express_max_len;
  uint32_t lfsr;
  uint32_t port_max_len[MAX_PORTS];
  uint32_t xoff_thresh[MAX_PAIRS];
  uint32_t xon_thresh[MAX_PAIRS];
  uint32_t headroom[MAX_PAIRS];
  uint32_t wred_min[WRED_PROFILES][3];
  uint32_t wred_max[WRED_PROFILES][3];
  uint32_t wred_slope[WRED_PROFILES][3];
  uint32_t wred_weight[WRED_PROFILES];
  uint32_t qcfg[MAX_QUEUES];
  uint32_t prio_map;
  uint32_t port_sites[MAX_PORTS];
  uint32_t site_services[MAX_SITES];
  uint32_t site_quantum[MAX_SITES];
  uint32_t service_parent[MAX_SERVICES];
  uint32_t service_quantum[MAX_SERVICES];
  uint32_t queue_quantum[MAX_QUEUES];
  uint32_t cir_rate[MAX_NODES];
  uint32_t cir_burst[MAX_NODES];
  uint32_t pir_rate[MAX_NODES];
  uint32_t pir_burst[MAX_NODES];
  uint32_t xcap_rate[MAX_PORTS];
  uint32_t xcap_burst[MAX_PORTS];
  uint32_t overhead[MAX_PORTS];
  uint32_t port_ctrl[MAX_PORTS];
} config_t;

// ============================================================================
// State
// ============================================================================

static int      num_ports    = MAX_PORTS;
static int      num_sites    = MAX_SITES;
static int      num_services = MAX_SERVICES;
static int      num_queues   = MAX_QUEUES;

static config_t cfg;
static queue_t  queues[ALL_QUEUES];
static int      port_list[MAX_PORTS][ALL_QUEUES];
static int      port_list_len[MAX_PORTS];
static int      queue_port_cache[MAX_QUEUES];
static int      topology_dirty = 1;

static int64_t  shared_used;
static int64_t  headroom_used;
static int64_t  express_used;
static int      express_reserved[MAX_PORTS];
static int64_t  port_express_used[MAX_PORTS];
static int      pair_shared[MAX_PAIRS];
static int      pair_headroom[MAX_PAIRS];
static int      pair_xoff[MAX_PAIRS];
static int      lossless_drops;
static int      queued_frames;

static event_t  event_log[LOG_SIZE];
static int      log_head;
static int      log_len;

static frame_t *pending[PEND_SIZE];
static int      pend_head;
static int      pend_len;
static stat_event_t stat_fifo[PEND_SIZE];
static int      stat_head;
static int      stat_len;
static int      hint_pool[HINT_SIZE];
static int      pool_expected[HINT_SIZE];
static uint64_t hints_received;
static uint64_t regular_admitted;

static frame_t *ingress_frame;
static uint64_t frame_seq;
static egress_t egress[MAX_PORTS];
static history_t history[MAX_PORTS][HISTORY];
static int      history_pos[MAX_PORTS];
static int      port_mbps[MAX_PORTS];
static int      port_used[MAX_PORTS];
static int      port_held[MAX_PORTS];
static uint64_t port_held_since[MAX_PORTS];
static int      latency_check;
static int64_t  express_worst;
static int64_t  express_slack = INT64_MAX;
static int64_t  express_count;

static uint32_t q_accepted[MAX_QUEUES];
static uint32_t q_dropped[MAX_QUEUES];
static uint32_t q_tx_frames[MAX_QUEUES];
static uint64_t q_tx_bytes[MAX_QUEUES];
static uint32_t p_tx_frames[MAX_PORTS];
static uint64_t p_tx_bytes[MAX_PORTS];
static uint32_t p_express[MAX_PORTS];
static uint32_t drop_count[DROP_REASONS];
static uint32_t captured_high;

static int64_t  decisions;
static int64_t  ambiguous;
static int64_t  admitted_total;
static int      error_count;

static xevent_t   xevents[XEVENT_SIZE];
static int        xevent_len;
static xpair_t    xpairs[MAX_PAIRS];
static xbit_t     xbits[XOFF_BITS];
static uint32_t   xoff_seen[XOFF_RING][XOFF_BITS / 32];
static uint64_t   xoff_seen_cycle[XOFF_RING];
static int        xoff_seen_valid[XOFF_RING];
static int        xoff_started;
static uint64_t   xoff_horizon;
static uint64_t   xoff_blind_from;
static uint64_t   xoff_blind_until;
static int        xoff_window_used;
static int        xoff_before_on[MAX_PAIRS];
static int        xoff_before_off[MAX_PAIRS];
static uint32_t   xoff_before_lossless;
static int64_t    xoff_checked;
static int64_t    xoff_asserted;
static deferred_t deferred[DEFER_SIZE];
static int        deferred_len;
static int        lossless_buffered;
static uint64_t   model_now;

static uint32_t   race_express_limit;
static uint32_t   race_express_max_len;
static uint64_t   race_from;
static uint64_t   race_until;
static int        race_open;
static int64_t    express_race_decisions;

#define LFSR_GUESSES 256

typedef struct {
  int      alive;
  int      same_cycle;
  int64_t  first;
  uint32_t value;
} lfsr_guess_t;

static lfsr_guess_t lfsr_guesses[LFSR_GUESSES];
static int        lfsr_guess_len;
static int        lfsr_race_on;
static int        lfsr_pending;
static uint32_t   lfsr_pending_value;
static uint32_t   lfsr_written;
static int        lfsr_written_valid;
static uint64_t   lfsr_from;
static uint64_t   lfsr_until;
static int64_t    lfsr_decision;
static int64_t    lfsr_checked;

static int        snapshot_addr = -1;
static uint64_t   snapshot_low;
static int64_t    range_reads;

static race_t     races[RACE_SIZE];
static int        race_len;
static int64_t    race_decisions;
static int64_t    race_split;
static int64_t    race_old;
static int64_t    race_new;

static char     messages[MSG_SIZE][MSG_LEN];
static int      msg_head;
static int      msg_len;
static char     msg_out[MSG_LEN];

// ============================================================================
// Messages
// ============================================================================

static void post(char kind, const char *format, va_list args)
{
  char *slot;

  if (msg_len == MSG_SIZE) {
    msg_head = (msg_head + 1) % MSG_SIZE;
    msg_len--;
  }
  slot = messages[(msg_head + msg_len) % MSG_SIZE];
  slot[0] = kind;
  vsnprintf(slot + 1, MSG_LEN - 1, format, args);
  msg_len++;
}

static void fail(const char *format, ...)
{
  va_list args;

  error_count++;
  va_start(args, format);
  post('E', format, args);
  va_end(args);
}

static void note(const char *format, ...)
{
  va_list args;

  va_start(args, format);
  post('I', format, args);
  va_end(args);
}

const char *bqt_model_message(void)
{
  if (msg_len == 0) {
    return "";
  }
  memcpy(msg_out, messages[msg_head], MSG_LEN);
  msg_head = (msg_head + 1) % MSG_SIZE;
  msg_len--;
  return msg_out;
}

int bqt_model_errors(void)
{
  return error_count;
}

// ============================================================================
// Configuration
// ============================================================================

static void config_reset(void)
{
  int i;
  int k;

  memset(&cfg, 0, sizeof(cfg));
  cfg.shared_limit    = 14336;
  cfg.express_limit   = 2048;
  cfg.express_max_len = 2048;
  cfg.lfsr            = 1;
  cfg.prio_map        = 0xFAC688;
  for (i = 0; i < MAX_PORTS; i++) {
    cfg.port_max_len[i] = JUMBO;
    cfg.xcap_rate[i]    = 0xFFFFFFFFu;
    cfg.xcap_burst[i]   = 16383;
    cfg.overhead[i]     = 20;
    cfg.port_ctrl[i]    = 0x2000;
  }
  for (i = 0; i < MAX_PAIRS; i++) {
    cfg.xoff_thresh[i] = 0x7FFF;
  }
  for (i = 0; i < WRED_PROFILES; i++) {
    for (k = 0; k < 3; k++) {
      cfg.wred_min[i][k] = 0x7FFF;
      cfg.wred_max[i][k] = 0x7FFF;
    }
  }
  for (i = 0; i < MAX_QUEUES; i++) {
    cfg.qcfg[i] = 1u | (8u << 1);
    cfg.queue_quantum[i] = ((i % 8) >= 2) ? JUMBO : 0;
  }
  for (i = 0; i < num_ports; i++) {
    int first = i * num_sites / num_ports;
    int last  = (i + 1) * num_sites / num_ports - 1;
    cfg.port_sites[i] = (uint32_t)first | ((uint32_t)last << 8);
  }
  for (i = 0; i < num_sites; i++) {
    int first = i * num_services / num_sites;
    int last  = (i + 1) * num_services / num_sites - 1;
    cfg.site_services[i] = (uint32_t)first | ((uint32_t)last << 16);
    cfg.site_quantum[i]  = JUMBO;
  }
  for (i = 0; i < num_services; i++) {
    cfg.service_parent[i]  = (uint32_t)(i * num_sites / num_services);
    cfg.service_quantum[i] = JUMBO;
  }
  for (i = 0; i < MAX_NODES; i++) {
    cfg.pir_rate[i]  = 0xFFFFFFFFu;
    cfg.pir_burst[i] = 16383;
  }
  topology_dirty = 1;
}

static void topology_update(void)
{
  int service_site[MAX_SERVICES];
  int site_port[MAX_SITES];
  int s;
  int v;
  int p;
  int q;

  for (s = 0; s < num_sites; s++) {
    site_port[s] = -1;
  }
  for (p = num_ports - 1; p >= 0; p--) {
    int first = (int)(cfg.port_sites[p] & 0xFF);
    int last  = (int)((cfg.port_sites[p] >> 8) & 0xFF);
    for (s = first; s <= last && s < num_sites; s++) {
      site_port[s] = p;
    }
  }
  for (v = 0; v < num_services; v++) {
    service_site[v] = -1;
  }
  for (s = num_sites - 1; s >= 0; s--) {
    int first = (int)(cfg.site_services[s] & 0x3FF);
    int last  = (int)((cfg.site_services[s] >> 16) & 0x3FF);
    for (v = first; v <= last && v < num_services; v++) {
      service_site[v] = s;
    }
  }
  for (q = 0; q < num_queues; q++) {
    s = service_site[q / 8];
    queue_port_cache[q] = (s < 0) ? -1 : site_port[s];
  }
  topology_dirty = 0;
}

static int queue_port(int queue)
{
  if (queue >= MAX_QUEUES) {
    return queue - MAX_QUEUES;
  }
  if (topology_dirty) {
    topology_update();
  }
  return queue_port_cache[queue];
}

int bqt_model_egress_port(int queue)
{
  return queue_port(queue);
}

static int lossless_class(int prio)
{
  int c;

  for (c = 0; c < 2; c++) {
    uint32_t field = (cfg.lossless >> (4 * c)) & 0xF;
    if ((field & 0x8) && (int)(field & 0x7) == prio) {
      return c;
    }
  }
  return -1;
}

static int port_limit(int port)
{
  int limit = (int)((cfg.port_ctrl[port] >> 8) & 0xFF);
  return limit;
}

// Reads take credits, so cells read and not yet presented are bounded by the
// credits not held in the MAC FIFO. Two beats are added for the cycle of
// credit return latency and the order of the testbench's monitors, unless
// the MAC FIFO has been full for long enough that no return can be in flight.
#define HELD_SETTLED 4

static int read_ahead(int port)
{
  int limit = port_limit(port);
  int full  = port_held[port] >= limit && model_now - port_held_since[port] >= HELD_SETTLED;
  int slack = full ? 0 : 2;
  int bound = limit - port_held[port] + slack;
  return bound < limit ? bound : limit;
}

void bqt_model_mac_held(int port, int held)
{
  if (port >= 0 && port < MAX_PORTS) {
    if (held != port_held[port]) port_held_since[port] = model_now;
    port_held[port] = held;
  }
}

// ============================================================================
// Register map
// ============================================================================

enum {
  REG_UNMAPPED,
  REG_RW,
  REG_RO,
  REG_RO_ANY,
  REG_IGNORED,
  REG_LFSR,
  REG_W1C,
  REG_XOFF_COUNT,
  REG_HWM
};

typedef struct {
  int       kind;
  uint32_t *store;
  uint32_t  mask;
  uint32_t  value;
  int       high;
  int       stat_kind;
  int       stat_index;
} regdesc_t;

static regdesc_t rw(uint32_t *store, uint32_t mask)
{
  regdesc_t d;

  memset(&d, 0, sizeof(d));
  d.kind  = REG_RW;
  d.store = store;
  d.mask  = mask;
  return d;
}

static regdesc_t kind_only(int kind)
{
  regdesc_t d;

  memset(&d, 0, sizeof(d));
  d.kind = kind;
  return d;
}

static regdesc_t ro(uint32_t value)
{
  regdesc_t d = kind_only(REG_RO);

  d.value = value;
  return d;
}

// Low words capture the upper half of the counter, high words return the capture
static regdesc_t counter(int stat_kind, int stat_index, int high)
{
  regdesc_t d = kind_only(REG_RO);

  d.high       = high ? 2 : 1;
  d.stat_kind  = stat_kind;
  d.stat_index = stat_index;
  return d;
}

static regdesc_t pair_reg(int kind, int pair)
{
  regdesc_t d = kind_only(kind);

  d.stat_index = pair;
  return d;
}

static regdesc_t decode_regs(uint32_t off)
{
  if (off == 0x0000) return ro(0x42515415u);
  if (off == 0x0004) return kind_only(REG_RO_ANY);
  if (off == 0x0008) return rw(&cfg.scratch, 0xFFFFFFFFu);
  if (off == 0x000C) {
    return ro((uint32_t)(TOTAL_CELLS - shared_used - headroom_used - express_used));
  }
  if (off >= 0x0108 && off < 0x0100 + 8u * DROP_REASONS) {
    int r = (int)((off - 0x0100) / 8);
    return counter(BQT_STAT_DROP_REASON, r, (off & 4) != 0);
  }
  if (off >= 0x0200 && off < 0x0200 + 32u * (uint32_t)num_ports) {
    int      p    = (int)((off - 0x0200) / 32);
    uint32_t word = (off - 0x0200) % 32;
    if (word < 0x08) return counter(BQT_STAT_P_TX_FRAMES, p, word & 4);
    if (word < 0x10) return counter(BQT_STAT_P_TX_BYTES, p, word & 4);
    if (word < 0x18) return counter(BQT_STAT_P_EXPRESS, p, word & 4);
  }
  return kind_only(REG_UNMAPPED);
}

static regdesc_t decode_adm(uint32_t off)
{
  if (off == 0x0000) return rw(&cfg.lossless, 0xFF);
  if (off == 0x0004) return rw(&cfg.shared_limit, 0x7FFF);
  if (off == 0x0008) return rw(&cfg.express_limit, 0x7FFF);
  if (off == 0x000C) return rw(&cfg.express_max_len, 0x3FFF);
  if (off == 0x0010) return ro((uint32_t)shared_used);
  if (off == 0x0014) return ro((uint32_t)headroom_used);
  if (off == 0x0018) return ro((uint32_t)express_used);
  if (off == 0x001C) return kind_only(REG_LFSR);
  if (off >= 0x0040 && off < 0x0040 + 4u * (uint32_t)num_ports) {
    return rw(&cfg.port_max_len[(off - 0x0040) / 4], 0x3FFF);
  }
  if (off >= 0x0080 && off < 0x0080 + 4u * (uint32_t)num_ports) {
    return ro((uint32_t)port_express_used[(off - 0x0080) / 4]);
  }
  if (off >= 0x0100 && off < 0x0100 + 32u * (uint32_t)num_ports) {
    int i = (int)((off - 0x0100) / 16);
    switch (off & 0xC) {
      case 0x0: return rw(&cfg.xoff_thresh[i], 0x7FFF);
      case 0x4: return rw(&cfg.xon_thresh[i], 0x7FFF);
      case 0x8: return rw(&cfg.headroom[i], 0x7FFF);
      default:
        return ro((uint32_t)pair_shared[i] | ((uint32_t)pair_headroom[i] << 16) |
                  ((uint32_t)pair_xoff[i] << 31));
    }
  }
  if (off >= 0x0300 && off < 0x0300 + 16u * (uint32_t)num_ports) {
    int i = (int)((off - 0x0300) / 8);
    return pair_reg((off & 4) ? REG_HWM : REG_XOFF_COUNT, i);
  }
  if (off >= 0x0400 && off < 0x0400 + 64u * WRED_PROFILES) {
    int      f    = (int)((off - 0x0400) / 64);
    uint32_t slot = (off - 0x0400) % 64;
    int      k    = (int)(slot / 16);
    if (slot == 0x30) return rw(&cfg.wred_weight[f], 0xF);
    if (k < 3) {
      switch (slot & 0xC) {
        case 0x0: return rw(&cfg.wred_min[f][k], 0x7FFF);
        case 0x4: return rw(&cfg.wred_max[f][k], 0x7FFF);
        case 0x8: return rw(&cfg.wred_slope[f][k], 0xFFFFFFFFu);
        default:  break;
      }
    }
    return kind_only(REG_UNMAPPED);
  }
  return kind_only(REG_UNMAPPED);
}

static regdesc_t decode_sched(uint32_t off)
{
  if (off == 0x0000) return rw(&cfg.prio_map, 0xFFFFFF);
  if (off == 0x0004) return kind_only(REG_RO_ANY);
  if (off >= 0x0040 && off < 0x0040 + 4u * (uint32_t)num_ports) {
    return rw(&cfg.port_sites[(off - 0x0040) / 4], 0xFFFF);
  }
  if (off >= 0x0400 && off < 0x0400 + 4u * (uint32_t)num_sites) {
    return rw(&cfg.site_services[(off - 0x0400) / 4], 0x03FF03FF);
  }
  if (off >= 0x0800 && off < 0x0800 + 4u * (uint32_t)num_sites) {
    return rw(&cfg.site_quantum[(off - 0x0800) / 4], 0xFFFFF);
  }
  if (off >= 0x1000 && off < 0x1000 + 4u * (uint32_t)num_services) {
    return rw(&cfg.service_parent[(off - 0x1000) / 4], 0xFF);
  }
  if (off >= 0x2000 && off < 0x2000 + 4u * (uint32_t)num_services) {
    return rw(&cfg.service_quantum[(off - 0x2000) / 4], 0xFFFFF);
  }
  if (off >= 0x8000 && off < 0x8000 + 4u * (uint32_t)num_queues) {
    int q = (int)((off - 0x8000) / 4);
    if ((q % 8) < 2) return kind_only(REG_IGNORED);
    return rw(&cfg.queue_quantum[q], 0xFFFFF);
  }
  return kind_only(REG_UNMAPPED);
}

static regdesc_t decode_shp(uint32_t off)
{
  uint32_t nodes = (uint32_t)(num_ports + num_sites + num_services);

  if (off < 16u * nodes) {
    int n = (int)(off / 16);
    switch (off & 0xC) {
      case 0x0: return rw(&cfg.cir_rate[n], 0xFFFFFFFFu);
      case 0x4: return rw(&cfg.cir_burst[n], 0xFFFFF);
      case 0x8: return rw(&cfg.pir_rate[n], 0xFFFFFFFFu);
      default:  return rw(&cfg.pir_burst[n], 0xFFFFF);
    }
  }
  if (off >= 0x6000 && off < 0x6000 + 16u * (uint32_t)num_ports) {
    int p = (int)((off - 0x6000) / 16);
    if ((off & 0xC) == 0x0) return rw(&cfg.xcap_rate[p], 0xFFFFFFFFu);
    if ((off & 0xC) == 0x4) return rw(&cfg.xcap_burst[p], 0xFFFFF);
    return kind_only(REG_UNMAPPED);
  }
  if (off >= 0x7000 && off < 0x7000 + 4u * (uint32_t)num_ports) {
    return rw(&cfg.overhead[(off - 0x7000) / 4], 0xFF);
  }
  if (off >= 0x8000 && off < 0x8000 + 16u * nodes) {
    if ((off & 0xC) < 0x8) return kind_only(REG_RO_ANY);
    return kind_only(REG_UNMAPPED);
  }
  if (off >= 0xE000 && off < 0xE000 + 16u * (uint32_t)num_ports) {
    if ((off & 0xC) == 0x0) return kind_only(REG_RO_ANY);
    return kind_only(REG_UNMAPPED);
  }
  return kind_only(REG_UNMAPPED);
}

static regdesc_t decode_deq(uint32_t off)
{
  if (off < 4u * (uint32_t)num_ports) return rw(&cfg.port_ctrl[off / 4], 0xFF01);
  if (off >= 0x0040 && off < 0x0040 + 4u * (uint32_t)num_ports) return kind_only(REG_RO_ANY);
  if (off == 0x0080) return kind_only(REG_W1C);
  return kind_only(REG_UNMAPPED);
}

static regdesc_t decode(uint32_t addr)
{
  uint32_t window = (addr >> 16) & 0xF;
  uint32_t off    = addr & 0xFFFF;

  if (addr & 3) {
    return kind_only(REG_UNMAPPED);
  }
  if (((addr >> 18) & 3) == 2) {
    uint32_t q    = (addr & 0x3FFFF) / 32;
    uint32_t word = addr % 32;
    if (q >= (uint32_t)num_queues) return kind_only(REG_UNMAPPED);
    if (word < 0x08) return counter(BQT_STAT_Q_ACCEPTED, (int)q, word & 4);
    if (word < 0x10) return counter(BQT_STAT_Q_DROPPED, (int)q, word & 4);
    if (word < 0x18) return counter(BQT_STAT_Q_TX_FRAMES, (int)q, word & 4);
    return counter(BQT_STAT_Q_TX_BYTES, (int)q, word & 4);
  }
  switch (window) {
    case 0x0: return decode_regs(off);
    case 0x1: return decode_adm(off);
    case 0x2:
      if (off < 4u * (uint32_t)num_queues) return rw(&cfg.qcfg[off / 4], 0x3FF);
      return kind_only(REG_UNMAPPED);
    case 0x3: return decode_sched(off);
    case 0x4: return decode_shp(off);
    case 0x5: return decode_deq(off);
    default:  return kind_only(REG_UNMAPPED);
  }
}

static uint64_t stat_value(int kind, int index);
static uint64_t stat_possible(int kind, int index);
static void     xoff_config_write(uint32_t addr);
static void     xoff_config_end(uint32_t addr);
static void     defer(int kind, int pair, int value, int low);
static void     race_forget(uint32_t *store);
static void     lfsr_race_read(uint32_t seen, int compare);

// Counter widths, so that a read can be matched modulo the width
static uint64_t stat_mask(int kind)
{
  switch (kind) {
    case BQT_STAT_Q_ACCEPTED:
    case BQT_STAT_Q_DROPPED:
    case BQT_STAT_Q_TX_FRAMES:
      return 0xFFFFFFFFull;
    case BQT_STAT_Q_TX_BYTES:
    case BQT_STAT_P_TX_BYTES:
      return 0xFFFFFFFFFFFFull;
    default:
      return ~0ull;
  }
}

int bqt_model_reg_write(int addr, int data)
{
  regdesc_t d      = decode((uint32_t)addr);
  uint32_t  value  = (uint32_t)data;
  uint32_t  window = ((uint32_t)addr >> 16) & 0xF;

  switch (d.kind) {
    case REG_RW:
      if (window == 0x1) {
        xoff_config_write((uint32_t)addr);
      }
      race_forget(d.store);
      *d.store = value & d.mask;
      if (window == 0x3) {
        topology_dirty = 1;
      }
      if (window == 0x5 && (value & 1)) {
        port_used[((uint32_t)addr & 0xFFFF) / 4] = 1;
      }
      return 0;
    case REG_LFSR:
      cfg.lfsr = value ? value : 1;
      if (lfsr_race_on && lfsr_until == UINT64_MAX) {
        lfsr_written       = cfg.lfsr;
        lfsr_written_valid = 1;
      }
      return 0;
    case REG_HWM:
      xpairs[d.stat_index].hwm_high   = xpairs[d.stat_index].high_headroom;
      xpairs[d.stat_index].hwm_low    = 0;
      xpairs[d.stat_index].hwm_low_on = 0;
      return 0;
    case REG_IGNORED:
    case REG_W1C:
      return 0;
    default:
      return 1;
  }
}

// The clear takes effect somewhere inside the access, so the lower bound of
// the high-water mark only starts collecting once the access has ended
void bqt_model_write_end(int addr)
{
  regdesc_t d = decode((uint32_t)addr);

  xoff_config_end((uint32_t)addr);
  if (d.kind == REG_HWM) {
    defer(DEFER_ARM, d.stat_index, 0, 0);
  }
}

int bqt_model_reg_read(int addr, int *data)
{
  regdesc_t d = decode((uint32_t)addr);

  *data = 0;
  switch (d.kind) {
    case REG_RW:
      *data = (int)*d.store;
      return BQT_READ_EXACT;
    case REG_LFSR:
      *data = (int)cfg.lfsr;
      return BQT_READ_EXACT;
    case REG_IGNORED:
      return BQT_READ_EXACT;
    case REG_RO:
      if (d.high == 1) {
        uint64_t value = stat_value(d.stat_kind, d.stat_index);
        captured_high = (uint32_t)(value >> 32);
        *data = (int)(uint32_t)value;
      } else if (d.high == 2) {
        *data = (int)captured_high;
      } else {
        *data = (int)d.value;
      }
      return BQT_READ_EXACT;
    case REG_XOFF_COUNT:
    case REG_HWM:
      return BQT_READ_RANGE;
    case REG_UNMAPPED:
      return BQT_READ_SLVERR;
    default:
      return BQT_READ_ANY;
  }
}

// Lower bounds are taken when the access starts
void bqt_model_read_begin(int addr)
{
  regdesc_t d = decode((uint32_t)addr);

  snapshot_addr = addr;
  snapshot_low  = 0;
  if (d.kind == REG_RO && d.high == 1) {
    snapshot_low = stat_value(d.stat_kind, d.stat_index);
  } else if (d.kind == REG_XOFF_COUNT) {
    snapshot_low = (uint64_t)xpairs[d.stat_index].count_low;
  } else if (d.kind == REG_HWM) {
    snapshot_low = xpairs[d.stat_index].hwm_low_on ? (uint64_t)xpairs[d.stat_index].hwm_low : 0;
  }
}

// Checks a completed read. Counters accept any value they held during the
// access, and the XOFF registers are checked once the model has caught up
int bqt_model_read_end(int addr, int value, int slverr, int compare)
{
  int      before = error_count;
  uint32_t seen   = (uint32_t)value;
  int      kind;
  int      predicted;
  regdesc_t d     = decode((uint32_t)addr);
  uint64_t low    = snapshot_addr == addr ? snapshot_low : 0;

  snapshot_addr = -1;
  if (d.kind == REG_UNMAPPED) {
    if (!slverr) fail("APB read of %05x: expected pslverr", addr);
    return error_count - before;
  }
  if (slverr) {
    fail("APB read of %05x: unexpected pslverr", addr);
    return error_count - before;
  }

  if (d.kind == REG_RO && d.high == 1) {
    uint64_t mask  = stat_mask(d.stat_kind);
    uint64_t high  = stat_value(d.stat_kind, d.stat_index) + stat_possible(d.stat_kind, d.stat_index);
    uint64_t found;
    int      ok;
    if (low > high) low = high;
    range_reads++;
    found = low + (uint32_t)(seen - (uint32_t)low);
    ok    = found <= high;
    if (!ok) found = high;
    captured_high = (uint32_t)((found & mask) >> 32);
    if (!ok && compare) {
      fail("APB read of %05x: %08x, expected %llu to %llu", addr, seen, (unsigned long long)low,
           (unsigned long long)high);
    }
    return error_count - before;
  }

  if (d.kind == REG_XOFF_COUNT || d.kind == REG_HWM) {
    if (compare) {
      defer(d.kind == REG_XOFF_COUNT ? DEFER_COUNT : DEFER_HWM, d.stat_index, value, (int)low);
    }
    return error_count - before;
  }

  if (d.kind == REG_LFSR && lfsr_race_on) {
    lfsr_race_read(seen, compare);
    return error_count - before;
  }

  kind = bqt_model_reg_read(addr, &predicted);
  if (compare && kind == BQT_READ_EXACT && seen != (uint32_t)predicted) {
    fail("APB read of %05x: %08x, expected %08x", addr, seen, (uint32_t)predicted);
  }
  return error_count - before;
}

void bqt_model_port_rate(int port, int mbps)
{
  if (port >= 0 && port < MAX_PORTS) {
    port_mbps[port] = mbps;
  }
}

void bqt_model_latency_check(int enable)
{
  latency_check = enable;
}

// ============================================================================
// XOFF tracking
// ============================================================================

// Pair counts are rebuilt per beat on a timeline that trails the current
// cycle by XOFF_LAG, long enough for every decision to be reported. A release
// is placed at the first presentation of the frame's last beat, its latest
// possible time. Frames whose last cell may already have been read give the
// lower bound of each count, and frames not yet decided the upper bound.

static void xevent_push(uint64_t cycle, int pair, int shared, int headroom)
{
  xevent_t *e;

  if (xevent_len == XEVENT_SIZE) {
    fail("XOFF timeline full");
    return;
  }
  e = &xevents[xevent_len++];
  e->cycle    = cycle;
  e->pair     = pair;
  e->shared   = shared;
  e->headroom = headroom;
}

static void xoff_charge(const frame_t *f, int beat)
{
  if (f->pair < 0 || beat >= f->kept) return;
  if (f->pool == POOL_HEADROOM) {
    xevent_push(f->beat_cycle[beat], f->pair, 0, 1);
  } else {
    xevent_push(f->beat_cycle[beat], f->pair, 1, 0);
  }
}

static void xoff_release(const frame_t *f, uint64_t cycle)
{
  if (f->pair < 0) return;
  if (f->pool == POOL_HEADROOM) {
    xevent_push(cycle, f->pair, 0, -f->cells);
  } else {
    xevent_push(cycle, f->pair, -f->cells, 0);
  }
}

static void defer(int kind, int pair, int value, int low)
{
  deferred_t *d;

  if (deferred_len == DEFER_SIZE) {
    fail("too many deferred register checks");
    return;
  }
  d = &deferred[deferred_len++];
  d->due   = model_now;
  d->kind  = kind;
  d->pair  = pair;
  d->value = value;
  d->low   = low;
}

// Threshold and class writes take effect in one core cycle of the access.
// The pair states before the write use the values it replaced, those inside
// it are unknown, and every value written during one window stays possible.
static void xoff_config_write(uint32_t addr)
{
  uint32_t off = addr & 0xFFFF;
  int      i;

  if (off != 0 && !(off >= 0x0100 && off < 0x0300 && (off & 0xC) != 0xC)) return;
  if (!xoff_window_used || xoff_blind_until < xoff_horizon) {
    for (i = 0; i < MAX_PAIRS; i++) {
      xoff_before_on[i]  = (int)cfg.xoff_thresh[i];
      xoff_before_off[i] = (int)cfg.xon_thresh[i];
      xpairs[i].old_xoff = (int)cfg.xoff_thresh[i];
      xpairs[i].old_xon  = (int)cfg.xon_thresh[i];
    }
    xoff_before_lossless = cfg.lossless;
    xoff_blind_from      = model_now;
    xoff_window_used     = 1;
  }
  for (i = 0; i < MAX_PAIRS; i++) {
    if ((int)cfg.xoff_thresh[i] < xpairs[i].old_xoff) xpairs[i].old_xoff = (int)cfg.xoff_thresh[i];
    if ((int)cfg.xon_thresh[i] > xpairs[i].old_xon) xpairs[i].old_xon = (int)cfg.xon_thresh[i];
  }
  xoff_blind_until = UINT64_MAX;
}

// The access has completed, so the core holds the new value. One cycle is
// added because the model's clock may trail the APB monitor by one.
static void xoff_config_end(uint32_t addr)
{
  uint32_t off = addr & 0xFFFF;

  if (((addr >> 16) & 0xF) != 0x1) return;
  if (off != 0 && !(off >= 0x0100 && off < 0x0300 && (off & 0xC) != 0xC)) return;
  if (xoff_window_used && xoff_blind_until == UINT64_MAX) xoff_blind_until = model_now + 1;
}

static int xoff_blind(uint64_t c)
{
  return xoff_window_used && c >= xoff_blind_from && c <= xoff_blind_until;
}

static int xoff_before(uint64_t c)
{
  return xoff_window_used && c < xoff_blind_from;
}

static int xoff_bit_at(uint64_t cycle, int pair)
{
  uint32_t classes = xoff_before(cycle) ? xoff_before_lossless : cfg.lossless;

  return (pair / 2) * 8 + (int)((classes >> (4 * (pair % 2))) & 7);
}

static void xoff_step(uint64_t c)
{
  int possible[MAX_PAIRS];
  int early_shared[MAX_PAIRS];
  int early_headroom[MAX_PAIRS];
  int wanted[XOFF_BITS];
  int blind = xoff_blind(c);
  int i;
  int j;
  int p;

  memset(possible, 0, sizeof(possible));
  memset(early_shared, 0, sizeof(early_shared));
  memset(early_headroom, 0, sizeof(early_headroom));

  // Events up to the horizon, and releases after it that may have come earlier
  j = 0;
  for (i = 0; i < xevent_len; i++) {
    xevent_t *e = &xevents[i];
    if (e->cycle <= c) {
      xpairs[e->pair].shared   += e->shared;
      xpairs[e->pair].headroom += e->headroom;
    } else {
      if (e->shared < 0) early_shared[e->pair] -= e->shared;
      if (e->headroom < 0) early_headroom[e->pair] -= e->headroom;
      xevents[j++] = *e;
    }
  }
  xevent_len = j;

  // Undecided frames may be charged to either pool
  for (i = 0; i < pend_len; i++) {
    frame_t *g = pending[(pend_head + i) % PEND_SIZE];
    int      k;
    if (g->decided || g->express || g->qid >= MAX_QUEUES) continue;
    k = lossless_class(g->prio);
    if (k < 0) continue;
    possible[2 * g->in_port + k] += g->beats < g->kept ? g->beats : g->kept;
  }

  // Frames whose last cell may have been read already
  if (lossless_buffered > 0) {
    for (p = 0; p < num_ports; p++) {
      int limit = port_limit(p) + 2;
      if (!port_used[p]) continue;
      for (i = 0; i < port_list_len[p]; i++) {
        int      ahead = 0;
        frame_t *g;
        for (g = queues[port_list[p][i]].head; g; g = g->next) {
          ahead += g->cells - g->presented;
          if (ahead > limit || !g->eop) break;
          if (g->pair < 0 || !g->charged || g->beat_cycle[g->cells - 1] > c) continue;
          if (g->pool == POOL_HEADROOM) {
            early_headroom[g->pair] += g->cells;
          } else {
            early_shared[g->pair] += g->cells;
          }
        }
      }
    }
  }

  // Pair states, assertion counts and high-water marks
  for (i = 0; i < 2 * num_ports; i++) {
    xpair_t *x          = &xpairs[i];
    int      on         = xoff_before(c) ? xoff_before_on[i] : (int)cfg.xoff_thresh[i];
    int      off        = xoff_before(c) ? xoff_before_off[i] : (int)cfg.xon_thresh[i];
    int      high_sh    = x->shared + possible[i];
    int      high_hr    = x->headroom + possible[i];
    int      low_sh     = x->shared - early_shared[i];
    int      low_hr     = x->headroom - early_headroom[i];
    int      may_on;
    int      may_off;
    int      must_on;
    int      must_off;

    if (low_sh < 0) low_sh = 0;
    if (low_hr < 0) low_hr = 0;
    x->low_headroom  = low_hr;
    x->high_headroom = high_hr;

    may_on   = high_sh >= on || high_hr > 0;
    may_off  = low_sh <= off && low_hr == 0;
    must_on  = (low_sh >= on && on > 0) || low_hr > 0;
    must_off = high_sh <= off && high_sh < on && high_hr == 0;
    if (blind) {
      may_on   = may_on || high_sh >= x->old_xoff;
      may_off  = may_off || (low_sh <= x->old_xon && low_hr == 0);
      must_on  = 0;
      must_off = 0;
    }

    if (must_on) {
      x->must = 1;
    } else if (must_off) {
      x->must = 0;
    } else if ((x->must == 1 && may_off) || (x->must == 0 && may_on)) {
      x->must = -1;
    }

    if (x->must == 1 && x->last_definite == 0) x->count_low++;
    if (x->must >= 0) x->last_definite = x->must;
    if (x->armed && may_on) {
      x->count_high++;
      x->armed = 0;
    } else if (!x->armed && may_off) {
      x->armed = 1;
    }

    if (high_hr > x->hwm_high) x->hwm_high = high_hr;
    if (x->hwm_low_on && low_hr > x->hwm_low) x->hwm_low = low_hr;
  }

  // Output bits, either pair of a shared priority asserting it
  for (i = 0; i < XOFF_BITS; i++) wanted[i] = 0;
  for (i = 0; i < 2 * num_ports; i++) {
    int b = xoff_bit_at(c, i);
    if (xpairs[i].must == 1) {
      wanted[b] = 1;
    } else if (xpairs[i].must < 0 && wanted[b] != 1) {
      wanted[b] = -1;
    }
  }
  for (i = 0; i < XOFF_BITS; i++) {
    xbit_t *x    = &xbits[i];
    int     slot = (int)(c % XOFF_RING);
    int     seen;
    if (blind) wanted[i] = -1;
    if (wanted[i] != x->value) {
      x->value    = wanted[i];
      x->since    = c;
      x->reported = 0;
    }
    if (x->value < 0 || c < x->since + XOFF_LATENCY) continue;
    if (!xoff_seen_valid[slot] || xoff_seen_cycle[slot] != c) continue;
    seen = (int)((xoff_seen[slot][i / 32] >> (i % 32)) & 1);
    xoff_checked++;
    xoff_asserted += x->value;
    if (seen != x->value && !x->reported) {
      x->reported = 1;
      fail("pfc_xoff of port %d priority %d is %d at cycle %llu, expected %d since cycle %llu",
           i / 8, i % 8, seen, (unsigned long long)c, x->value, (unsigned long long)x->since);
    }
  }

  // Register reads and clears that waited for the horizon
  j = 0;
  for (i = 0; i < deferred_len; i++) {
    deferred_t *d = &deferred[i];
    xpair_t    *x = &xpairs[d->pair];
    if (d->due > c) {
      deferred[j++] = *d;
      continue;
    }
    if (d->kind == DEFER_ARM) {
      x->hwm_low_on = 1;
      x->hwm_low    = x->low_headroom;
    } else if (d->kind == DEFER_COUNT) {
      if (d->value < d->low || d->value > x->count_high) {
        fail("XOFF_COUNT[%d] reads %d, expected %d to %d", d->pair, d->value, d->low, x->count_high);
      }
    } else {
      if (d->value < d->low || d->value > x->hwm_high) {
        fail("HEADROOM_HWM[%d] reads %d, expected %d to %d", d->pair, d->value, d->low, x->hwm_high);
      }
    }
  }
  deferred_len = j;
}

static void xoff_advance(uint64_t now)
{
  model_now = now;
  if (!xoff_started) {
    int i;
    xoff_started = 1;
    xoff_horizon = now - 1;
    for (i = 0; i < XOFF_BITS; i++) xbits[i].since = now;
  }
  while (xoff_horizon + XOFF_LAG < now) {
    xoff_horizon++;
    xoff_step(xoff_horizon);
  }
}

static void xoff_clear(void)
{
  int i;

  memset(xpairs, 0, sizeof(xpairs));
  memset(xbits, 0, sizeof(xbits));
  memset(xoff_seen_valid, 0, sizeof(xoff_seen_valid));
  for (i = 0; i < MAX_PAIRS; i++) {
    xpairs[i].armed    = 1;
    xpairs[i].old_xoff = 0x7FFF;
  }
  xevent_len        = 0;
  deferred_len      = 0;
  xoff_started      = 0;
  xoff_blind_until  = 0;
  xoff_blind_from   = 0;
  xoff_window_used  = 0;
  lossless_buffered = 0;
}

int bqt_model_xoff_sample(long long cycle, const svBitVecVal *xoff)
{
  int slot = (int)((uint64_t)cycle % XOFF_RING);
  int i;

  for (i = 0; i < XOFF_BITS / 32; i++) xoff_seen[slot][i] = xoff[i];
  xoff_seen_cycle[slot] = (uint64_t)cycle;
  xoff_seen_valid[slot] = 1;
  return 0;
}

// ============================================================================
// Queues and accounting
// ============================================================================

static void list_add(int queue)
{
  queue_t *q = &queues[queue];
  int      p = q->port;

  if (p < 0 || q->list_pos >= 0) {
    return;
  }
  q->list_pos = port_list_len[p];
  port_list[p][port_list_len[p]++] = queue;
}

static void list_remove(int queue)
{
  queue_t *q = &queues[queue];
  int      p = q->port;
  int      moved;

  if (p < 0 || q->list_pos < 0) {
    return;
  }
  moved = port_list[p][--port_list_len[p]];
  port_list[p][q->list_pos] = moved;
  queues[moved].list_pos = q->list_pos;
  q->list_pos = -1;
}

static void queue_push(frame_t *f)
{
  queue_t *q = &queues[f->queue];

  if (q->frames == 0) {
    q->port = queue_port(f->queue);
    list_add(f->queue);
  }
  f->port = q->port;
  f->next = NULL;
  if (q->tail) {
    q->tail->next = f;
  } else {
    q->head = f;
  }
  q->tail = f;
  q->frames++;
  queued_frames++;
  if (f->pair >= 0) lossless_buffered++;
}

static void queue_unlink(frame_t *f)
{
  queue_t *q = &queues[f->queue];
  frame_t *prev = NULL;
  frame_t *cur  = q->head;

  while (cur && cur != f) {
    prev = cur;
    cur  = cur->next;
  }
  if (!cur) {
    return;
  }
  if (prev) {
    prev->next = f->next;
  } else {
    q->head = f->next;
  }
  if (q->tail == f) {
    q->tail = prev;
  }
  q->frames--;
  queued_frames--;
  if (f->pair >= 0) lossless_buffered--;
  if (q->frames == 0) {
    list_remove(f->queue);
  }
}

static void update_xoff(int pair)
{
  if (pair < 0) {
    return;
  }
  if (pair_shared[pair] >= (int)cfg.xoff_thresh[pair] || pair_headroom[pair] > 0) {
    pair_xoff[pair] = 1;
  } else if (pair_shared[pair] <= (int)cfg.xon_thresh[pair] && pair_headroom[pair] == 0) {
    pair_xoff[pair] = 0;
  }
}

static void charge(frame_t *f)
{
  if (f->charged) {
    return;
  }
  switch (f->pool) {
    case POOL_SHARED:
      shared_used += f->cells;
      if (f->pair >= 0) pair_shared[f->pair] += f->cells;
      break;
    case POOL_HEADROOM:
      headroom_used += f->cells;
      pair_headroom[f->pair] += f->cells;
      break;
    default:
      express_used += f->cells;
      if (f->port >= 0) port_express_used[f->port] += f->cells;
      break;
  }
  if (!f->express) {
    queues[f->queue].count += f->cells;
  }
  f->charged = 1;
  update_xoff(f->pair);
}

static void log_event(uint64_t cycle, int kind, const frame_t *f)
{
  event_t *e;

  if (log_len == LOG_SIZE) {
    log_head = (log_head + 1) % LOG_SIZE;
    log_len--;
  }
  e = &event_log[(log_head + log_len) % LOG_SIZE];
  e->cycle     = cycle;
  e->kind      = kind;
  e->pool      = f->pool;
  e->cells     = f->cells;
  e->pair      = f->pair;
  e->pair_kind = (f->pair < 0) ? PAIR_NONE : (f->pool == POOL_HEADROOM ? PAIR_HEADROOM : PAIR_SHARED);
  e->queue     = f->express ? -1 : f->queue;
  e->port      = f->port;
  log_len++;
}

static void log_prune(void)
{
  uint64_t oldest;

  if (pend_len == 0 && !ingress_frame) {
    log_len = 0;
    return;
  }
  oldest = pend_len ? pending[pend_head]->sop_cycle : ingress_frame->sop_cycle;
  while (log_len && event_log[log_head].cycle < oldest) {
    log_head = (log_head + 1) % LOG_SIZE;
    log_len--;
  }
}

static void release(frame_t *f, uint64_t cycle)
{
  switch (f->pool) {
    case POOL_SHARED:
      shared_used -= f->cells;
      if (f->pair >= 0) pair_shared[f->pair] -= f->cells;
      break;
    case POOL_HEADROOM:
      headroom_used -= f->cells;
      pair_headroom[f->pair] -= f->cells;
      break;
    default:
      express_used -= f->cells;
      if (f->port >= 0) port_express_used[f->port] -= f->cells;
      break;
  }
  if (!f->express) {
    queues[f->queue].count -= f->cells;
    q_tx_frames[f->queue]++;
    q_tx_bytes[f->queue] += (uint64_t)(64 * (f->cells - 1) + f->last_bytes);
  } else if (f->port >= 0) {
    p_express[f->port]++;
  }
  if (f->port >= 0) {
    p_tx_frames[f->port]++;
    p_tx_bytes[f->port] += (uint64_t)(64 * (f->cells - 1) + f->last_bytes);
  }
  update_xoff(f->pair);
  xoff_release(f, cycle);
  log_event(cycle, EVENT_RELEASE, f);
}

static void frame_free(frame_t *f)
{
  free(f->beat_cycle);
  free(f->data);
  free(f);
}

// ============================================================================
// Admission
// ============================================================================

static int64_t shift_floor(int64_t value, int amount)
{
  if (value >= 0) {
    return value >> amount;
  }
  return -(((-value) + ((int64_t)1 << amount) - 1) >> amount);
}

static verdict_t judge(const frame_t *f, const occupancy_t *o)
{
  verdict_t v;
  int64_t   free_cells;
  int       lossless;

  memset(&v, 0, sizeof(v));
  v.pool = POOL_NONE;
  v.avg  = o->avg;

  if (f->qid >= MAX_QUEUES + num_ports) {
    v.reason = DROP_INVALID_QUEUE;
    return v;
  }

  if (f->express) {
    int limit = cfg.express_max_len > JUMBO ? JUMBO : (int)cfg.express_max_len;
    int need  = limit == 0 ? 1 : (limit + 63) / 64;
    int share = (int)(cfg.express_limit / 16) > need ? (int)(cfg.express_limit / 16) : need;
    int port  = f->qid - MAX_QUEUES;
    v.path = 1;
    if (!(cfg.port_ctrl[port] & 1)) {
      v.reason = DROP_EXPRESS_PORT;
      v.rank   = -1;
    } else if (o->express_reserved >= EXPRESS_DEPTH) {
      v.reason = DROP_EXPRESS_FIFO;
      v.rank   = 0;
    } else if ((int64_t)cfg.express_limit - o->express_used < need) {
      v.reason = DROP_EXPRESS_POOL;
      v.rank   = 1;
    } else if (o->port_express + need > share) {
      v.reason = DROP_EXPRESS_SHARE;
      v.rank   = 2;
    } else {
      v.pool = POOL_EXPRESS;
      v.rank = 3;
    }
    return v;
  }

  if (!(cfg.qcfg[f->qid] & 1)) {
    v.reason = DROP_DISABLED;
    return v;
  }

  // Average update for every regular decision past step 2
  {
    uint32_t q       = cfg.qcfg[f->qid];
    int      profile = (int)((q >> 5) & 0xF);
    int      weight  = (int)cfg.wred_weight[profile];
    int64_t  target  = (int64_t)o->queue_count << 8;
    v.avg         = o->avg + shift_floor(target - o->avg, weight);
    v.updates_avg = 1;
  }

  free_cells = (int64_t)cfg.shared_limit - o->shared_used;
  if (free_cells < 0) {
    free_cells = 0;
  }

  lossless = lossless_class(f->prio);
  if (lossless >= 0) {
    int pair = 2 * f->in_port + lossless;
    v.path = 2;
    if (o->pair_shared < (int)cfg.xoff_thresh[pair] && free_cells >= FRAME_CELLS) {
      v.pool = POOL_SHARED;
      v.rank = 2;
    } else if (o->pair_headroom < (int)cfg.headroom[pair]) {
      v.pool = POOL_HEADROOM;
      v.rank = 1;
    } else {
      v.reason = DROP_HEADROOM;
      v.rank   = 0;
    }
    return v;
  }

  v.path = 3;
  if (free_cells < FRAME_CELLS) {
    v.reason = DROP_SHARED_POOL;
    v.rank   = 0;
    return v;
  }
  {
    int     alpha     = (int)((cfg.qcfg[f->qid] >> 1) & 0xF);
    int64_t threshold = alpha >= 8 ? (free_cells << (alpha - 8)) : (free_cells >> (8 - alpha));
    if (o->queue_count >= threshold) {
      v.reason = DROP_THRESHOLD;
      v.rank   = 1;
      return v;
    }
  }
  if ((cfg.qcfg[f->qid] >> 9) & 1) {
    int      profile = (int)((cfg.qcfg[f->qid] >> 5) & 0xF);
    int      color   = f->color > 2 ? 2 : f->color;
    int64_t  level   = v.avg >> 8;
    int64_t  low     = cfg.wred_min[profile][color];
    int64_t  high    = cfg.wred_max[profile][color];
    int      drop    = 0;
    if (level < low) {
      drop = 0;
    } else if (level >= high) {
      drop = 1;
    } else {
      uint64_t product = (uint64_t)(level - low) * (uint64_t)cfg.wred_slope[profile][color];
      drop = product > (uint64_t)cfg.lfsr;
    }
    if (drop) {
      v.reason = DROP_WRED;
      v.rank   = 2;
      return v;
    }
  }
  v.pool = POOL_SHARED;
  v.rank = 3;
  return v;
}

// Release candidates: frames whose every cell may have been read already.
// Reads take credits, so at most the port's credit limit of cells can be
// read and not yet presented, counted along each queue in order.
static void bound_occupancy(const frame_t *f, occupancy_t *high, occupancy_t *low)
{
  int pair = -1;
  int i;
  int p;

  if (!f->express && f->qid < MAX_QUEUES) {
    int c = lossless_class(f->prio);
    if (c >= 0) pair = 2 * f->in_port + c;
  }

  high->shared_used      = shared_used;
  high->express_used     = express_used;
  high->express_reserved = f->express ? express_reserved[f->qid - MAX_QUEUES] : 0;
  high->port_express     = f->express ? port_express_used[f->qid - MAX_QUEUES] : 0;
  high->pair_shared      = pair >= 0 ? pair_shared[pair] : 0;
  high->pair_headroom    = pair >= 0 ? pair_headroom[pair] : 0;
  high->queue_count      = f->qid < MAX_QUEUES ? queues[f->qid].count : 0;
  high->avg              = f->qid < MAX_QUEUES ? queues[f->qid].avg_hi : 0;
  *low     = *high;
  low->avg = f->qid < MAX_QUEUES ? queues[f->qid].avg_lo : 0;

  // Releases seen at or after the SOP may have landed after the decision
  for (i = 0; i < log_len; i++) {
    const event_t *e = &event_log[(log_head + i) % LOG_SIZE];
    if (e->cycle < f->sop_cycle) continue;
    if (e->kind == EVENT_XFREE) {
      if (f->express && e->port == f->qid - MAX_QUEUES) high->express_reserved++;
      continue;
    }
    if (e->pool == POOL_SHARED) high->shared_used += e->cells;
    if (e->pool == POOL_EXPRESS) high->express_used += e->cells;
    if (e->pool == POOL_EXPRESS && f->express && e->port == f->qid - MAX_QUEUES) {
      high->port_express += e->cells;
    }
    if (e->pair == pair && e->pair_kind == PAIR_SHARED) high->pair_shared += e->cells;
    if (e->pair == pair && e->pair_kind == PAIR_HEADROOM) high->pair_headroom += e->cells;
    if (e->queue == f->qid) high->queue_count += e->cells;
  }

  // A port never enabled since reset has read nothing
  for (p = 0; p < num_ports; p++) {
    int limit = read_ahead(p);
    if (!port_used[p]) continue;
    for (i = 0; i < port_list_len[p]; i++) {
      int      queue = port_list[p][i];
      int      ahead = 0;
      frame_t *g;
      for (g = queues[queue].head; g; g = g->next) {
        if (g->express && g->presented == 0 && ahead + 1 <= limit &&
            f->express && g->queue == f->qid) {
          low->express_reserved--;
        }
        ahead += g->cells - g->presented;
        if (ahead > limit || !g->charged) break;
        if (g->pool == POOL_SHARED) low->shared_used -= g->cells;
        if (g->pool == POOL_EXPRESS) low->express_used -= g->cells;
        if (g->pool == POOL_EXPRESS && f->express && g->queue == f->qid) low->port_express -= g->cells;
        if (g->pair == pair && g->pair >= 0) {
          if (g->pool == POOL_HEADROOM) {
            low->pair_headroom -= g->cells;
          } else {
            low->pair_shared -= g->cells;
          }
        }
        if (g->queue == f->qid && !g->express) low->queue_count -= g->cells;
      }
    }
  }
  if (low->shared_used < 0) low->shared_used = 0;
  if (low->express_used < 0) low->express_used = 0;
  if (low->express_reserved < 0) low->express_reserved = 0;
  if (low->port_express < 0) low->port_express = 0;
  if (low->pair_shared < 0) low->pair_shared = 0;
  if (low->pair_headroom < 0) low->pair_headroom = 0;
  if (low->queue_count < 0) low->queue_count = 0;
}

static const char *reason_name(int reason)
{
  static const char *names[] = {"admit",        "invalid",      "disabled",     "shared_pool",
                                "threshold",    "wred",         "headroom",     "express_fifo",
                                "express_pool", "express_port", "express_share"};
  if (reason < 0 || reason >= DROP_REASONS) return "unknown";
  return names[reason];
}

// Rank of a drop reason along its path, as judge gives it
static int drop_rank(int path, int reason)
{
  if (path == 1) {
    switch (reason) {
      case DROP_EXPRESS_FIFO:  return 0;
      case DROP_EXPRESS_POOL:  return 1;
      case DROP_EXPRESS_SHARE: return 2;
      default:                 return -1;
    }
  }
  if (path == 2) return reason == DROP_HEADROOM ? 0 : -1;
  switch (reason) {
    case DROP_SHARED_POOL: return 0;
    case DROP_THRESHOLD:   return 1;
    case DROP_WRED:        return 2;
    default:               return -1;
  }
}

static uint32_t lfsr_next(uint32_t value)
{
  return (value >> 1) ^ ((value & 1) ? 0x80200003u : 0u);
}

static void lfsr_step(void)
{
  cfg.lfsr = lfsr_next(cfg.lfsr);
}

// ============================================================================
// Outcome between two occupancy bounds
// ============================================================================

// Each step of a path drops on a count at or above its limit, so the step
// that decides can only move earlier as occupancy grows. Every occupancy
// between the low and the high bound thus gives a rank between the two
// verdicts' ranks.

static int bounds_agree(const verdict_t *high, const verdict_t *low)
{
  return high->reason == low->reason && high->pool == low->pool;
}

// Pools an admitted frame may have taken, as a mask of pool bits. Zero when
// no occupancy between the bounds admits the frame.
static int admit_pools(const verdict_t *high, const verdict_t *low)
{
  int mask = 0;
  int rank;

  if (bounds_agree(high, low)) return high->reason == DROP_NONE ? 1 << high->pool : 0;
  if (high->path == 1) return low->rank >= 3 ? 1 << POOL_EXPRESS : 0;
  if (high->path == 3) return low->rank >= 3 ? 1 << POOL_SHARED : 0;
  for (rank = high->rank; rank <= low->rank; rank++) {
    if (rank == 1) mask |= 1 << POOL_HEADROOM;
    if (rank == 2) mask |= 1 << POOL_SHARED;
  }
  return mask;
}

static int drop_possible(const verdict_t *high, const verdict_t *low, int reason)
{
  int rank;

  if (reason == DROP_NONE) return 0;
  if (bounds_agree(high, low)) return high->reason == reason;
  rank = drop_rank(high->path, reason);
  return rank >= 0 && rank >= high->rank && rank <= low->rank;
}

// Whether an occupancy between the bounds gives the DUT's admit or drop
static int outcome_possible(const verdict_t *high, const verdict_t *low, int accepted, int reason)
{
  return accepted ? admit_pools(high, low) != 0 : drop_possible(high, low, reason);
}

// Enqueue reports arrive in decision order, one per admitted regular frame
static int pool_reported(void)
{
  return hints_received > regular_admitted;
}

// The pool in the DUT's enqueue report of an admitted regular frame must be
// the one the decision gave, checked at whichever comes second
static void pool_check(uint64_t index)
{
  int expected = pool_expected[index % HINT_SIZE];
  int seen     = hint_pool[index % HINT_SIZE];

  if (expected != POOL_NONE && seen != expected) {
    fail("admitted regular frame number %llu enqueued to pool %d, expected pool %d",
         (unsigned long long)index, seen, expected);
  }
}

// Pool of an admitted frame out of the pools its bounds allow. When a
// lossless frame may be in either pool the DUT's enqueue report picks it,
// and -1 asks the caller to wait for that report.
static int admitted_pool(const frame_t *f, int mask)
{
  int pool;

  for (pool = 0; pool < POOL_NONE; pool++) {
    if (mask == 1 << pool) return pool;
  }
  if (mask == 0) {
    if (f->express) return POOL_EXPRESS;
    return pool_reported() ? hint_pool[regular_admitted % HINT_SIZE] : POOL_SHARED;
  }
  return pool_reported() ? hint_pool[regular_admitted % HINT_SIZE] : -1;
}

// ============================================================================
// Configuration writes racing decisions
// ============================================================================

// Pair of a regular lossless frame, or -1
static int race_pair(const frame_t *f)
{
  int c;

  if (f->express || f->qid >= MAX_QUEUES) return -1;
  c = lossless_class(f->prio);
  return c < 0 ? -1 : 2 * f->in_port + c;
}

// WRED profile and color of a WRED_MIN, WRED_MAX or WRED_SLOPE store, as
// profile x 3 + color, or -1
static int race_wred_slot(const uint32_t *store)
{
  const uint32_t *tables[3] = {&cfg.wred_min[0][0], &cfg.wred_max[0][0], &cfg.wred_slope[0][0]};
  int             t;

  for (t = 0; t < 3; t++) {
    if (store >= tables[t] && store < tables[t] + WRED_PROFILES * 3) return (int)(store - tables[t]);
  }
  return -1;
}

// Whether a regular frame's queue may have used a WRED profile, under its
// QCFG or any value of QCFG still racing
static int race_profile_possible(const frame_t *f, int profile)
{
  int i;

  if ((int)((cfg.qcfg[f->qid] >> 5) & 0xF) == profile) return 1;
  for (i = 0; i < race_len; i++) {
    if (races[i].store != &cfg.qcfg[f->qid]) continue;
    if ((int)((races[i].before >> 5) & 0xF) == profile) return 1;
    if ((int)((races[i].after >> 5) & 0xF) == profile) return 1;
  }
  return 0;
}

// The registers that judge reads for a frame and that may be raced
// ============================================================================
// Class, weight, port enable and length limit writes racing decisions
// ============================================================================

static int race_store_more(const uint32_t *store)
{
  return store == &cfg.lossless ||
         (store >= &cfg.wred_weight[0] && store < &cfg.wred_weight[WRED_PROFILES]) ||
         (store >= &cfg.port_ctrl[0] && store < &cfg.port_ctrl[MAX_PORTS]) ||
         (store >= &cfg.port_max_len[0] && store < &cfg.port_max_len[MAX_PORTS]);
}

// A class write touches frames of every priority it names before or after.
// A length limit never changes a decision, because the test keeps the cell
// count of both limits equal, and is followed at egress instead.
static int race_touches_more(const race_t *r, const frame_t *f)
{
  int c;

  if (r->store == &cfg.lossless) {
    if (f->express || f->qid >= MAX_QUEUES) return 0;
    for (c = 0; c < 2; c++) {
      uint32_t before = (r->before >> (4 * c)) & 0xF;
      uint32_t after  = (r->after >> (4 * c)) & 0xF;
      if ((before & 0x8) && (int)(before & 7) == f->prio) return 1;
      if ((after & 0x8) && (int)(after & 7) == f->prio) return 1;
    }
    return 0;
  }
  if (r->store >= &cfg.wred_weight[0] && r->store < &cfg.wred_weight[WRED_PROFILES]) {
    if (f->express || f->qid >= MAX_QUEUES) return 0;
    return race_profile_possible(f, (int)(r->store - &cfg.wred_weight[0]));
  }
  if (r->store >= &cfg.port_ctrl[0] && r->store < &cfg.port_ctrl[MAX_PORTS]) {
    return f->express && f->qid - MAX_QUEUES == (int)(r->store - &cfg.port_ctrl[0]);
  }
  return 0;
}

static int64_t limit_raced_frames;
static int64_t limit_alt_frames;

long long bqt_model_limit_race_frames(int alternative)
{
  return alternative ? limit_alt_frames : limit_raced_frames;
}

// A frame whose SOP falls inside a PORT_MAX_LEN write may keep either limit
static void limit_race_note(frame_t *f)
{
  int i;

  if (f->express || f->in_port >= num_ports) return;
  for (i = 0; i < race_len; i++) {
    const race_t *r = &races[i];
    int           alt;
    if (r->store != &cfg.port_max_len[f->in_port]) continue;
    if (f->sop_cycle < r->start || (r->ended && f->sop_cycle > r->end)) continue;
    alt = r->before > JUMBO ? JUMBO : (int)r->before;
    if (alt == f->limit) continue;
    if ((alt + 63) / 64 != f->kept) {
      fail("frame %llu: racing PORT_MAX_LEN values %d and %d keep different cell counts, which the "
           "model does not follow", (unsigned long long)f->seq, alt, f->limit);
      return;
    }
    f->limit_raced = 1;
    f->limit_alt   = alt;
  }
}

// The last beat on egress shows which limit a cut frame kept. Frames must be
// longer than both limits or no longer than either, so that both cut alike.
static void limit_race_resolve(frame_t *f, int beat, uint64_t keep)
{
  int alt_bytes;

  if (!f->limit_raced || beat != f->cells - 1) return;
  if (f->error && f->cells == f->kept) limit_raced_frames++;
  alt_bytes = f->limit_alt - 64 * (f->kept - 1);
  if (keep == (alt_bytes >= 64 ? ~0ull : (1ull << alt_bytes) - 1)) {
    f->limit      = f->limit_alt;
    f->last_bytes = alt_bytes;
    limit_alt_frames++;
  }
  f->limit_raced = 0;
}

static int race_touches(const race_t *r, const frame_t *f)
{
  int pair = race_pair(f);
  int slot = race_wred_slot(r->store);

  if (race_touches_more(r, f)) return 1;
  if (r->store == &cfg.shared_limit) return 1;
  if (pair >= 0 && (r->store == &cfg.xoff_thresh[pair] || r->store == &cfg.headroom[pair])) return 1;
  if (f->express || f->qid >= MAX_QUEUES) return 0;
  if (slot >= 0) {
    int color = f->color > 2 ? 2 : f->color;
    return slot % 3 == color && race_profile_possible(f, slot / 3);
  }
  return r->store == &cfg.qcfg[f->qid];
}

static int race_store_known(const uint32_t *store)
{
  return store == &cfg.shared_limit ||
         (store >= &cfg.qcfg[0] && store < &cfg.qcfg[MAX_QUEUES]) ||
         (store >= &cfg.xoff_thresh[0] && store < &cfg.xoff_thresh[MAX_PAIRS]) ||
         (store >= &cfg.headroom[0] && store < &cfg.headroom[MAX_PAIRS]) ||
         race_wred_slot(store) >= 0 || race_store_more(store);
}

static void race_forget(uint32_t *store)
{
  int i;
  int kept = 0;

  for (i = 0; i < race_len; i++) {
    if (races[i].store != store) races[kept++] = races[i];
  }
  race_len = kept;
}

// Values a store may have held for a decision of a frame whose SOP was at
// sop: versions low to high, where version 0 is the value before the
// store's first write in the table and version k the value after its k-th
static int race_versions(uint32_t *store, uint64_t sop, int index[], uint32_t value[], int *low)
{
  int count = 0;
  int lowest = 0;
  int highest = 0;
  int i;

  for (i = 0; i < race_len; i++) {
    const race_t *r = &races[i];
    if (r->store != store) continue;
    if (count == 0) {
      index[0] = -1;
      value[0] = r->before;
      count = 1;
    }
    index[count] = i;
    value[count] = r->after;
    if (r->settled || (r->ended && r->end < sop)) lowest = count;
    if (r->start <= sop + DECISION_WINDOW) highest = count;
    count++;
  }
  if (highest < lowest) highest = lowest;
  *low = lowest;
  return count == 0 ? 0 : highest + 1;
}

// Every later decision uses version k or a newer one, so older writes to the
// store leave the table
static void race_settle(uint32_t *store, int k)
{
  int i;
  int seen = 0;
  int total = 0;
  int kept = 0;

  for (i = 0; i < race_len; i++) total += races[i].store == store;
  if (k >= total) {
    race_forget(store);
    return;
  }
  for (i = 0; i < race_len; i++) {
    if (races[i].store == store) {
      seen++;
      if (seen < k) continue;
      if (seen == k) races[i].settled = 1;
    }
    races[kept++] = races[i];
  }
  race_len = kept;
}

// A write that ended before the SOP of every undecided frame is seen by all
// of them, and by every later frame
static void race_prune(uint64_t now)
{
  uint64_t oldest = now;
  int      i;
  int      kept = 0;

  if (ingress_frame) oldest = ingress_frame->sop_cycle;
  if (pend_len) oldest = pending[pend_head]->sop_cycle;
  for (i = 0; i < race_len; i++) {
    if (!(races[i].ended && races[i].end < oldest)) races[kept++] = races[i];
  }
  race_len = kept;
}

void bqt_model_race_begin(int addr, int data, long long cycle)
{
  regdesc_t d = decode((uint32_t)addr);
  race_t   *r;

  if (d.kind != REG_RW || !race_store_known(d.store)) {
    fail("racing write to %05x, which is not a QCFG, SHARED_LIMIT, XOFF_THRESH, HEADROOM or WRED "
         "threshold register", addr);
    return;
  }
  if ((((uint32_t)addr >> 16) & 0xF) == 0x1) xoff_config_write((uint32_t)addr);
  race_prune((uint64_t)cycle);
  if (race_len == RACE_SIZE) {
    fail("more than %d racing writes outstanding", RACE_SIZE);
    return;
  }
  r = &races[race_len++];
  r->store   = d.store;
  r->before  = *d.store;
  r->after   = (uint32_t)data & d.mask;
  r->start   = (uint64_t)cycle;
  r->end     = 0;
  r->ended   = 0;
  r->settled = 0;
  *d.store   = r->after;
}

void bqt_model_race_end(int addr, long long cycle)
{
  regdesc_t d = decode((uint32_t)addr);
  int       i;

  xoff_config_end((uint32_t)addr);
  for (i = race_len - 1; i >= 0; i--) {
    if (races[i].store == d.store && !races[i].ended) {
      races[i].end   = (uint64_t)cycle;
      races[i].ended = 1;
      return;
    }
  }
}

// A decision inside the window of one or more writes is judged under every
// value each store may have held, and must match at least one. Decisions
// also never go back to an older value once one has used a newer one.
static int race_decide(frame_t *f, int accepted, int reason, int *pool, verdict_t *vh_out,
                       verdict_t *vl_out)
{
  uint32_t   *stores[RACE_STORES];
  int         index[RACE_STORES][RACE_SIZE + 1];
  uint32_t    value[RACE_STORES][RACE_SIZE + 1];
  int         low[RACE_STORES];
  int         count[RACE_STORES];
  int         first[RACE_STORES];
  uint32_t    saved[RACE_STORES];
  int         match[RACE_COMBOS];
  int         pools[RACE_COMBOS];
  int         pool_union = 0;
  verdict_t   high_v[RACE_COMBOS];
  verdict_t   low_v[RACE_COMBOS];
  int         nstores = 0;
  int         combos = 1;
  int         allowed = 0;
  int         differ = 0;
  int         any_old = 0;
  int         any_new = 0;
  int         c;
  int         k;
  int         i;
  occupancy_t high;
  occupancy_t low_occ;
  int64_t     avg_hi = f->qid < MAX_QUEUES ? queues[f->qid].avg_hi : 0;
  int64_t     avg_lo = f->qid < MAX_QUEUES ? queues[f->qid].avg_lo : 0;
  int         updates = 0;

  memset(vh_out, 0, sizeof(*vh_out));
  memset(vl_out, 0, sizeof(*vl_out));
  for (i = 0; i < race_len; i++) {
    int known = 0;
    if (!race_touches(&races[i], f)) continue;
    for (k = 0; k < nstores; k++) known |= stores[k] == races[i].store;
    if (!known && nstores < RACE_STORES) stores[nstores++] = races[i].store;
  }
  for (k = 0; k < nstores; k++) {
    count[k] = race_versions(stores[k], f->sop_cycle, index[k], value[k], &low[k]);
    count[k] -= low[k];
    combos *= count[k];
    first[k] = -1;
    saved[k] = *stores[k];
  }
  if (combos > RACE_COMBOS) {
    fail("frame %llu may have seen %d configurations, more than the model follows",
         (unsigned long long)f->seq, combos);
    combos = RACE_COMBOS;
  }

  for (c = 0; c < combos; c++) {
    int rest = c;
    for (k = 0; k < nstores; k++) {
      int v = low[k] + rest % count[k];
      rest /= count[k];
      *stores[k] = value[k][v];
    }
    bound_occupancy(f, &high, &low_occ);
    high_v[c] = judge(f, &high);
    low_v[c]  = judge(f, &low_occ);
    match[c]  = outcome_possible(&high_v[c], &low_v[c], accepted, reason);
    pools[c]  = accepted ? admit_pools(&high_v[c], &low_v[c]) : 0;
    for (k = 0; k < nstores; k++) *stores[k] = saved[k];
    if (match[c]) pool_union |= pools[c];
    if (c > 0 && (high_v[c].reason != high_v[0].reason || high_v[c].pool != high_v[0].pool ||
                  low_v[c].reason != low_v[0].reason || low_v[c].pool != low_v[0].pool)) {
      differ = 1;
    }
  }

  // Admitted to shared or headroom under different values: the DUT's
  // enqueue names the pool, and only the values that allow it remain
  if (accepted) {
    *pool = admitted_pool(f, pool_union);
    if (*pool < 0) return -1;
    for (c = 0; c < combos; c++) {
      if (!(pools[c] & (1 << *pool))) match[c] = 0;
    }
  }

  for (c = 0; c < combos; c++) {
    int rest = c;
    if (!match[c]) continue;
    for (k = 0; k < nstores; k++) {
      int v = low[k] + rest % count[k];
      rest /= count[k];
      if (first[k] < 0 || v < first[k]) first[k] = v;
      if (v == low[k]) any_old = 1;
      else any_new = 1;
    }
    allowed++;
    if (high_v[c].updates_avg) {
      updates = 1;
      if (high_v[c].avg > avg_hi) avg_hi = high_v[c].avg;
      if (low_v[c].avg < avg_lo) avg_lo = low_v[c].avg;
    }
  }

  race_decisions++;
  if (differ) {
    race_split++;
    if (allowed && !any_new) race_old++;
    if (allowed && !any_old) race_new++;
  }
  if (!allowed) {
    fail("admission of frame %llu (qid %d, in_port %d, %d cells) at cycle %llu: DUT %s %s, "
         "which none of the %d configurations it may have seen gives",
         (unsigned long long)f->seq, f->qid, f->in_port, f->cells,
         (unsigned long long)f->sop_cycle, accepted ? "accepted" : "dropped",
         accepted ? "" : reason_name(reason), combos);
    return 0;
  }
  for (k = 0; k < nstores; k++) {
    if (first[k] > 0) race_settle(stores[k], first[k]);
  }

  vh_out->updates_avg = updates;
  vh_out->avg         = avg_hi;
  vl_out->avg         = avg_lo;
  return 1;
}

static int race_pending(const frame_t *f)
{
  int i;

  for (i = 0; i < race_len; i++) {
    if (race_touches(&races[i], f)) return 1;
  }
  return 0;
}

// ============================================================================
// Express limits written under traffic
// ============================================================================

// The test opens the window before its EXPRESS_LIMIT or EXPRESS_MAX_LEN write
// starts and closes it when the access has ended. Express decisions that can
// fall inside it may use the values from before the write.
void bqt_model_express_race(int open)
{
  if (open) {
    race_express_limit   = cfg.express_limit;
    race_express_max_len = cfg.express_max_len;
    race_from            = model_now;
    race_until           = UINT64_MAX;
    race_open            = 1;
  } else if (race_open) {
    race_until = model_now;
  }
}

long long bqt_model_express_race_decisions(void)
{
  return express_race_decisions;
}

static int race_covers(const frame_t *f)
{
  return race_open && f->express && f->sop_cycle + DECISION_WINDOW >= race_from &&
         f->sop_cycle <= race_until;
}

static void race_judge(const frame_t *f, const occupancy_t *high, const occupancy_t *low,
                       const stat_event_t *s, verdict_t *vh, verdict_t *vl)
{
  uint32_t  limit   = cfg.express_limit;
  uint32_t  max_len = cfg.express_max_len;
  verdict_t oh;
  verdict_t ol;

  cfg.express_limit   = race_express_limit;
  cfg.express_max_len = race_express_max_len;
  oh = judge(f, high);
  ol = judge(f, low);
  cfg.express_limit   = limit;
  cfg.express_max_len = max_len;
  express_race_decisions++;
  if (!outcome_possible(vh, vl, s->accepted, s->reason) &&
      outcome_possible(&oh, &ol, s->accepted, s->reason)) {
    *vh = oh;
    *vl = ol;
  }
}

// ============================================================================
// LFSR write against decision steps
// ============================================================================

// While an LFSR write may land among decisions, each possible landing is kept
// as a guess of the value every later decision uses: before decision "first",
// or in the cycle of its step, when that decision may use the written value
// and its step is lost. A landing in the cycle of a step whose decision used
// the old value is the guess of the next decision. The pending guess is a
// write that has not landed yet. Guesses that disagree with a WRED outcome or
// with a read of the register are dropped, and once the survivors agree on
// the value the next decision uses, the model follows it alone.
void bqt_model_lfsr_race(int open)
{
  if (open) {
    lfsr_race_on       = 1;
    lfsr_pending       = 1;
    lfsr_pending_value = cfg.lfsr;
    lfsr_guess_len     = 0;
    lfsr_written_valid = 0;
    lfsr_from          = model_now;
    lfsr_until         = UINT64_MAX;
    lfsr_decision      = 0;
  } else if (lfsr_race_on) {
    lfsr_until = model_now;
  }
}

long long bqt_model_lfsr_race_checked(void)
{
  return lfsr_checked;
}

static void lfsr_add_guess(int same_cycle, uint32_t value)
{
  lfsr_guess_t *g;

  if (lfsr_guess_len == LFSR_GUESSES) {
    fail("more than %d landings of an LFSR write to follow", LFSR_GUESSES);
    return;
  }
  g = &lfsr_guesses[lfsr_guess_len++];
  g->alive      = 1;
  g->same_cycle = same_cycle;
  g->first      = lfsr_decision;
  g->value      = value;
}

// Ends the race once every surviving guess gives the next decision one value.
// A write that may not have landed yet keeps it going.
static void lfsr_collapse(void)
{
  uint32_t value = 0;
  int      seen  = 0;
  int      i;

  if (lfsr_until == UINT64_MAX || lfsr_pending) return;
  for (i = 0; i < lfsr_guess_len; i++) {
    if (!lfsr_guesses[i].alive) continue;
    if (seen && lfsr_guesses[i].value != value) return;
    value = lfsr_guesses[i].value;
    seen  = 1;
  }
  if (seen) cfg.lfsr = value;
  lfsr_race_on = 0;
}

static uint32_t lfsr_used(const lfsr_guess_t *g)
{
  return g->same_cycle && g->first == lfsr_decision ? lfsr_written : g->value;
}

static verdict_t lfsr_judge(const frame_t *f, const occupancy_t *o, uint32_t value)
{
  uint32_t  saved = cfg.lfsr;
  verdict_t v;

  cfg.lfsr = value;
  v        = judge(f, o);
  cfg.lfsr = saved;
  return v;
}

static void lfsr_race_decide(const frame_t *f, const occupancy_t *high, const occupancy_t *low,
                             const stat_event_t *s, verdict_t *vh, verdict_t *vl)
{
  int       can_before = f->sop_cycle <= lfsr_until;
  int       can_after  = f->sop_cycle + DECISION_WINDOW + 2 >= lfsr_from;
  int       matched    = 0;
  int       count      = lfsr_guess_len;
  verdict_t kept_high  = *vh;
  verdict_t kept_low   = *vl;
  int       i;

  if (lfsr_pending && can_after && lfsr_written_valid) {
    lfsr_add_guess(0, lfsr_written);
    if (can_before) lfsr_add_guess(1, lfsr_pending_value);
    count = lfsr_guess_len;
  }
  if (lfsr_pending && !can_before) lfsr_pending = 0;
  if (vh->path == 3 && (cfg.qcfg[f->qid] >> 9) & 1) lfsr_checked++;

  if (lfsr_pending) {
    verdict_t ph = lfsr_judge(f, high, lfsr_pending_value);
    verdict_t pl = lfsr_judge(f, low, lfsr_pending_value);
    if (outcome_possible(&ph, &pl, s->accepted, s->reason)) {
      kept_high = ph;
      kept_low  = pl;
      matched   = 1;
    } else {
      lfsr_pending = 0;
    }
    lfsr_pending_value = lfsr_next(lfsr_pending_value);
  }
  for (i = 0; i < count; i++) {
    lfsr_guess_t *g    = &lfsr_guesses[i];
    uint32_t      used;
    verdict_t     gh;
    verdict_t     gl;
    if (!g->alive) continue;
    used = lfsr_used(g);
    gh   = lfsr_judge(f, high, used);
    gl   = lfsr_judge(f, low, used);
    if (!outcome_possible(&gh, &gl, s->accepted, s->reason)) {
      g->alive = 0;
      continue;
    }
    if (!matched) {
      kept_high = gh;
      kept_low  = gl;
      matched   = 1;
    }
    g->value = g->same_cycle && g->first == lfsr_decision ? lfsr_written : lfsr_next(used);
  }
  lfsr_decision++;

  if (!matched) {
    fail("admission of frame %llu (qid %d) at cycle %llu: no landing of the LFSR write gives the DUT's outcome",
         (unsigned long long)f->seq, f->qid, (unsigned long long)f->sop_cycle);
    lfsr_race_on = 0;
    return;
  }
  *vh = kept_high;
  *vl = kept_low;
}

static void lfsr_race_read(uint32_t seen, int compare)
{
  int found = 0;
  int i;

  if (lfsr_pending) {
    if (lfsr_until != UINT64_MAX && lfsr_written_valid && lfsr_written == seen) {
      found = 1;
    } else {
      lfsr_pending = 0;
    }
  }
  for (i = 0; i < lfsr_guess_len; i++) {
    if (!lfsr_guesses[i].alive) continue;
    if (lfsr_guesses[i].value == seen) {
      found = 1;
    } else {
      lfsr_guesses[i].alive = 0;
    }
  }
  if (!found && compare) fail("APB read of LFSR: %08x, which no landing of the write gives", seen);
  cfg.lfsr     = seen;
  lfsr_race_on = 0;
}

// Returns 0 when the decision must wait for more DUT information
static int decide_one(frame_t *f, const stat_event_t *s)
{
  occupancy_t high;
  occupancy_t low;
  verdict_t   vh;
  verdict_t   vl;
  int         accepted;
  int         reason;
  int         pool;
  int         matched;
  int         i;

  accepted = s->accepted;
  reason   = accepted ? DROP_NONE : s->reason;
  pool     = POOL_NONE;

  if (race_pending(f)) {
    matched = race_decide(f, accepted, reason, &pool, &vh, &vl);
    if (matched < 0) return 0;
  } else {
    if (lfsr_race_on) lfsr_collapse();
    bound_occupancy(f, &high, &low);
    vh = judge(f, &high);
    vl = judge(f, &low);

    // Wait for the pool report before the LFSR guesses step. Neither race
    // below changes the pools a lossless frame may take.
    if (accepted && admitted_pool(f, admit_pools(&vh, &vl)) < 0) return 0;

    if (race_covers(f)) race_judge(f, &high, &low, s, &vh, &vl);
    if (lfsr_race_on) lfsr_race_decide(f, &high, &low, s, &vh, &vl);
    if (!bounds_agree(&vh, &vl)) ambiguous++;
    matched = outcome_possible(&vh, &vl, accepted, reason);
    if (!matched) {
      if (bounds_agree(&vh, &vl)) {
        fail("admission of frame %llu (qid %d, in_port %d, prio %d, color %d, %d cells) at cycle %llu: "
             "expected %s, DUT %s %s (shared used %lld, queue count %d, pair %d/%d, express used %lld)",
             (unsigned long long)f->seq, f->qid, f->in_port, f->prio, f->color, f->cells,
             (unsigned long long)f->sop_cycle, reason_name(vh.reason), accepted ? "accepted" : "dropped",
             reason_name(reason),
             (long long)high.shared_used, high.queue_count, high.pair_shared, high.pair_headroom,
             (long long)high.express_used);
      } else {
        fail("admission of frame %llu (qid %d) at cycle %llu: DUT %s outside the possible %s .. %s",
             (unsigned long long)f->seq, f->qid, (unsigned long long)f->sop_cycle, reason_name(reason),
             reason_name(vh.reason), reason_name(vl.reason));
      }
    }
    if (accepted) pool = admitted_pool(f, admit_pools(&vh, &vl));
  }

  if (accepted && pool == POOL_NONE) {
    pool = f->express ? POOL_EXPRESS : POOL_SHARED;
  }

  decisions++;
  f->decided  = 1;
  f->accepted = accepted;
  f->reason   = reason;
  f->pool     = pool;
  f->pair     = -1;
  if (accepted && !f->express) {
    int c = lossless_class(f->prio);
    if (c >= 0 && pool != POOL_EXPRESS) f->pair = 2 * f->in_port + c;
  }
  if (pool == POOL_HEADROOM && f->pair < 0) {
    f->pool = POOL_SHARED;
  }

  if (vh.updates_avg) {
    queues[f->qid].avg_hi = vh.avg;
    queues[f->qid].avg_lo = vl.avg;
  }

  if (accepted) {
    admitted_total++;
    if (!f->express) {
      q_accepted[f->qid]++;
      pool_expected[regular_admitted % HINT_SIZE] = matched ? pool : POOL_NONE;
      if (pool_reported()) pool_check(regular_admitted);
      regular_admitted++;
    } else {
      express_reserved[f->qid - MAX_QUEUES]++;
    }
    queue_push(f);
    for (i = 0; i < f->beats && i < f->kept; i++) xoff_charge(f, i);
    if (f->eop) charge(f);
  } else {
    drop_count[reason]++;
    if (reason != DROP_INVALID_QUEUE && f->qid < MAX_QUEUES) q_dropped[f->qid]++;
    if (reason == DROP_HEADROOM) lossless_drops++;
  }
  lfsr_step();
  return 1;
}

static void decide_ready(uint64_t now)
{
  while (pend_len && stat_len) {
    frame_t            *f = pending[pend_head];
    const stat_event_t *s = &stat_fifo[stat_head];

    if (now < f->sop_cycle + DECISION_WINDOW) break;
    if (!decide_one(f, s)) break;
    /* A negative ingress port was not observed, as in a netlist without it */
    if (s->qid != f->qid || (s->in_port >= 0 && s->in_port != f->in_port)) {
      fail("decision report for qid %d in_port %d, expected frame %llu with qid %d in_port %d",
           s->qid, s->in_port, (unsigned long long)f->seq, f->qid, f->in_port);
    }
    pend_head = (pend_head + 1) % PEND_SIZE;
    pend_len--;
    stat_head = (stat_head + 1) % PEND_SIZE;
    stat_len--;
    if (!f->accepted && f->eop) frame_free(f);
  }
  log_prune();
}

// ============================================================================
// Ingress
// ============================================================================

static int highest_keep(uint64_t keep)
{
  int i;

  for (i = 63; i >= 0; i--) {
    if ((keep >> i) & 1) return i + 1;
  }
  return 0;
}

static void beat_bytes(const svBitVecVal *data, uint8_t *out)
{
  int i;

  for (i = 0; i < 64; i++) {
    out[i] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
  }
}

int bqt_model_in_beat(long long cycle, const svBitVecVal *data, long long keep, int last,
                      const svBitVecVal *tuser)
{
  int      before = error_count;
  uint64_t k      = (uint64_t)keep;
  frame_t *f      = ingress_frame;
  int      index;
  int      kept;

  if (!f) {
    f = (frame_t *)calloc(1, sizeof(frame_t));
    f->seq       = ++frame_seq;
    f->qid       = (int)(tuser[0] & 0x3FFF);
    f->in_port   = (int)((tuser[0] >> 14) & 0xF);
    f->prio      = (int)((tuser[0] >> 18) & 0x7);
    f->color     = (int)((tuser[0] >> 21) & 0x3);
    f->ts_lo     = ((uint64_t)(tuser[0] >> 23)) | ((uint64_t)tuser[1] << 9) |
                   ((uint64_t)tuser[2] << 41);
    f->ts_hi     = ((tuser[2] >> 23) | (tuser[3] << 9)) & 0xFFFF;
    f->express   = f->qid >= MAX_QUEUES && f->qid < MAX_QUEUES + num_ports;
    f->queue     = f->qid;
    f->port      = f->express ? f->qid - MAX_QUEUES : -1;
    f->pair      = -1;
    f->pool      = POOL_NONE;
    f->sop_cycle = (uint64_t)cycle;
    if (f->express) {
      f->limit = cfg.express_max_len > JUMBO ? JUMBO : (int)cfg.express_max_len;
    } else {
      int p = f->in_port < num_ports ? f->in_port : 0;
      f->limit = cfg.port_max_len[p] > JUMBO ? JUMBO : (int)cfg.port_max_len[p];
    }
    f->kept = (f->limit + 63) / 64;
    if (f->kept == 0) f->kept = 1;
    limit_race_note(f);
    f->data       = (uint8_t *)calloc((size_t)(f->kept + 1) * 64, 1);
    f->beat_cycle = (uint64_t *)calloc((size_t)f->kept, sizeof(uint64_t));
    ingress_frame = f;
    if (pend_len == PEND_SIZE) {
      fail("more than %d admission decisions outstanding", PEND_SIZE);
    } else {
      pending[(pend_head + pend_len) % PEND_SIZE] = f;
      pend_len++;
    }
  }

  index = f->beats++;
  kept  = f->kept;
  if (index < kept) {
    beat_bytes(data, f->data + 64 * index);
    f->beat_cycle[index] = (uint64_t)cycle;
    f->cells = index + 1;
    if (!last && k != ~0ull) {
      f->error = 1;
    }
    if (last) {
      int bytes = highest_keep(k);
      f->last_bytes = bytes;
      if (k == 0 || k != ((bytes == 64) ? ~0ull : ((1ull << bytes) - 1))) {
        f->error = 1;
      }
    }
  }

  if (index < kept && f->decided && f->accepted) {
    xoff_charge(f, index);
  }

  // A frame over its limit in bytes or in beats is cut, and a zero limit
  // still keeps one beat
  if (last) {
    int total = 64 * (f->beats - 1) + highest_keep(k);
    if (f->beats > kept || total > f->limit) {
      f->cells      = kept;
      f->last_bytes = f->limit - 64 * (kept - 1);
      f->error      = 1;
    }
    f->eop        = 1;
    ingress_frame = NULL;
    if (f->decided) {
      if (f->accepted) {
        charge(f);
      } else {
        frame_free(f);
      }
    }
  }
  return error_count - before;
}

int bqt_model_decision(long long cycle, int qid, int in_port, int accepted, int reason)
{
  stat_event_t *s;

  (void)cycle;
  if (stat_len == PEND_SIZE) {
    fail("decision reports overflow");
    return 1;
  }
  s = &stat_fifo[(stat_head + stat_len) % PEND_SIZE];
  s->qid      = qid;
  s->in_port  = in_port;
  s->accepted = accepted;
  s->reason   = reason;
  stat_len++;
  return 0;
}

int bqt_model_enq_pool(int queue, int pool)
{
  int before = error_count;

  (void)queue;
  hint_pool[hints_received % HINT_SIZE] = pool;
  if (hints_received < regular_admitted) pool_check(hints_received);
  hints_received++;
  return error_count - before;
}

int bqt_model_tick(long long cycle)
{
  int before = error_count;

  model_now = (uint64_t)cycle;
  decide_ready((uint64_t)cycle);
  xoff_advance((uint64_t)cycle);
  return error_count - before;
}

// ============================================================================
// Egress
// ============================================================================

static uint64_t expected_keep(const frame_t *f, int beat)
{
  if (beat < f->cells - 1) return ~0ull;
  if (f->last_bytes >= 64) return ~0ull;
  return (1ull << f->last_bytes) - 1;
}

// 0 no match, 1 the kept bytes and flags match, 2 every data lane matches too
static int match_score(const frame_t *f, const uint8_t *bytes, uint64_t keep, int error)
{
  uint64_t want = expected_keep(f, 0);
  int      i;
  int      all  = 1;

  if (keep != want || error != f->error || !f->eop) {
    return 0;
  }
  for (i = 0; i < 64; i++) {
    if (bytes[i] != f->data[i]) {
      if ((want >> i) & 1) return 0;
      all = 0;
    }
  }
  return all ? 2 : 1;
}

static frame_t *find_anywhere(const uint8_t *bytes, uint64_t keep, int error, int *where)
{
  int q;

  for (q = 0; q < MAX_QUEUES + num_ports; q++) {
    frame_t *g;
    for (g = queues[q].head; g; g = g->next) {
      if (match_score(g, bytes, keep, error) == 2) {
        *where = q;
        return g;
      }
    }
  }
  return NULL;
}

static frame_t *match_frame(int port, const uint8_t *bytes, uint64_t keep, int express, int error)
{
  frame_t *best  = NULL;
  int      score = 0;
  int      where = -1;
  int      i;

  if (express) {
    frame_t *g = queues[MAX_QUEUES + port].head;
    if (g && match_score(g, bytes, keep, error)) {
      return g;
    }
  } else {
    for (i = 0; i < port_list_len[port]; i++) {
      int      queue = port_list[port][i];
      frame_t *g     = queues[queue].head;
      int      s;
      if (queue >= MAX_QUEUES || !g) continue;
      s = match_score(g, bytes, keep, error);
      if (s > score || (s == score && s && best && g->seq < best->seq)) {
        best  = g;
        score = s;
      }
    }
    if (best) {
      return best;
    }
  }

  best = find_anywhere(bytes, keep, error, &where);
  if (best) {
    if (best->port != port) {
      fail("frame %llu of queue %d (port %d) left on port %d", (unsigned long long)best->seq, where,
           best->port, port);
    } else if (best->express != express) {
      fail("frame %llu of queue %d left with express flag %d", (unsigned long long)best->seq, where,
           express);
    } else {
      fail("frame %llu of queue %d left ahead of %d earlier frames of its queue",
           (unsigned long long)best->seq, where, queues[where].frames - 1);
    }
    return best;
  }
  fail("port %d: egress frame matches no admitted frame (express %d, error %d, tkeep %016llx, "
       "bytes 42..45 %02x%02x%02x%02x)",
       port, express, error, (unsigned long long)keep, bytes[42], bytes[43], bytes[44], bytes[45]);
  return NULL;
}

static void check_latency(frame_t *f, uint64_t cycle)
{
  int64_t  latency = (int64_t)(cycle - f->sop_cycle);
  int64_t  longest = 0;
  double   cycles_per_byte;
  int64_t  allowance;
  int64_t  window;
  int      i;

  if (port_mbps[f->port] <= 0) {
    return;
  }
  cycles_per_byte = 2880.0 / port_mbps[f->port];
  window = (int64_t)(port_limit(f->port) * 64 * cycles_per_byte) + 1;
  for (i = 0; i < HISTORY; i++) {
    const history_t *h = &history[f->port][i];
    if (h->length == 0) continue;
    if ((int64_t)h->last_cycle + window >= (int64_t)f->sop_cycle && h->sop_cycle < cycle) {
      if (h->length > longest) longest = h->length;
    }
  }
  allowance = LATENCY_BASE + (int64_t)((longest + MAC_OVERHEAD) * cycles_per_byte + 0.999);
  if (longest == 0) allowance = LATENCY_BASE;
  express_count++;
  if (latency > express_worst) express_worst = latency;
  if (allowance - latency < express_slack) express_slack = allowance - latency;
  if (latency_check && latency > allowance) {
    fail("express frame %llu on port %d: SOP to SOP %lld cycles, allowed %lld (frame in progress %lld bytes)",
         (unsigned long long)f->seq, f->port, (long long)latency, (long long)allowance,
         (long long)longest);
  }
}

static void frame_done(egress_t *e, int port, uint64_t cycle)
{
  frame_t   *f = e->frame;
  history_t *h = &history[port][history_pos[port]];

  h->sop_cycle  = f->egress_sop;
  h->last_cycle = cycle;
  h->length     = 64 * (f->cells - 1) + f->last_bytes;
  history_pos[port] = (history_pos[port] + 1) % HISTORY;

  queue_unlink(f);
  release(f, cycle);
  frame_free(f);
  e->frame = NULL;
}

int bqt_model_out_beat(long long cycle, int port, const svBitVecVal *data, long long keep, int last,
                       const svBitVecVal *tuser)
{
  int       before  = error_count;
  uint64_t  k       = (uint64_t)keep;
  int       error   = (int)(tuser[0] & 1);
  int       express = (int)((tuser[0] >> 1) & 1);
  uint64_t  ts_lo   = ((uint64_t)(tuser[0] >> 2)) | ((uint64_t)tuser[1] << 30) |
                      ((uint64_t)tuser[2] << 62);
  uint32_t  ts_hi   = (tuser[2] >> 2) & 0xFFFF;
  uint8_t   bytes[64];
  egress_t *e;
  frame_t  *f;

  if (port < 0 || port >= num_ports) {
    fail("egress beat with tdest %d", port);
    return error_count - before;
  }
  e = &egress[port];
  beat_bytes(data, bytes);

  if (!e->active) {
    e->active = 1;
    e->skip   = 0;
    e->beat   = 0;
    e->frame  = match_frame(port, bytes, k, express, error);
    if (!e->frame) {
      e->skip = 1;
    } else {
      f = e->frame;
      f->egress_sop = (uint64_t)cycle;
      if (f->express) {
        express_reserved[port]--;
        log_event((uint64_t)cycle, EVENT_XFREE, f);
        check_latency(f, (uint64_t)cycle);
      }
    }
  }

  f = e->frame;
  if (f && !e->skip) {
    int      beat = e->beat;
    uint64_t want;
    limit_race_resolve(f, beat, k);
    want = expected_keep(f, beat);
    int      i;
    int      bad  = 0;
    for (i = 0; i < 64; i++) {
      if (((want >> i) & 1) && bytes[i] != f->data[64 * beat + i]) {
        bad = 1;
        break;
      }
    }
    if ((bad || k != want || error != f->error || express != f->express ||
         (f->express ? (ts_lo != f->ts_lo || ts_hi != f->ts_hi) : (ts_lo | ts_hi)) != 0) &&
        f->reported < ERRORS_PER_FRAME) {
      f->reported++;
      fail("port %d frame %llu (qid %d) beat %d at cycle %lld:%s%s%s%s%s",
           port, (unsigned long long)f->seq, f->qid, beat, cycle,
           bad ? " data differs at byte" : "", k != want ? " tkeep differs" : "",
           error != f->error ? " error flag differs" : "",
           express != f->express ? " express flag differs" : "",
           (f->express ? (ts_lo != f->ts_lo || ts_hi != f->ts_hi) : (ts_lo | ts_hi) != 0)
               ? " timestamp differs" : "");
      if (bad) {
        note("  byte %d: expected %02x, seen %02x", i, f->data[64 * beat + i], bytes[i]);
      }
    }
    f->presented++;
  }
  e->beat++;

  if (f && !e->skip) {
    if (last && e->beat != f->cells) {
      fail("port %d frame %llu (qid %d): tlast on beat %d of %d", port, (unsigned long long)f->seq,
           f->qid, e->beat, f->cells);
      f->presented = f->cells;
      frame_done(e, port, (uint64_t)cycle);
    } else if (e->beat == f->cells) {
      if (!last) {
        fail("port %d frame %llu (qid %d): no tlast on beat %d", port, (unsigned long long)f->seq,
             f->qid, e->beat);
        e->skip = 1;
      }
      frame_done(e, port, (uint64_t)cycle);
    }
  }
  if (last) {
    e->active = 0;
    e->skip   = 0;
    e->frame  = NULL;
  }
  return error_count - before;
}

// ============================================================================
// Setup and queries
// ============================================================================

static void clear_state(void)
{
  int q;
  int i;

  race_len       = 0;
  race_decisions = 0;
  race_split     = 0;
  race_old       = 0;
  race_new       = 0;

  for (q = 0; q < ALL_QUEUES; q++) {
    frame_t *f = queues[q].head;
    while (f) {
      frame_t *next = f->next;
      frame_free(f);
      f = next;
    }
  }
  for (i = 0; i < pend_len; i++) {
    frame_t *f = pending[(pend_head + i) % PEND_SIZE];
    if (!f->decided) frame_free(f);
  }
  if (ingress_frame && ingress_frame->decided && !ingress_frame->accepted) {
    frame_free(ingress_frame);
  }
  memset(queues, 0, sizeof(queues));
  for (q = 0; q < ALL_QUEUES; q++) {
    queues[q].list_pos = -1;
    queues[q].port     = -1;
  }
  memset(port_list_len, 0, sizeof(port_list_len));
  memset(egress, 0, sizeof(egress));
  memset(history, 0, sizeof(history));
  memset(port_used, 0, sizeof(port_used));
  memset(port_held, 0, sizeof(port_held));
  memset(port_held_since, 0, sizeof(port_held_since));
  memset(express_reserved, 0, sizeof(express_reserved));
  memset(port_express_used, 0, sizeof(port_express_used));
  memset(pair_shared, 0, sizeof(pair_shared));
  memset(pair_headroom, 0, sizeof(pair_headroom));
  memset(pair_xoff, 0, sizeof(pair_xoff));
  memset(q_accepted, 0, sizeof(q_accepted));
  memset(q_dropped, 0, sizeof(q_dropped));
  memset(q_tx_frames, 0, sizeof(q_tx_frames));
  memset(q_tx_bytes, 0, sizeof(q_tx_bytes));
  memset(p_tx_frames, 0, sizeof(p_tx_frames));
  memset(p_tx_bytes, 0, sizeof(p_tx_bytes));
  memset(p_express, 0, sizeof(p_express));
  memset(drop_count, 0, sizeof(drop_count));
  shared_used = headroom_used = express_used = 0;
  queued_frames  = 0;
  ingress_frame  = NULL;
  pend_len       = 0;
  stat_len       = 0;
  log_len        = 0;
  hints_received = 0;
  regular_admitted = 0;
  captured_high  = 0;
  snapshot_addr  = -1;
  race_open      = 0;
  express_race_decisions = 0;
  lfsr_race_on   = 0;
  lfsr_checked   = 0;
  xoff_clear();
}

void bqt_model_init(int ports, int sites, int services)
{
  num_ports    = ports > 0 && ports <= MAX_PORTS ? ports : MAX_PORTS;
  num_sites    = sites > 0 && sites <= MAX_SITES ? sites : MAX_SITES;
  num_services = services > 0 && services <= MAX_SERVICES ? services : MAX_SERVICES;
  num_queues   = num_services * 8;
  clear_state();
  config_reset();
}

// SCRATCH lives in the APB domain and survives a core reset
void bqt_model_reset(void)
{
  uint32_t scratch = cfg.scratch;

  clear_state();
  config_reset();
  cfg.scratch = scratch;
}

void bqt_model_apb_reset(void)
{
  cfg.scratch = 0;
}

int bqt_model_outstanding(void)
{
  return pend_len + (ingress_frame ? 1 : 0) + queued_frames;
}

int bqt_model_port_frames(int port)
{
  int total = 0;
  int i;

  if (port < 0 || port >= num_ports) return 0;
  for (i = 0; i < port_list_len[port]; i++) total += queues[port_list[port][i]].frames;
  return total;
}

int bqt_model_xoff(int pair)
{
  return (pair >= 0 && pair < MAX_PAIRS) ? pair_xoff[pair] : 0;
}

static uint64_t stat_value(int kind, int index)
{
  switch (kind) {
    case BQT_STAT_Q_ACCEPTED:  return q_accepted[index];
    case BQT_STAT_Q_DROPPED:   return q_dropped[index];
    case BQT_STAT_Q_TX_FRAMES: return q_tx_frames[index];
    case BQT_STAT_Q_TX_BYTES:  return q_tx_bytes[index] & 0xFFFFFFFFFFFFull;
    case BQT_STAT_P_TX_FRAMES: return p_tx_frames[index];
    case BQT_STAT_P_TX_BYTES:  return p_tx_bytes[index] & 0xFFFFFFFFFFFFull;
    case BQT_STAT_P_EXPRESS:   return p_express[index];
    case BQT_STAT_DROP_REASON: return drop_count[index];
    default:                   return 0;
  }
}

// Frames of one queue whose last cell may have been read but not presented
static void read_candidates(int queue, int port, uint64_t *frames, uint64_t *bytes)
{
  int      limit = read_ahead(port);
  int      ahead = 0;
  frame_t *g;

  if (port < 0 || !port_used[port]) return;
  for (g = queues[queue].head; g; g = g->next) {
    ahead += g->cells - g->presented;
    if (ahead > limit || !g->eop) break;
    *frames += 1;
    *bytes  += (uint64_t)(64 * (g->cells - 1) + g->last_bytes);
  }
}

// How far a counter may be ahead of the model: decisions made but not yet
// reported, and frames sent in the design before their last beat is seen
static uint64_t stat_possible(int kind, int index)
{
  uint64_t frames = 0;
  uint64_t bytes  = 0;
  int      i;

  switch (kind) {
    case BQT_STAT_Q_ACCEPTED:
    case BQT_STAT_Q_DROPPED:
    case BQT_STAT_DROP_REASON:
      for (i = 0; i < pend_len; i++) {
        const frame_t *g = pending[(pend_head + i) % PEND_SIZE];
        if (kind == BQT_STAT_DROP_REASON || g->qid == index) frames++;
      }
      return frames;
    case BQT_STAT_Q_TX_FRAMES:
    case BQT_STAT_Q_TX_BYTES:
      read_candidates(index, queues[index].port, &frames, &bytes);
      return kind == BQT_STAT_Q_TX_FRAMES ? frames : bytes;
    case BQT_STAT_P_TX_FRAMES:
    case BQT_STAT_P_TX_BYTES:
      for (i = 0; i < port_list_len[index]; i++) {
        read_candidates(port_list[index][i], index, &frames, &bytes);
      }
      return kind == BQT_STAT_P_TX_FRAMES ? frames : bytes;
    case BQT_STAT_P_EXPRESS:
      read_candidates(MAX_QUEUES + index, index, &frames, &bytes);
      return frames;
    default:
      return 0;
  }
}

long long bqt_model_stat(int kind, int index)
{
  switch (kind) {
    case BQT_STAT_Q_ACCEPTED:     return q_accepted[index];
    case BQT_STAT_Q_DROPPED:      return q_dropped[index];
    case BQT_STAT_Q_TX_FRAMES:    return q_tx_frames[index];
    case BQT_STAT_Q_TX_BYTES:     return (long long)q_tx_bytes[index];
    case BQT_STAT_P_TX_FRAMES:    return p_tx_frames[index];
    case BQT_STAT_P_TX_BYTES:     return (long long)p_tx_bytes[index];
    case BQT_STAT_P_EXPRESS:      return p_express[index];
    case BQT_STAT_DROP_REASON:    return drop_count[index];
    case BQT_STAT_DECISIONS:      return decisions;
    case BQT_STAT_AMBIGUOUS:      return ambiguous;
    case BQT_STAT_EXPRESS_WORST:  return express_worst;
    case BQT_STAT_EXPRESS_COUNT:  return express_count;
    case BQT_STAT_ADMITTED:       return admitted_total;
    case BQT_STAT_POOL_USED:
      return index == 0 ? shared_used : (index == 1 ? headroom_used : express_used);
    case BQT_STAT_PAIR_SHARED:    return pair_shared[index];
    case BQT_STAT_PAIR_HEADROOM:  return pair_headroom[index];
    case BQT_STAT_LOSSLESS_DROPS: return lossless_drops;
    case BQT_STAT_EXPRESS_SLACK:  return express_slack == INT64_MAX ? 0 : express_slack;
    case BQT_STAT_XOFF_CHECKED:   return xoff_checked;
    case BQT_STAT_RANGE_READS:    return range_reads;
    case BQT_STAT_XOFF_ASSERTED:  return xoff_asserted;
    case BQT_STAT_RACE_DECISIONS: return race_decisions;
    case BQT_STAT_RACE_SPLIT:     return race_split;
    case BQT_STAT_RACE_OLD:       return race_old;
    case BQT_STAT_RACE_NEW:       return race_new;
    default:                      return 0;
  }
}

// ============================================================================
// Long-run shares
// ============================================================================

// Rates are wire bytes per core cycle, each frame carrying the port's
// OVERHEAD. Backlogged queues have unlimited demand.

static double fluid_mean[MAX_QUEUES];
static int    fluid_backlog[MAX_QUEUES];
static double fluid_rate[MAX_QUEUES];
static double fluid_node_rate[MAX_NODES];

void bqt_model_fluid_clear(void)
{
  memset(fluid_backlog, 0, sizeof(fluid_backlog));
  memset(fluid_rate, 0, sizeof(fluid_rate));
  memset(fluid_node_rate, 0, sizeof(fluid_node_rate));
}

void bqt_model_fluid_backlog(int queue, double mean_frame)
{
  if (queue >= 0 && queue < MAX_QUEUES) {
    fluid_backlog[queue] = 1;
    fluid_mean[queue]    = mean_frame > 0 ? mean_frame : 64;
  }
}

static double rate_of(uint32_t value)
{
  return (double)value / 67108864.0;
}

typedef struct {
  double demand;
  double committed;
  double weight;
  double given;
} share_t;

// Weighted max-min fill of capacity over children with bounded demand
static void water_fill(share_t *child, int count, double capacity)
{
  int    active[MAX_SITES > 8 ? MAX_SERVICES : 8];
  int    i;
  int    open = 0;

  for (i = 0; i < count; i++) {
    double first = child[i].committed < child[i].demand ? child[i].committed : child[i].demand;
    child[i].given = 0;
    active[i] = 0;
    if (first > 0) {
      child[i].given = first;
    }
  }
  {
    double total = 0;
    for (i = 0; i < count; i++) total += child[i].given;
    if (total > capacity) {
      for (i = 0; i < count; i++) child[i].given *= capacity / total;
      return;
    }
    capacity -= total;
  }
  for (i = 0; i < count; i++) {
    if (child[i].demand - child[i].given > 1e-12 && child[i].weight > 0) {
      active[i] = 1;
      open++;
    }
  }
  while (open && capacity > 1e-12) {
    double weights = 0;
    double step    = capacity;
    for (i = 0; i < count; i++) {
      if (active[i]) weights += child[i].weight;
    }
    for (i = 0; i < count; i++) {
      if (active[i]) {
        double room = (child[i].demand - child[i].given) * weights / child[i].weight;
        if (room < step) step = room;
      }
    }
    for (i = 0; i < count; i++) {
      if (active[i]) {
        child[i].given += step * child[i].weight / weights;
        if (child[i].demand - child[i].given <= 1e-12) {
          active[i] = 0;
          open--;
        }
      }
    }
    capacity -= step;
  }
}

static double service_demand(int v)
{
  int    k;
  int    any = 0;
  double pir = rate_of(cfg.pir_rate[num_ports + num_sites + v]);

  for (k = 0; k < 8; k++) any |= fluid_backlog[8 * v + k];
  if (!any || cfg.pir_rate[num_ports + num_sites + v] == 0) return 0;
  return pir;
}

static void solve_service(int v, double capacity)
{
  share_t child[6];
  int     k;
  int     base = 8 * v;

  fluid_node_rate[num_ports + num_sites + v] = capacity;
  for (k = 0; k < 2; k++) {
    if (fluid_backlog[base + k]) {
      fluid_rate[base + k] = capacity;
      capacity = 0;
    }
  }
  for (k = 2; k < 8; k++) {
    double mean = fluid_mean[base + k];
    double over = cfg.overhead[0];
    child[k - 2].demand    = fluid_backlog[base + k] ? 1e9 : 0;
    child[k - 2].committed = 0;
    child[k - 2].weight    = cfg.queue_quantum[base + k] * (mean + over) / mean;
  }
  water_fill(child, 6, capacity);
  for (k = 2; k < 8; k++) fluid_rate[base + k] = child[k - 2].given;
}

static double site_demand(int s)
{
  int    first = (int)(cfg.site_services[s] & 0x3FF);
  int    last  = (int)((cfg.site_services[s] >> 16) & 0x3FF);
  double total = 0;
  double pir   = rate_of(cfg.pir_rate[num_ports + s]);
  int    v;

  if (cfg.pir_rate[num_ports + s] == 0) return 0;
  for (v = first; v <= last && v < num_services; v++) total += service_demand(v);
  return total < pir ? total : pir;
}

static void solve_site(int s, double capacity)
{
  int     first = (int)(cfg.site_services[s] & 0x3FF);
  int     last  = (int)((cfg.site_services[s] >> 16) & 0x3FF);
  int     count = last >= first ? last - first + 1 : 0;
  share_t *child = (share_t *)calloc((size_t)(count ? count : 1), sizeof(share_t));
  int     i;

  fluid_node_rate[num_ports + s] = capacity;
  for (i = 0; i < count; i++) {
    int v    = first + i;
    int node = num_ports + num_sites + v;
    child[i].demand    = service_demand(v);
    child[i].committed = cfg.cir_rate[node] ? rate_of(cfg.cir_rate[node]) : 0;
    child[i].weight    = cfg.service_quantum[v];
  }
  water_fill(child, count, capacity);
  for (i = 0; i < count; i++) solve_service(first + i, child[i].given);
  free(child);
}

void bqt_model_fluid_solve(void)
{
  int p;

  memset(fluid_rate, 0, sizeof(fluid_rate));
  for (p = 0; p < num_ports; p++) {
    int     first = (int)(cfg.port_sites[p] & 0xFF);
    int     last  = (int)((cfg.port_sites[p] >> 8) & 0xFF);
    int     count = last >= first ? last - first + 1 : 0;
    double  line  = port_mbps[p] > 0 ? port_mbps[p] / 2880.0 : 0;
    double  pir   = cfg.pir_rate[p] ? rate_of(cfg.pir_rate[p]) : 0;
    double  capacity = line < pir ? line : pir;
    share_t *child;
    int     i;

    if (count == 0) continue;
    child = (share_t *)calloc((size_t)count, sizeof(share_t));
    for (i = 0; i < count; i++) {
      int s = first + i;
      child[i].demand    = site_demand(s);
      child[i].committed = cfg.cir_rate[num_ports + s] ? rate_of(cfg.cir_rate[num_ports + s]) : 0;
      child[i].weight    = cfg.site_quantum[s];
    }
    {
      double total = 0;
      for (i = 0; i < count; i++) total += child[i].demand;
      if (total < capacity) capacity = total;
    }
    fluid_node_rate[p] = capacity;
    water_fill(child, count, capacity);
    for (i = 0; i < count; i++) solve_site(first + i, child[i].given);
    free(child);
  }
}

double bqt_model_fluid_queue(int queue)
{
  return (queue >= 0 && queue < MAX_QUEUES) ? fluid_rate[queue] : 0;
}

double bqt_model_fluid_node(int node)
{
  return (node >= 0 && node < MAX_NODES) ? fluid_node_rate[node] : 0;
}

// ============================================================================
// Service bound
// ============================================================================

// Largest count of bytes of other scheduled frames that the port of service
// v can start between two frames of v, or before the first, while v is
// backlogged (specification section 6.6). Zero quanta act as one byte.
static long long quantum_of(uint32_t value)
{
  return value ? (long long)value : 1;
}

long long bqt_model_service_bound(int v, int max_frame)
{
  long long m       = max_frame > 0 ? max_frame : 1;
  long long siblings = 0;
  long long others   = 0;
  long long rounds;
  long long turns;
  long long q_site;
  int       site;
  int       port;
  int       first;
  int       last;
  int       u;
  int       s;

  if (v < 0 || v >= num_services) return -1;
  if (topology_dirty) topology_update();
  site = (int)(cfg.service_parent[v] & 0xFF);
  if (site >= num_sites) return -1;
  port = queue_port(8 * v);
  if (port < 0) return -1;

  // Site stream: every sibling takes at most one turn per round of v
  first = (int)(cfg.site_services[site] & 0x3FF);
  last  = (int)((cfg.site_services[site] >> 16) & 0x3FF);
  for (u = first; u <= last && u < num_services; u++) {
    if (u != v) siblings += quantum_of(cfg.service_quantum[u]) + m - 1;
  }
  rounds   = (m - 1) / quantum_of(cfg.service_quantum[v]) + 1;
  siblings *= rounds;

  // Port stream: other sites take one turn per turn of the site
  first = (int)(cfg.port_sites[port] & 0xFF);
  last  = (int)((cfg.port_sites[port] >> 8) & 0xFF);
  for (s = first; s <= last && s < num_sites; s++) {
    if (s != site) others += quantum_of(cfg.site_quantum[s]) + m - 1;
  }
  q_site = quantum_of(cfg.site_quantum[site]);
  turns  = (siblings + m + q_site - 1) / q_site;
  return siblings + turns * others;
}

// ============================================================================
// Frame check sequence
// ============================================================================

static uint32_t crc_value;

void bqt_crc_begin(void)
{
  crc_value = 0xFFFFFFFFu;
}

void bqt_crc_beat(const svBitVecVal *data, int bytes)
{
  int i;
  int b;

  for (i = 0; i < bytes && i < 64; i++) {
    crc_value ^= (data[i / 4] >> (8 * (i % 4))) & 0xFF;
    for (b = 0; b < 8; b++) {
      crc_value = (crc_value >> 1) ^ ((crc_value & 1) ? 0xEDB88320u : 0u);
    }
  }
}

int bqt_crc_end(void)
{
  return (int)~crc_value;
}
