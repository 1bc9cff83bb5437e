// ============================================================================
// bqt_cls_model.c
// Classifier transaction-level reference model
// ============================================================================

#include "bqt_cls_model.h"

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

// ============================================================================
// Sizes and constants
// ============================================================================

#define MAX_PORTS      16u
#define MAX_SERVICES   1024u
#define MAX_POLICERS   (8u * MAX_SERVICES)
#define MAX_ENTRIES    4096u
#define MAX_PROFILES   256u
#define MAX_MAPS       16u
#define COS_ENTRIES    128u
#define DSCP_WORDS     8u
#define HDR_BYTES      128u
#define RATE_FRAC      26u
#define LEN_MAX        16383u
#define RUNT_BYTES     14u
#define BURST_MASK     0x1FFFFFu
#define KEY_MASK       0x3FFFFFFFu
#define CRC_POLY       0x233u
#define CRC_W          10u
#define KEY_W          30u
#define PORT_COUNTERS  9u
#define COLORS         3u

#define REASON_KEPT    0u
#define REASON_ERROR   1u
#define REASON_LONG    2u
#define REASON_KEEP    3u
#define REASON_RUNT    4u
#define REASON_MISS    5u
#define REASON_SERVICE 6u
#define REASON_RED     7u

#define GREEN  0u
#define YELLOW 1u
#define RED    2u

#define TRUST_PCP  1u
#define TRUST_DSCP 2u
#define TRUST_MPLS 3u

#define ID_VALUE 0x42514301u

// ============================================================================
// State
// ============================================================================

typedef struct {
  uint32_t ports;
  uint32_t services;
  uint32_t sets;
  uint32_t profiles;
  uint32_t maps;
  uint32_t buffer_beats;
  uint32_t records;
  uint32_t max_frame;
} sizes_t;

typedef struct {
  uint32_t cir;
  uint32_t pir;
  uint32_t cbs;
  uint32_t pbs;
  int32_t adjust;
} profile_t;

// Tokens are bytes x 2^26. The stamp is a testbench time, because every
// sweep fill between two frames composes into one fill (same profile).
typedef struct {
  uint64_t committed;
  uint64_t peak;
  uint32_t stamp;
  uint32_t profile;
} policer_t;

typedef struct {
  uint32_t valid;
  uint32_t key;
  uint32_t service;
} entry_t;

typedef struct {
  sizes_t size;

  uint32_t port_ctrl[MAX_PORTS];
  uint32_t port_dscp[MAX_PORTS][DSCP_WORDS];
  uint8_t cos[MAX_MAPS][COS_ENTRIES];
  uint32_t service[MAX_SERVICES];
  entry_t flow[MAX_ENTRIES];
  uint32_t flow_stage;

  profile_t profile[MAX_PROFILES];
  profile_t profile_stage;
  policer_t class_pol[MAX_POLICERS];
  policer_t service_pol[MAX_SERVICES];
  uint32_t level_c;
  uint32_t level_p;

  uint32_t port_count[MAX_PORTS][PORT_COUNTERS];
  uint32_t svc_frames[MAX_SERVICES][COLORS];
  uint64_t svc_bytes[MAX_SERVICES][COLORS];
  uint32_t capture;

  uint32_t scratch;
  uint32_t now;

  uint8_t hdr[HDR_BYTES];
  uint32_t length;
} state_t;

static state_t model;
static int model_ready;

static state_t **snapshots;
static unsigned snapshot_count;

static const sizes_t size_full = {16u, 1024u, 1024u, 256u, 16u, 256u, 128u, 9216u};
static const sizes_t size_reduced = {4u, 16u, 16u, 8u, 4u, 64u, 16u, 2048u};

static void ensure_ready(void)
{
  if (!model_ready) bqt_cls_model_reset(1u);
}

// ============================================================================
// Reset
// ============================================================================

static void reset_sized(const sizes_t *size)
{
  uint32_t scratch = model.scratch;

  memset(&model, 0, sizeof model);
  model.size = *size;
  model.scratch = scratch;
  model_ready = 1;
}

void bqt_cls_model_reset(unsigned int full_size)
{
  reset_sized(full_size ? &size_full : &size_reduced);
}

static int power_of_two(uint32_t value, uint32_t most)
{
  return value >= 2u && value <= most && (value & (value - 1u)) == 0u;
}

// The tables are indexed by whole fields, so each count is a power of two
// that its field can name. The buffer must hold a frame of maximum length.
int bqt_cls_model_configure(unsigned int ports, unsigned int services, unsigned int sets,
                            unsigned int profiles, unsigned int maps, unsigned int buffer_beats,
                            unsigned int records, unsigned int max_frame)
{
  sizes_t size;

  if (!power_of_two(ports, MAX_PORTS) || !power_of_two(services, MAX_SERVICES) ||
      !power_of_two(sets, MAX_ENTRIES / 4u) || !power_of_two(profiles, MAX_PROFILES) ||
      !power_of_two(maps, MAX_MAPS))
    return -1;
  if (max_frame < RUNT_BYTES || max_frame > LEN_MAX || buffer_beats < (max_frame + 63u) / 64u ||
      records == 0u || records > buffer_beats)
    return -1;

  size.ports = ports;
  size.services = services;
  size.sets = sets;
  size.profiles = profiles;
  size.maps = maps;
  size.buffer_beats = buffer_beats;
  size.records = records;
  size.max_frame = max_frame;
  reset_sized(&size);
  return 0;
}

// ============================================================================
// Register decode
// ============================================================================

typedef enum {
  REG_NONE,
  REG_ID,
  REG_STATUS,
  REG_SCRATCH,
  REG_PORT_COUNT,
  REG_PORT_CTRL,
  REG_PORT_DSCP,
  REG_COS,
  REG_SERVICE,
  REG_FLOW_SERVICE,
  REG_FLOW_KEY,
  REG_PROF_CIR,
  REG_PROF_PIR,
  REG_PROF_CBS,
  REG_PROF_PBS,
  REG_LEVEL_C,
  REG_LEVEL_P,
  REG_SPOLICER,
  REG_CPOLICER,
  REG_SVC_FRAMES,
  REG_SVC_BYTES_LO,
  REG_SVC_BYTES_HI
} reg_kind_t;

typedef struct {
  reg_kind_t kind;
  uint32_t index;
  uint32_t sub;
} reg_t;

// Offset inside a table of count entries of stride bytes, from base
static int in_table(uint32_t offset, uint32_t base, uint32_t stride, uint32_t count,
                    uint32_t *index, uint32_t *inside)
{
  if (offset < base || offset >= base + stride * count) return 0;
  *index = (offset - base) / stride;
  *inside = (offset - base) % stride;
  return 1;
}

static reg_t decode_global(uint32_t offset)
{
  reg_t reg = {REG_NONE, 0u, 0u};
  uint32_t inside;

  if (offset == 0x0000u) reg.kind = REG_ID;
  else if (offset == 0x0004u) reg.kind = REG_STATUS;
  else if (offset == 0x0008u) reg.kind = REG_SCRATCH;
  else if (in_table(offset, 0x0100u, 64u, model.size.ports, &reg.index, &inside) &&
           inside / 4u < PORT_COUNTERS) {
    reg.kind = REG_PORT_COUNT;
    reg.sub = inside / 4u;
  }
  return reg;
}

static reg_t decode_lookup(uint32_t offset)
{
  reg_t reg = {REG_NONE, 0u, 0u};
  uint32_t entries = model.size.sets * 4u;
  uint32_t inside;

  if (in_table(offset, 0x0000u, 4u, model.size.ports, &reg.index, &inside)) {
    reg.kind = REG_PORT_CTRL;
  } else if (in_table(offset, 0x0400u, 32u, model.size.ports, &reg.index, &inside)) {
    reg.kind = REG_PORT_DSCP;
    reg.sub = inside / 4u;
  } else if (in_table(offset, 0x2000u, 512u, model.size.maps, &reg.index, &inside)) {
    reg.kind = REG_COS;
    reg.sub = inside / 4u;
  } else if (in_table(offset, 0x6000u, 4u, model.size.services, &reg.index, &inside)) {
    reg.kind = REG_SERVICE;
  } else if (in_table(offset, 0x8000u, 8u, entries, &reg.index, &inside)) {
    reg.kind = inside == 0u ? REG_FLOW_SERVICE : REG_FLOW_KEY;
  }
  return reg;
}

static reg_t decode_police(uint32_t offset)
{
  static const reg_kind_t words[4] = {REG_PROF_CIR, REG_PROF_PIR, REG_PROF_CBS, REG_PROF_PBS};
  reg_t reg = {REG_NONE, 0u, 0u};
  uint32_t policers = 8u * model.size.services;
  uint32_t inside;

  if (in_table(offset, 0x0000u, 16u, model.size.profiles, &reg.index, &inside)) {
    reg.kind = words[inside / 4u];
  } else if (offset == 0x2000u) {
    reg.kind = REG_LEVEL_C;
  } else if (offset == 0x2004u) {
    reg.kind = REG_LEVEL_P;
  } else if (in_table(offset, 0x4000u, 4u, model.size.services, &reg.index, &inside)) {
    reg.kind = REG_SPOLICER;
  } else if (in_table(offset, 0x8000u, 4u, policers, &reg.index, &inside)) {
    reg.kind = REG_CPOLICER;
  }
  return reg;
}

static reg_t decode_svc_count(uint32_t offset)
{
  reg_t reg = {REG_NONE, 0u, 0u};
  uint32_t inside;

  if (!in_table(offset, 0x0000u, 64u, model.size.services, &reg.index, &inside)) return reg;
  if (inside < 0x0Cu) {
    reg.kind = REG_SVC_FRAMES;
    reg.sub = inside / 4u;
  } else if (inside >= 0x10u && inside < 0x28u) {
    reg.kind = (inside & 4u) ? REG_SVC_BYTES_HI : REG_SVC_BYTES_LO;
    reg.sub = (inside - 0x10u) / 8u;
  }
  return reg;
}

static reg_t decode(uint32_t addr)
{
  reg_t none = {REG_NONE, 0u, 0u};
  uint32_t offset = addr & 0xFFFFu;

  if ((addr & 3u) != 0u || addr >= 0x100000u) return none;
  switch (addr >> 16) {
    case 0u: return decode_global(offset);
    case 1u: return decode_lookup(offset);
    case 2u: return decode_police(offset);
    case 3u: return decode_svc_count(offset);
    default: return none;
  }
}

// ============================================================================
// Register writes
// ============================================================================

// A field naming a table entry keeps the bits of the table's index
static uint32_t index_mask(uint32_t entries)
{
  return entries - 1u;
}

static uint64_t burst_tokens(uint32_t burst)
{
  return (uint64_t)burst << RATE_FRAC;
}

static void write_policer(policer_t *pol, uint32_t data)
{
  const profile_t *prof;

  pol->profile = data & index_mask(model.size.profiles);
  prof = &model.profile[pol->profile];
  pol->committed = pol->profile ? burst_tokens(prof->cbs) : 0u;
  pol->peak = pol->profile ? burst_tokens(prof->pbs) : 0u;
  pol->stamp = model.now;
}

void bqt_cls_model_write(unsigned int addr, unsigned int data)
{
  reg_t reg;
  entry_t *entry;
  uint32_t cos_keep;

  ensure_ready();
  reg = decode(addr);
  switch (reg.kind) {
    case REG_SCRATCH:
      model.scratch = data;
      break;
    case REG_PORT_COUNT:
      model.port_count[reg.index][reg.sub] = 0u;
      break;
    case REG_PORT_CTRL:
      model.port_ctrl[reg.index] = data & (0x7Fu | (index_mask(model.size.services) << 16));
      break;
    case REG_PORT_DSCP:
      model.port_dscp[reg.index][reg.sub] = data & 0x77777777u;
      break;
    case REG_COS:
      model.cos[reg.index][reg.sub] = (uint8_t)(data & 0x1Fu);
      break;
    case REG_SERVICE:
      cos_keep = index_mask(model.size.maps) << 3;
      model.service[reg.index] = data & ~(0x78u & ~cos_keep);
      break;
    case REG_FLOW_SERVICE:
      model.flow_stage = data & index_mask(model.size.services);
      break;
    case REG_FLOW_KEY:
      entry = &model.flow[reg.index];
      entry->valid = data >> 31;
      entry->key = data & KEY_MASK;
      entry->service = model.flow_stage;
      break;
    case REG_PROF_CIR:
      model.profile_stage.cir = data;
      break;
    case REG_PROF_PIR:
      model.profile_stage.pir = data;
      break;
    case REG_PROF_CBS:
      model.profile_stage.cbs = data & BURST_MASK;
      break;
    case REG_PROF_PBS:
      model.profile[reg.index] = model.profile_stage;
      model.profile[reg.index].pbs = data & BURST_MASK;
      model.profile[reg.index].adjust = (int32_t)(int8_t)(uint8_t)(data >> 24);
      break;
    case REG_SPOLICER:
      write_policer(&model.service_pol[reg.index], data);
      break;
    case REG_CPOLICER:
      write_policer(&model.class_pol[reg.index], data);
      break;
    case REG_SVC_FRAMES:
      model.svc_frames[reg.index][reg.sub] = 0u;
      break;
    case REG_SVC_BYTES_LO:
      model.svc_bytes[reg.index][reg.sub] = 0u;
      break;
    default:
      break;
  }
}

// ============================================================================
// Register reads
// ============================================================================

static uint32_t read_policer(const policer_t *pol)
{
  model.level_c = (uint32_t)(pol->committed >> RATE_FRAC);
  model.level_p = (uint32_t)(pol->peak >> RATE_FRAC);
  return pol->profile;
}

int bqt_cls_model_read(unsigned int addr, unsigned int *data)
{
  reg_t reg;
  const profile_t *prof;
  const entry_t *entry;
  uint64_t bytes;
  int outcome = BQT_CLS_READ_EXACT;

  ensure_ready();
  reg = decode(addr);
  prof = &model.profile[reg.index % MAX_PROFILES];
  entry = &model.flow[reg.index % MAX_ENTRIES];
  *data = 0u;
  switch (reg.kind) {
    case REG_NONE:
      return BQT_CLS_READ_UNMAPPED;
    case REG_ID:
      *data = ID_VALUE;
      break;
    case REG_STATUS:
      *data = 1u;
      break;
    case REG_SCRATCH:
      *data = model.scratch;
      break;
    case REG_PORT_COUNT:
      *data = model.port_count[reg.index][reg.sub];
      model.capture = 0u;
      break;
    case REG_PORT_CTRL:
      *data = model.port_ctrl[reg.index];
      break;
    case REG_PORT_DSCP:
      *data = model.port_dscp[reg.index][reg.sub];
      break;
    case REG_COS:
      *data = model.cos[reg.index][reg.sub];
      break;
    case REG_SERVICE:
      *data = model.service[reg.index];
      break;
    case REG_FLOW_SERVICE:
      *data = entry->service;
      break;
    case REG_FLOW_KEY:
      *data = (entry->valid << 31) | entry->key;
      break;
    case REG_PROF_CIR:
      *data = prof->cir;
      break;
    case REG_PROF_PIR:
      *data = prof->pir;
      break;
    case REG_PROF_CBS:
      *data = prof->cbs;
      break;
    case REG_PROF_PBS:
      *data = prof->pbs | (((uint32_t)prof->adjust & 0xFFu) << 24);
      break;
    case REG_LEVEL_C:
      *data = model.level_c;
      outcome = BQT_CLS_READ_RANGE;
      break;
    case REG_LEVEL_P:
      *data = model.level_p;
      outcome = BQT_CLS_READ_RANGE;
      break;
    case REG_SPOLICER:
      *data = read_policer(&model.service_pol[reg.index]);
      break;
    case REG_CPOLICER:
      *data = read_policer(&model.class_pol[reg.index]);
      break;
    case REG_SVC_FRAMES:
      *data = model.svc_frames[reg.index][reg.sub];
      model.capture = 0u;
      break;
    case REG_SVC_BYTES_LO:
      bytes = model.svc_bytes[reg.index][reg.sub];
      *data = (uint32_t)bytes;
      model.capture = (uint32_t)(bytes >> 32) & 0xFFFFu;
      break;
    case REG_SVC_BYTES_HI:
      *data = model.capture;
      break;
  }
  return outcome;
}

// ============================================================================
// Parsing
// ============================================================================

typedef struct {
  int outer_tag;
  uint32_t pcp;
  uint32_t dei;
  uint32_t outer_vid;
  int inner_tag;
  uint32_t inner_vid;
  int ip;
  int ipv4;
  int ipv6;
  uint32_t dscp;
  int mpls;
  uint32_t tc;
  int ptp;
  uint32_t ptp_type;
} fields_t;

static uint32_t be16(const uint8_t *bytes)
{
  return ((uint32_t)bytes[0] << 8) | bytes[1];
}

static int is_tpid(uint32_t type)
{
  return type == 0x8100u || type == 0x88A8u || type == 0x9100u;
}

static int is_ptp_port(uint32_t port)
{
  return port == 319u || port == 320u;
}

// UDP to a PTP port, header at udp, PTP byte at udp + 8
static void parse_udp(const uint8_t *hdr, uint32_t present, uint32_t udp, fields_t *fields)
{
  uint32_t ptp_at = udp + 8u;

  if (ptp_at < present && is_ptp_port(be16(hdr + udp + 2u))) {
    fields->ptp = 1;
    fields->ptp_type = hdr[ptp_at] & 0xFu;
  }
}

static void parse_l3(const uint8_t *hdr, uint32_t present, uint32_t type, uint32_t l3,
                     fields_t *fields)
{
  uint32_t version;
  uint32_t ihl;
  int unfragmented;

  if (type == 0x8847u || type == 0x8848u) {
    if (l3 + 3u < present) {
      fields->mpls = 1;
      fields->tc = (hdr[l3 + 2u] >> 1) & 7u;
    }
    return;
  }
  if (type == 0x88F7u) {
    if (l3 < present) {
      fields->ptp = 1;
      fields->ptp_type = hdr[l3] & 0xFu;
    }
    return;
  }
  if (l3 + 1u >= present) return;
  version = hdr[l3] >> 4;
  ihl = hdr[l3] & 0xFu;

  if (type == 0x0800u && version == 4u && ihl >= 5u) {
    fields->ip = 1;
    fields->ipv4 = 1;
    fields->dscp = hdr[l3 + 1u] >> 2;
    unfragmented = (hdr[l3 + 6u] & 0x3Fu) == 0u && hdr[l3 + 7u] == 0u;
    if (l3 + 4u * ihl + 8u < present && hdr[l3 + 9u] == 17u && unfragmented)
      parse_udp(hdr, present, l3 + 4u * ihl, fields);
  } else if (type == 0x86DDu && version == 6u) {
    fields->ip = 1;
    fields->ipv6 = 1;
    fields->dscp = ((hdr[l3] & 0xFu) << 2) | (hdr[l3 + 1u] >> 6);
    if (l3 + 48u < present && hdr[l3 + 6u] == 17u) parse_udp(hdr, present, l3 + 40u, fields);
  }
}

static void parse(const uint8_t *hdr, uint32_t length, fields_t *fields)
{
  uint32_t present = length < HDR_BYTES ? length : HDR_BYTES;
  uint32_t type_at = 12u;
  uint32_t tci;

  memset(fields, 0, sizeof *fields);

  // Tags
  if (15u < present && is_tpid(be16(hdr + 12u))) {
    tci = be16(hdr + 14u);
    fields->outer_tag = 1;
    fields->pcp = tci >> 13;
    fields->dei = (tci >> 12) & 1u;
    fields->outer_vid = tci & 0xFFFu;
    type_at = 16u;
    if (19u < present && is_tpid(be16(hdr + 16u))) {
      fields->inner_tag = 1;
      fields->inner_vid = be16(hdr + 18u) & 0xFFFu;
      type_at = 20u;
    }
  }

  // EtherType and L3
  if (type_at + 1u < present) parse_l3(hdr, present, be16(hdr + type_at), type_at + 2u, fields);
}

// ============================================================================
// Lookup
// ============================================================================

// Bit-serial CRC-10, generator 0x233, zero start, key bit 29 first
static uint32_t flow_set(uint32_t key)
{
  uint32_t crc = 0u;
  int bit;

  for (bit = (int)KEY_W - 1; bit >= 0; bit--) {
    uint32_t feedback = ((crc >> (CRC_W - 1u)) ^ (key >> bit)) & 1u;
    crc = (crc << 1) & ((1u << CRC_W) - 1u);
    if (feedback) crc ^= CRC_POLY;
  }
  return crc & index_mask(model.size.sets);
}

static uint32_t lookup_key(uint32_t ctrl, uint32_t port, const fields_t *fields)
{
  uint32_t mode = ctrl & 3u;
  uint32_t outer = 0u;
  uint32_t inner = 0u;

  if (mode == 3u) mode = 2u;
  if (mode >= 1u && fields->outer_tag) outer = fields->outer_vid;
  if (mode == 2u && fields->inner_tag) inner = fields->inner_vid;
  return (mode << 28) | ((port & 0xFu) << 24) | (outer << 12) | inner;
}

// Returns 0 on a miss
static int flow_hit(uint32_t key, uint32_t *service)
{
  uint32_t set = flow_set(key);
  uint32_t way;

  for (way = 0u; way < 4u; way++) {
    const entry_t *entry = &model.flow[4u * set + way];
    if (entry->valid && entry->key == key) {
      *service = entry->service;
      return 1;
    }
  }
  return 0;
}

// CoS map entry of the trusted field, or -1 for the default class
static int cos_index(uint32_t trust, const fields_t *fields)
{
  if (trust == TRUST_MPLS && fields->mpls) return (int)(80u + fields->tc);
  if (trust >= TRUST_DSCP && fields->ip) return (int)(16u + fields->dscp);
  if (trust >= TRUST_PCP && fields->outer_tag) return (int)(2u * fields->pcp + fields->dei);
  return -1;
}

static uint32_t pfc_prio(uint32_t port_index, const fields_t *fields)
{
  uint32_t ctrl = model.port_ctrl[port_index];
  uint32_t word;

  if (ctrl & 8u) {
    if (!fields->ip) return (ctrl >> 4) & 7u;
    word = model.port_dscp[port_index][fields->dscp >> 3];
    return (word >> (4u * (fields->dscp & 7u))) & 7u;
  }
  return fields->outer_tag ? fields->pcp : (ctrl >> 4) & 7u;
}

// ============================================================================
// Policing
// ============================================================================

__extension__ typedef unsigned __int128 wide_t;

static uint64_t fill_bucket(uint64_t tokens, uint32_t rate, uint32_t elapsed, uint64_t cap)
{
  wide_t sum = (wide_t)tokens + (wide_t)rate * elapsed;

  return sum < cap ? (uint64_t)sum : cap;
}

static uint32_t counted_length(uint32_t length, int32_t adjust)
{
  int32_t counted = (int32_t)length + adjust;

  if (counted < 0) return 0u;
  return counted > (int32_t)LEN_MAX ? LEN_MAX : (uint32_t)counted;
}

// Fill to time and give the level's color, green for profile 0
static uint32_t level_color(policer_t *pol, uint32_t time, uint32_t length, uint64_t *need)
{
  const profile_t *prof = &model.profile[pol->profile];
  uint32_t elapsed = time - pol->stamp;

  *need = 0u;
  if (pol->profile == 0u) return GREEN;
  pol->committed = fill_bucket(pol->committed, prof->cir, elapsed, burst_tokens(prof->cbs));
  pol->peak = fill_bucket(pol->peak, prof->pir, elapsed, burst_tokens(prof->pbs));
  pol->stamp = time;
  *need = (uint64_t)counted_length(length, prof->adjust) << RATE_FRAC;
  if (pol->peak < *need) return RED;
  if (pol->committed < *need) return YELLOW;
  return GREEN;
}

static void charge(policer_t *pol, uint32_t color, uint64_t need)
{
  if (pol->profile == 0u || color == RED) return;
  if (color == GREEN) pol->committed -= need;
  pol->peak -= need;
}

static uint32_t worse(uint32_t a, uint32_t b)
{
  return a > b ? a : b;
}

// ============================================================================
// Frames
// ============================================================================

void bqt_cls_model_byte(unsigned char value)
{
  ensure_ready();
  if (model.length < HDR_BYTES) model.hdr[model.length] = value;
  if (model.length < UINT32_MAX) model.length++;
}

static uint32_t flag_reason(unsigned mac_error, unsigned too_long, unsigned keep_error,
                            unsigned runt)
{
  if (mac_error) return REASON_ERROR;
  if (too_long) return REASON_LONG;
  if (keep_error) return REASON_KEEP;
  if (runt) return REASON_RUNT;
  return REASON_KEPT;
}

static uint32_t early_reason(uint32_t length, unsigned keep_error, unsigned mac_error)
{
  return flag_reason(mac_error, length > model.size.max_frame, keep_error, length < RUNT_BYTES);
}

static void count_service(uint32_t service, uint32_t color, uint32_t length)
{
  model.svc_frames[service][color]++;
  model.svc_bytes[service][color] = (model.svc_bytes[service][color] + length) & 0xFFFFFFFFFFFFull;
}

// Two levels, charged by the final color
static uint32_t police(uint32_t service, uint32_t class_id, uint32_t initial, uint32_t color_aware,
                       uint32_t red_drop, uint32_t length, uint32_t time, uint32_t *color)
{
  policer_t *class_pol = &model.class_pol[8u * service + class_id];
  policer_t *service_pol = &model.service_pol[service];
  uint64_t class_need;
  uint64_t service_need;
  uint32_t final_color;

  final_color = worse(level_color(class_pol, time, length, &class_need),
                      level_color(service_pol, time, length, &service_need));
  if (color_aware) final_color = worse(final_color, initial);
  charge(class_pol, final_color, class_need);
  charge(service_pol, final_color, service_need);
  count_service(service, final_color, length);

  *color = final_color;
  if (final_color == RED && red_drop) return REASON_RED;
  return REASON_KEPT;
}

static uint32_t decide(uint32_t port, uint32_t time, uint32_t reason, uint32_t *qid,
                       uint32_t *prio, uint32_t *color)
{
  uint32_t port_index = port & index_mask(model.size.ports);
  uint32_t ctrl = model.port_ctrl[port_index];
  uint32_t length = model.length;
  uint32_t service = 0u;
  uint32_t record;
  uint32_t class_id;
  uint32_t initial = GREEN;
  fields_t fields;
  int map_index;

  parse(model.hdr, length, &fields);

  // Service
  if (!flow_hit(lookup_key(ctrl, port, &fields), &service)) {
    if ((ctrl & 4u) && reason == REASON_KEPT) reason = REASON_MISS;
    service = (ctrl >> 16) & index_mask(model.size.services);
  }
  record = model.service[service];
  if (!(record & 1u) && reason == REASON_KEPT) reason = REASON_SERVICE;
  if (reason != REASON_KEPT) return reason;

  // Class, initial color and priority
  class_id = (record >> 9) & 7u;
  map_index = cos_index((record >> 1) & 3u, &fields);
  if (map_index >= 0) {
    uint8_t entry = model.cos[((record >> 3) & 0xFu) % MAX_MAPS][map_index];
    class_id = entry & 7u;
    initial = (entry >> 3) == 3u ? RED : entry >> 3u;
  }
  *prio = pfc_prio(port_index, &fields);

  // Express
  if (fields.ptp && ((record >> (16u + fields.ptp_type)) & 1u)) {
    *qid = 8u * model.size.services + ((record >> 12) & 0xFu);
    *color = GREEN;
    count_service(service, GREEN, length);
    return REASON_KEPT;
  }

  *qid = 8u * service + class_id;
  return police(service, class_id, initial, (record >> 7) & 1u, (record >> 8) & 1u, length, time,
                color);
}

int bqt_cls_model_frame(unsigned int port, unsigned int time, unsigned int keep_error,
                        unsigned int mac_error, unsigned int *qid, unsigned int *prio,
                        unsigned int *color)
{
  uint32_t reason;
  uint32_t counter_port;

  ensure_ready();
  *qid = 0u;
  *prio = 0u;
  *color = GREEN;
  model.now = time;

  reason = early_reason(model.length, keep_error, mac_error);
  reason = decide(port, time, reason, qid, prio, color);

  counter_port = port & index_mask(model.size.ports);
  model.port_count[counter_port][0]++;
  model.port_count[counter_port][reason == REASON_KEPT ? 1u : 1u + reason]++;

  model.length = 0u;
  memset(model.hdr, 0, sizeof model.hdr);
  return (int)reason;
}

// ============================================================================
// Unit steps
// ============================================================================

void bqt_cls_model_parse(const unsigned int *header, unsigned int length, unsigned int *outer_tag,
                         unsigned int *pcp, unsigned int *dei, unsigned int *outer_vid,
                         unsigned int *inner_tag, unsigned int *inner_vid, unsigned int *ipv4,
                         unsigned int *ipv6, unsigned int *dscp, unsigned int *mpls,
                         unsigned int *tc, unsigned int *ptp, unsigned int *ptp_type)
{
  uint8_t bytes[HDR_BYTES];
  fields_t fields;
  uint32_t at;

  for (at = 0u; at < HDR_BYTES; at++) bytes[at] = (uint8_t)(header[at / 4u] >> (8u * (at % 4u)));
  parse(bytes, length, &fields);

  *outer_tag = (unsigned int)fields.outer_tag;
  *pcp = fields.pcp;
  *dei = fields.dei;
  *outer_vid = fields.outer_vid;
  *inner_tag = (unsigned int)fields.inner_tag;
  *inner_vid = fields.inner_vid;
  *ipv4 = (unsigned int)fields.ipv4;
  *ipv6 = (unsigned int)fields.ipv6;
  *dscp = fields.dscp;
  *mpls = (unsigned int)fields.mpls;
  *tc = fields.tc;
  *ptp = (unsigned int)fields.ptp;
  *ptp_type = fields.ptp_type;
}

int bqt_cls_model_police(unsigned int port, unsigned int time, unsigned int mac_error,
                         unsigned int too_long, unsigned int keep_error, unsigned int runt,
                         unsigned int miss_drop, unsigned int service_off, unsigned int service,
                         unsigned int class_id, unsigned int initial, unsigned int color_aware,
                         unsigned int red_drop, unsigned int express, unsigned int length,
                         unsigned int *color)
{
  uint32_t reason;
  uint32_t counter_port;

  ensure_ready();
  *color = GREEN;
  model.now = time;
  service &= index_mask(model.size.services);
  class_id &= 7u;
  if (initial > RED) initial = RED;

  reason = flag_reason(mac_error, too_long, keep_error, runt);
  if (miss_drop && reason == REASON_KEPT) reason = REASON_MISS;
  if (service_off && reason == REASON_KEPT) reason = REASON_SERVICE;
  if (reason == REASON_KEPT && express) {
    count_service(service, GREEN, length);
  } else if (reason == REASON_KEPT) {
    reason = police(service, class_id, initial, color_aware, red_drop, length, time, color);
  }

  counter_port = port & index_mask(model.size.ports);
  model.port_count[counter_port][0]++;
  model.port_count[counter_port][reason == REASON_KEPT ? 1u : 1u + reason]++;
  return (int)reason;
}

void bqt_cls_model_levels_at(unsigned int level, unsigned int index, unsigned int time,
                             unsigned long long *committed, unsigned long long *peak)
{
  policer_t pol;
  uint64_t need;

  ensure_ready();
  if (level == 0u) pol = model.class_pol[index % MAX_POLICERS];
  else pol = model.service_pol[index % MAX_SERVICES];
  (void)level_color(&pol, time, 0u, &need);
  *committed = pol.committed >> RATE_FRAC;
  *peak = pol.peak >> RATE_FRAC;
}

// ============================================================================
// Debug and snapshots
// ============================================================================

void bqt_cls_model_levels(unsigned int level, unsigned int index, unsigned long long *committed,
                          unsigned long long *peak)
{
  const policer_t *pol;

  ensure_ready();
  if (level == 0u) pol = &model.class_pol[index % MAX_POLICERS];
  else pol = &model.service_pol[index % MAX_SERVICES];
  *committed = pol->committed >> RATE_FRAC;
  *peak = pol->peak >> RATE_FRAC;
}

int bqt_cls_model_save(void)
{
  state_t **grown = (state_t **)realloc(snapshots, (snapshot_count + 1u) * sizeof *snapshots);
  state_t *copy = (state_t *)malloc(sizeof *copy);

  if (grown == NULL || copy == NULL) abort();
  ensure_ready();
  snapshots = grown;
  *copy = model;
  snapshots[snapshot_count] = copy;
  return (int)snapshot_count++;
}

void bqt_cls_model_restore(unsigned int handle)
{
  if (handle >= snapshot_count) abort();
  model = *snapshots[handle];
}
