// ============================================================================
// bqt_shares.c
// Fluid shares of the scheduling hierarchy
// ============================================================================

#include "bqt_shares.h"

#include <string.h>

// ============================================================================
// Sizes
// ============================================================================

#define PORTS      16
#define SITES      256
#define SERVICES   1024
#define QUEUES     (SERVICES * 8)
#define UNLIMITED  1e30
#define ROUNDS     16
#define JUMBO      9216
#define TINY       1e-12

typedef struct {
  int    parent;
  double cir;
  double pir;
  double quantum;
  double demand;
  double rate;
  double length;
} node_t;

typedef struct {
  double quantum;
  double length;
  double demand;
  double rate;
} queue_t;

typedef struct {
  double capacity;
  double overhead;
  double rate;
} port_t;

static port_t  ports[PORTS];
static node_t  sites[SITES];
static node_t  services[SERVICES];
static queue_t queues[QUEUES];

// Scratch for one parent's children
static double demand[SERVICES];
static double cir[SERVICES];
static double pir[SERVICES];
static double weight[SERVICES];
static double frame[SERVICES];
static double give[SERVICES];
static double room[SERVICES];

static double lesser(double a, double b)
{
  return a < b ? a : b;
}

// ============================================================================
// Setup
// ============================================================================

void bqt_shares_clear(void)
{
  int i;

  memset(ports, 0, sizeof(ports));
  memset(sites, 0, sizeof(sites));
  memset(services, 0, sizeof(services));
  memset(queues, 0, sizeof(queues));
  for (i = 0; i < PORTS; i++) {
    ports[i].overhead = 20;
  }
  for (i = 0; i < SITES; i++) {
    sites[i].parent  = i / (SITES / PORTS);
    sites[i].pir     = UNLIMITED;
    sites[i].quantum = JUMBO;
  }
  for (i = 0; i < SERVICES; i++) {
    services[i].parent  = i / (SERVICES / SITES);
    services[i].pir     = UNLIMITED;
    services[i].quantum = JUMBO;
  }
  for (i = 0; i < QUEUES; i++) {
    queues[i].quantum = (i % 8) >= 2 ? JUMBO : 0;
    queues[i].length  = 64;
  }
}

void bqt_shares_port(int port, double capacity, int overhead)
{
  if (port < 0 || port >= PORTS) return;
  ports[port].capacity = capacity > 0 ? capacity : 0;
  ports[port].overhead = overhead;
}

static void set_node(node_t *n, int parent, double committed, double peak, int quantum)
{
  n->parent  = parent;
  n->cir     = committed > 0 ? committed : 0;
  n->pir     = peak >= 0 ? peak : UNLIMITED;
  n->quantum = quantum > 0 ? quantum : 1;
}

void bqt_shares_site(int site, int port, double committed, double peak, int quantum)
{
  if (site < 0 || site >= SITES) return;
  set_node(&sites[site], port, committed, peak, quantum);
}

void bqt_shares_service(int service, int site, double committed, double peak, int quantum)
{
  if (service < 0 || service >= SERVICES) return;
  set_node(&services[service], site, committed, peak, quantum);
}

void bqt_shares_queue(int queue, int quantum, double length, double offered)
{
  if (queue < 0 || queue >= QUEUES) return;
  queues[queue].quantum = quantum > 0 ? quantum : 1;
  queues[queue].length  = length > 0 ? length : 64;
  queues[queue].demand  = offered < 0 ? UNLIMITED : offered;
}

// ============================================================================
// Sharing among the children of one parent
// ============================================================================

// Weighted max-min fill of capacity into room, added to give
static double water_fill(int count, double capacity)
{
  int i;

  while (capacity > TINY) {
    double total = 0;
    double level = UNLIMITED;
    for (i = 0; i < count; i++) {
      if (room[i] > TINY && weight[i] > 0) {
        total += weight[i];
        level = lesser(level, room[i] / weight[i]);
      }
    }
    if (total == 0) break;
    level = lesser(level, capacity / total);
    for (i = 0; i < count; i++) {
      if (room[i] > TINY && weight[i] > 0) {
        give[i] += level * weight[i];
        room[i] -= level * weight[i];
      }
    }
    capacity -= level * total;
  }
  return capacity;
}

// Committed children first, in round robin by frames, then the excess by
// weight up to each child's peak rate and demand
static void share_out(int count, double capacity)
{
  double committed = 0;
  int    i;

  for (i = 0; i < count; i++) {
    double top = lesser(pir[i], demand[i]);
    give[i] = 0;
    room[i] = lesser(cir[i], top);
    committed += room[i];
  }
  if (committed > capacity) {
    for (i = 0; i < count; i++) weight[i] = frame[i];
    water_fill(count, capacity);
    return;
  }
  for (i = 0; i < count; i++) {
    give[i] = room[i];
    room[i] = lesser(pir[i], demand[i]) - give[i];
  }
  water_fill(count, capacity - committed);
}

// ============================================================================
// Levels
// ============================================================================

static double service_overhead(int v)
{
  int s = services[v].parent;
  int p = (s >= 0 && s < SITES) ? sites[s].parent : -1;
  return (p >= 0 && p < PORTS) ? ports[p].overhead : 20;
}

static void demands(void)
{
  int v;
  int s;
  int k;

  for (s = 0; s < SITES; s++) sites[s].demand = 0;
  for (v = 0; v < SERVICES; v++) {
    double total = 0;
    for (k = 0; k < 8; k++) total = lesser(total + queues[8 * v + k].demand, UNLIMITED);
    services[v].demand = lesser(services[v].pir, total);
    s = services[v].parent;
    if (s >= 0 && s < SITES) sites[s].demand = lesser(sites[s].demand + services[v].demand, UNLIMITED);
  }
  for (s = 0; s < SITES; s++) sites[s].demand = lesser(sites[s].pir, sites[s].demand);
}

static void solve_service(int v)
{
  double capacity = services[v].rate;
  double overhead = service_overhead(v);
  int    k;

  for (k = 0; k < 8; k++) queues[8 * v + k].rate = 0;
  for (k = 0; k < 2; k++) {
    queue_t *q = &queues[8 * v + k];
    q->rate = lesser(q->demand, capacity);
    capacity -= q->rate;
  }
  for (k = 2; k < 8; k++) {
    const queue_t *q = &queues[8 * v + k];
    demand[k - 2] = q->demand;
    cir[k - 2]    = 0;
    pir[k - 2]    = UNLIMITED;
    weight[k - 2] = q->quantum * (q->length + overhead) / q->length;
    frame[k - 2]  = q->length + overhead;
  }
  share_out(6, capacity);
  for (k = 2; k < 8; k++) queues[8 * v + k].rate = give[k - 2];
}

static void solve_site(int s, double overhead)
{
  int child[SERVICES];
  int count = 0;
  int v;
  int i;

  for (v = 0; v < SERVICES; v++) {
    if (services[v].parent == s) child[count++] = v;
  }
  for (i = 0; i < count; i++) {
    const node_t *n = &services[child[i]];
    demand[i] = n->demand;
    cir[i]    = n->cir;
    pir[i]    = n->pir;
    weight[i] = n->quantum * (n->length + overhead) / n->length;
    frame[i]  = n->length + overhead;
  }
  share_out(count, sites[s].rate);
  for (i = 0; i < count; i++) services[child[i]].rate = give[i];
  for (i = 0; i < count; i++) solve_service(child[i]);
}

static void solve_port(int p)
{
  double overhead = ports[p].overhead;
  int    child[SITES];
  int    count    = 0;
  int    s;
  int    i;

  for (s = 0; s < SITES; s++) {
    if (sites[s].parent == p) child[count++] = s;
  }
  for (i = 0; i < count; i++) {
    const node_t *n = &sites[child[i]];
    demand[i] = n->demand;
    cir[i]    = n->cir;
    pir[i]    = n->pir;
    weight[i] = n->quantum * (n->length + overhead) / n->length;
    frame[i]  = n->length + overhead;
  }
  share_out(count, ports[p].capacity);
  ports[p].rate = 0;
  for (i = 0; i < count; i++) {
    sites[child[i]].rate = give[i];
    ports[p].rate += give[i];
  }
  for (i = 0; i < count; i++) solve_site(child[i], overhead);
}

// Mean frame length of a node from its children's rates, or the plain mean
// of its children with demand while it carries nothing
static void mean_lengths(void)
{
  static double bytes[SITES];
  static double frames[SITES];
  static double plain[SITES];
  static int    members[SITES];
  int           v;
  int           s;
  int           k;

  memset(bytes, 0, sizeof(bytes));
  memset(frames, 0, sizeof(frames));
  memset(plain, 0, sizeof(plain));
  memset(members, 0, sizeof(members));
  for (v = 0; v < SERVICES; v++) {
    double overhead = service_overhead(v);
    double rate     = 0;
    double count    = 0;
    double sum      = 0;
    int    with     = 0;
    for (k = 0; k < 8; k++) {
      const queue_t *q = &queues[8 * v + k];
      rate  += q->rate;
      count += q->rate / (q->length + overhead);
      if (q->demand > 0) {
        sum += q->length;
        with++;
      }
    }
    if (count > TINY) services[v].length = rate / count - overhead;
    else if (with) services[v].length = sum / with;
    else services[v].length = 64;
    s = services[v].parent;
    if (s >= 0 && s < SITES) {
      bytes[s]  += services[v].rate;
      frames[s] += services[v].rate / (services[v].length + overhead);
      if (services[v].demand > 0) {
        plain[s] += services[v].length;
        members[s]++;
      }
    }
  }
  for (s = 0; s < SITES; s++) {
    int    p        = sites[s].parent;
    double overhead = (p >= 0 && p < PORTS) ? ports[p].overhead : 20;
    if (frames[s] > TINY) sites[s].length = bytes[s] / frames[s] - overhead;
    else if (members[s]) sites[s].length = plain[s] / members[s];
    else sites[s].length = 64;
  }
}

void bqt_shares_solve(void)
{
  int round;
  int p;

  demands();
  for (round = 0; round < ROUNDS; round++) {
    mean_lengths();
    for (p = 0; p < PORTS; p++) solve_port(p);
  }
}

double bqt_shares_rate(int level, int index)
{
  switch (level) {
    case BQT_SHARES_PORT:    return (index >= 0 && index < PORTS) ? ports[index].rate : 0;
    case BQT_SHARES_SITE:    return (index >= 0 && index < SITES) ? sites[index].rate : 0;
    case BQT_SHARES_SERVICE: return (index >= 0 && index < SERVICES) ? services[index].rate : 0;
    case BQT_SHARES_QUEUE:   return (index >= 0 && index < QUEUES) ? queues[index].rate : 0;
    default:                 return 0;
  }
}
