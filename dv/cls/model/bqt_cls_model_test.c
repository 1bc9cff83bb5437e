// ============================================================================
// bqt_cls_model_test.c
// Self-test of the classifier reference model
// ============================================================================

#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "bqt_cls_model.h"
#include "bqt_cls_regs.h"

static int failures;
static int checks;

#define CHECK(cond, ...)                                   \
  do {                                                     \
    checks++;                                              \
    if (!(cond)) {                                         \
      failures++;                                          \
      if (failures <= 20) {                                \
        printf("FAIL %s:%d: ", __func__, __LINE__);        \
        printf(__VA_ARGS__);                               \
        printf("\n");                                      \
      }                                                    \
    }                                                      \
  } while (0)

// ============================================================================
// Helpers
// ============================================================================

static uint32_t random_state = 0x2468ACE1u;

static uint32_t next_random(void)
{
  random_state ^= random_state << 13;
  random_state ^= random_state >> 17;
  random_state ^= random_state << 5;
  return random_state;
}

static uint32_t random_below(uint32_t limit)
{
  return next_random() % limit;
}

// Shift-register CRC-10 of the definition, key bit 29 first
static uint32_t crc_serial(uint32_t key)
{
  uint32_t reg = 0u;
  int bit;

  for (bit = 29; bit >= 0; bit--) {
    uint32_t top = (reg >> 9) & 1u;
    reg = (reg << 1) & 0x3FFu;
    if (top ^ ((key >> bit) & 1u)) reg ^= 0x233u;
  }
  return reg;
}

static void write_profile(uint32_t n, uint32_t cir, uint32_t pir, uint32_t cbs, uint32_t pbs,
                          int adjust)
{
  bqt_cls_model_write(BQT_CLS_PROF_CIR(n), cir);
  bqt_cls_model_write(BQT_CLS_PROF_PIR(n), pir);
  bqt_cls_model_write(BQT_CLS_PROF_CBS(n), cbs);
  bqt_cls_model_write(BQT_CLS_PROF_PBS(n), pbs | ((uint32_t)(adjust & 0xFF) << 24));
}

static void put16(uint8_t *bytes, uint32_t value)
{
  bytes[0] = (uint8_t)(value >> 8);
  bytes[1] = (uint8_t)value;
}

// Untagged or tagged Ethernet frame, zero filled, EtherType after the tags.
// Returns the offset of the L3 header.
static uint32_t ethernet(uint8_t *frame, uint32_t length, int tags, uint32_t outer_tci,
                         uint32_t inner_tci, uint32_t ethertype)
{
  static const uint32_t tpid[2] = {0x8100u, 0x88A8u};
  uint32_t tci[2];
  uint32_t at = 12u;
  int tag;

  tci[0] = outer_tci;
  tci[1] = inner_tci;
  memset(frame, 0, length);
  memset(frame, 0x5A, 12);
  for (tag = 0; tag < tags; tag++) {
    put16(frame + at, tpid[tag]);
    put16(frame + at + 2u, tci[tag]);
    at += 4u;
  }
  put16(frame + at, ethertype);
  return at + 2u;
}

typedef struct {
  int reason;
  unsigned qid;
  unsigned prio;
  unsigned color;
} outcome_t;

static outcome_t send(const uint8_t *frame, uint32_t length, uint32_t port, uint32_t time)
{
  outcome_t out;
  uint32_t i;

  for (i = 0u; i < length; i++) bqt_cls_model_byte(frame[i]);
  out.reason = bqt_cls_model_frame(port, time, 0u, 0u, &out.qid, &out.prio, &out.color);
  return out;
}

// Port 0 sends everything to one enabled service of default class 0
static void one_service_setup(uint32_t service, uint32_t record_bits)
{
  bqt_cls_model_reset(1u);
  bqt_cls_model_write(BQT_CLS_PORT_CTRL(0), service << BQT_CLS_PORT_CTRL_DEFAULT_SVC_SHIFT);
  bqt_cls_model_write(BQT_CLS_SERVICE(service), BQT_CLS_SERVICE_ENABLE_MASK | record_bits);
}

static unsigned long long level(unsigned kind, unsigned index, int peak)
{
  unsigned long long committed;
  unsigned long long peak_level;

  bqt_cls_model_levels(kind, index, &committed, &peak_level);
  return peak ? peak_level : committed;
}

// ============================================================================
// Hash
// ============================================================================

static void test_hash_formulas(void)
{
  uint32_t i;
  uint32_t mismatches = 0u;

  for (i = 0u; i < 30u; i++)
    CHECK(bqt_cls_flow_set(1u << i, 1024u) == crc_serial(1u << i), "single bit %u", i);
  for (i = 0u; i < 1000000u; i++) {
    uint32_t key = next_random() & BQT_CLS_FLOW_KEY_KEY_MASK;
    if (bqt_cls_flow_set(key, 1024u) != crc_serial(key)) mismatches++;
  }
  CHECK(mismatches == 0u, "%u keys of 1,000,000 differ from the serial CRC", mismatches);
}

// A flow entry placed in the set of the serial CRC is hit, and one set away
// is missed
static void test_hash_lookup(void)
{
  uint8_t frame[128];
  uint32_t trial;
  uint32_t service;

  bqt_cls_model_reset(1u);
  for (service = 1u; service < BQT_CLS_NUM_SERVICES; service++)
    bqt_cls_model_write(BQT_CLS_SERVICE(service), 1u | ((service & 7u) << 9));

  for (trial = 0u; trial < 4000u; trial++) {
    uint32_t port = random_below(16u);
    uint32_t mode = random_below(4u);
    int tags = (int)random_below(3u);
    uint32_t outer = random_below(4096u);
    uint32_t inner = random_below(4096u);
    uint32_t key_mode = mode == 3u ? 2u : mode;
    uint32_t key_outer = (key_mode >= 1u && tags >= 1) ? outer : 0u;
    uint32_t key_inner = (key_mode == 2u && tags == 2) ? inner : 0u;
    uint32_t key = BQT_CLS_KEY(key_mode, port, key_outer, key_inner);
    uint32_t set = crc_serial(key);
    uint32_t way = random_below(4u);
    uint32_t entry = BQT_CLS_ENTRY(set, way);
    uint32_t other = BQT_CLS_ENTRY(set ^ 1u, way);
    outcome_t out;

    service = 1u + random_below(BQT_CLS_NUM_SERVICES - 1u);
    bqt_cls_model_write(BQT_CLS_PORT_CTRL(port), mode | BQT_CLS_PORT_CTRL_MISS_DROP_MASK);
    ethernet(frame, 64u, tags, (5u << 13) | outer, inner, 0x0800u);

    bqt_cls_model_write(BQT_CLS_FLOW_SERVICE(entry), service);
    bqt_cls_model_write(BQT_CLS_FLOW_KEY(entry), BQT_CLS_FLOW_KEY_VALID_MASK | key);
    out = send(frame, 64u, port, trial);
    CHECK(out.reason == 0 && out.qid == 8u * service + (service & 7u),
          "key %08x set %u: reason %d qid %u, expected service %u", key, set, out.reason, out.qid,
          service);
    bqt_cls_model_write(BQT_CLS_FLOW_KEY(entry), 0u);

    bqt_cls_model_write(BQT_CLS_FLOW_KEY(other), BQT_CLS_FLOW_KEY_VALID_MASK | key);
    out = send(frame, 64u, port, trial);
    CHECK(out.reason == BQT_CLS_DROP_MISS, "key %08x in the wrong set: reason %d", key,
          out.reason);
    bqt_cls_model_write(BQT_CLS_FLOW_KEY(other), 0u);
  }
}

// A tag counts only with its four bytes: a QinQ frame cut inside a tag loses
// that tag's VID from the key
static void test_cut_tags(void)
{
  static const uint32_t length[4] = {15u, 16u, 19u, 20u};
  static const int expected_service[4] = {-1, 1, 1, 2};
  uint8_t frame[64];
  uint32_t keys[2];
  int i;

  bqt_cls_model_reset(1u);
  bqt_cls_model_write(BQT_CLS_PORT_CTRL(0), BQT_CLS_KEY_MODE_OUTER_INNER |
                                              BQT_CLS_PORT_CTRL_MISS_DROP_MASK);
  keys[0] = BQT_CLS_KEY(2u, 0u, 100u, 0u);
  keys[1] = BQT_CLS_KEY(2u, 0u, 100u, 200u);
  for (i = 0; i < 2; i++) {
    uint32_t entry = BQT_CLS_ENTRY(crc_serial(keys[i]), 0u);
    bqt_cls_model_write(BQT_CLS_SERVICE(1u + (uint32_t)i), 1u);
    bqt_cls_model_write(BQT_CLS_FLOW_SERVICE(entry), 1u + (uint32_t)i);
    bqt_cls_model_write(BQT_CLS_FLOW_KEY(entry), BQT_CLS_FLOW_KEY_VALID_MASK | keys[i]);
  }

  ethernet(frame, sizeof frame, 2, 100u, 200u, 0x0800u);
  for (i = 0; i < 4; i++) {
    outcome_t out = send(frame, length[i], 0u, (uint32_t)i);
    if (expected_service[i] < 0)
      CHECK(out.reason == BQT_CLS_DROP_MISS, "%u bytes: reason %d", length[i], out.reason);
    else
      CHECK(out.reason == 0 && out.qid == 8u * (uint32_t)expected_service[i],
            "%u bytes: reason %d qid %u", length[i], out.reason, out.qid);
  }
}

// ============================================================================
// Colors of one level, computed by hand
// ============================================================================

// Class policer 40 (service 5, class 0) with CIR 1 byte/cycle, PIR 2 bytes/cycle,
// CBS 1,000 and PBS 2,000, full after its write. Frames of 1,000 bytes, then
// one of 1,002 and one of 14:
//   t         C 1000  P 2000  1000 B -> green,  C 0  P 1000
//   t + 1     C 1     P 1002  1000 B -> yellow, C 1  P 2
//   t + 2     C 2     P 4     1000 B -> red,    unchanged
//   t + 1000  C 1000  P 2000  1000 B -> green,  C 0  P 1000 (C equal to B)
//   t + 1001  C 1     P 1002  1002 B -> yellow, C 1  P 0    (P equal to B)
//   t + 1002  C 2     P 2     14 B   -> red,    unchanged
static void test_rfc_by_hand(void)
{
  static const uint32_t offset[6] = {0u, 1u, 2u, 1000u, 1001u, 1002u};
  static const uint32_t length[6] = {1000u, 1000u, 1000u, 1000u, 1002u, 14u};
  static const unsigned expected_color[6] = {0u, 1u, 2u, 0u, 1u, 2u};
  static const unsigned long long expected_c[6] = {0u, 1u, 2u, 0u, 1u, 2u};
  static const unsigned long long expected_p[6] = {1000u, 2u, 4u, 1000u, 0u, 2u};
  uint8_t frame[1002];
  uint32_t start = 0xFFFFFF00u;
  int i;

  one_service_setup(5u, 0u);
  write_profile(1u, 1u << 26, 2u << 26, 1000u, 2000u, 0);
  bqt_cls_model_write(BQT_CLS_CPOLICER(40), 1u);
  CHECK(level(0u, 40u, 0) == 1000u && level(0u, 40u, 1) == 2000u, "policer write fills");

  ethernet(frame, sizeof frame, 0, 0u, 0u, 0x0800u);
  for (i = 0; i < 6; i++) {
    outcome_t out = send(frame, length[i], 0u, start + offset[i]);
    CHECK(out.reason == 0 && out.qid == 40u, "frame %d: reason %d qid %u", i, out.reason, out.qid);
    CHECK(out.color == expected_color[i], "frame %d: color %u, expected %u", i, out.color,
          expected_color[i]);
    CHECK(level(0u, 40u, 0) == expected_c[i] && level(0u, 40u, 1) == expected_p[i],
          "frame %d: levels %llu %llu, expected %llu %llu", i, level(0u, 40u, 0),
          level(0u, 40u, 1), expected_c[i], expected_p[i]);
  }
}

// Half a byte a cycle and frames counted as one byte (14 bytes, adjust -13),
// against plain arithmetic in half bytes
static void test_rfc_fractions(void)
{
  uint8_t frame[14];
  uint64_t committed = 2u * 8u;
  uint64_t peak = 2u * 16u;
  uint32_t time = 1000u;
  int i;

  one_service_setup(9u, 0u);
  write_profile(3u, 1u << 25, 1u << 26, 8u, 16u, -13);
  bqt_cls_model_write(BQT_CLS_CPOLICER(72), 3u);
  ethernet(frame, sizeof frame, 0, 0u, 0u, 0x0800u);

  for (i = 0; i < 3000; i++) {
    uint32_t gap = 1u + random_below(i % 3 == 0 ? 9u : 3u);
    unsigned color;
    outcome_t out;

    time += gap;
    committed = committed + 1u * gap < 16u ? committed + 1u * gap : 16u;
    peak = peak + 2u * gap < 32u ? peak + 2u * gap : 32u;
    if (peak < 2u) {
      color = 2u;
    } else if (committed < 2u) {
      color = 1u;
      peak -= 2u;
    } else {
      color = 0u;
      committed -= 2u;
      peak -= 2u;
    }
    out = send(frame, sizeof frame, 0u, time);
    CHECK(out.color == color, "frame %d at %u: color %u, expected %u", i, time, out.color, color);
    CHECK(level(0u, 72u, 0) == committed / 2u && level(0u, 72u, 1) == peak / 2u,
          "frame %d: levels %llu %llu, expected %llu %llu", i, level(0u, 72u, 0),
          level(0u, 72u, 1), (unsigned long long)(committed / 2u),
          (unsigned long long)(peak / 2u));
  }
}

// A rate 3 units below half a byte a cycle leaves a residue below the byte
// that only exact tokens keep: one frame a slot, each counted one byte, is
// yellow once and then green for 2^26 / 6 slots. Plain arithmetic in token
// units gives the colors.
static void test_fraction_residue(void)
{
  const uint64_t unit_byte = 1ull << 26;
  const uint32_t cir = (1u << 25) - 3u;
  uint8_t frame[14];
  uint64_t committed = 0u;
  uint32_t yellow = 0u;
  uint32_t time = 77u;
  uint32_t i;

  one_service_setup(9u, 0u);
  write_profile(4u, cir, 0xFFFFFFFFu, 2u, 2000u, -13);
  bqt_cls_model_write(BQT_CLS_CPOLICER(72), 4u);
  ethernet(frame, sizeof frame, 0, 0u, 0u, 0x0800u);

  // Two frames at one time empty the committed bucket exactly
  send(frame, sizeof frame, 0u, time);
  send(frame, sizeof frame, 0u, time);

  for (i = 0u; i < 400000u; i++) {
    unsigned color;
    outcome_t out;

    time += 2u;
    committed += 2u * (uint64_t)cir;
    if (committed > 2u * unit_byte) committed = 2u * unit_byte;
    color = committed < unit_byte ? 1u : 0u;
    if (color == 0u) committed -= unit_byte;
    yellow += color;
    out = send(frame, sizeof frame, 0u, time);
    CHECK(out.color == color, "frame %u: color %u, expected %u", i, out.color, color);
    if (out.color != color) break;
  }
  CHECK(yellow == 1u, "%u yellow frames, expected one", yellow);
}

// ============================================================================
// Two levels, initial color and red frames
// ============================================================================

// Class CBS 1,000 PBS 2,000, service CBS 500 PBS 3,000, an 800-byte frame:
// class green, service yellow, so yellow. Only the P buckets are charged.
static void test_two_levels(void)
{
  uint8_t frame[800];
  outcome_t out;

  one_service_setup(2u, 0u);
  write_profile(1u, 1u << 26, 2u << 26, 1000u, 2000u, 0);
  write_profile(2u, 1u << 26, 2u << 26, 500u, 3000u, 0);
  bqt_cls_model_write(BQT_CLS_CPOLICER(16), 1u);
  bqt_cls_model_write(BQT_CLS_SPOLICER(2), 2u);
  ethernet(frame, sizeof frame, 0, 0u, 0u, 0x0800u);

  out = send(frame, sizeof frame, 0u, 50u);
  CHECK(out.color == 1u, "color %u, expected yellow", out.color);
  CHECK(level(0u, 16u, 0) == 1000u && level(0u, 16u, 1) == 1200u, "class levels %llu %llu",
        level(0u, 16u, 0), level(0u, 16u, 1));
  CHECK(level(1u, 2u, 0) == 500u && level(1u, 2u, 1) == 2200u, "service levels %llu %llu",
        level(1u, 2u, 0), level(1u, 2u, 1));
}

// Trust PCP through map 3: PCP 3 DEI 0 gives class 2 yellow, PCP 4 gives
// class 6 with color 3, taken as red
static void test_initial_color(void)
{
  static const uint32_t aware_bits[2] = {0u, BQT_CLS_SERVICE_COLOR_AWARE_MASK};
  uint8_t frame[64];
  uint32_t record;
  outcome_t out;
  int aware;

  for (aware = 0; aware < 2; aware++) {
    record = (BQT_CLS_TRUST_PCP << BQT_CLS_SERVICE_TRUST_SHIFT) |
             (3u << BQT_CLS_SERVICE_COS_MAP_SHIFT) | BQT_CLS_SERVICE_RED_DROP_MASK |
             aware_bits[aware];
    one_service_setup(7u, record);
    bqt_cls_model_write(BQT_CLS_COS(3, BQT_CLS_COS_PCP(3, 0)), 2u | (1u << 3));
    bqt_cls_model_write(BQT_CLS_COS(3, BQT_CLS_COS_PCP(4, 0)), 6u | (3u << 3));

    ethernet(frame, sizeof frame, 1, 3u << 13, 0u, 0x0800u);
    out = send(frame, sizeof frame, 0u, 10u);
    CHECK(out.reason == 0 && out.qid == 8u * 7u + 2u && out.prio == 3u,
          "aware %d: reason %d qid %u prio %u", aware, out.reason, out.qid, out.prio);
    CHECK(out.color == (aware ? 1u : 0u), "aware %d: color %u", aware, out.color);

    ethernet(frame, sizeof frame, 1, 4u << 13, 0u, 0x0800u);
    out = send(frame, sizeof frame, 0u, 20u);
    CHECK(out.reason == (aware ? (int)BQT_CLS_DROP_RED : 0), "aware %d: reason %d for color 3",
          aware, out.reason);
  }
}

// ============================================================================
// Saturation composes
// ============================================================================

typedef struct {
  uint32_t rate[4];
  uint32_t burst[4];
  int adjust;
  uint32_t length;
  uint32_t start;
} compose_t;

// Random rates and bursts on a log scale, the class PBS below the big frame
static void compose_draw(compose_t *draw)
{
  int level;

  for (level = 0; level < 2; level++) {
    uint32_t cir = next_random() >> random_below(32u);
    uint32_t pir = cir + (next_random() >> random_below(32u));
    uint32_t pbs = level == 0 ? 64u + random_below(8000u) : 64u + random_below(0x1FFFC0u);
    draw->rate[2 * level] = cir;
    draw->rate[2 * level + 1] = pir < cir ? 0xFFFFFFFFu : pir;
    draw->burst[2 * level] = 64u + random_below(pbs - 63u);
    draw->burst[2 * level + 1] = pbs;
  }
  draw->adjust = (int)random_below(256u) - 128;
  draw->length = 64u + random_below(1437u);
  draw->start = next_random();
}

// Class policer 24 and service policer 3, drained by three frames
static void compose_setup(const compose_t *draw, const uint8_t *frame)
{
  uint32_t i;

  one_service_setup(3u, 0u);
  write_profile(1u, draw->rate[0], draw->rate[1], draw->burst[0], draw->burst[1], 0);
  write_profile(2u, draw->rate[2], draw->rate[3], draw->burst[2], draw->burst[3], draw->adjust);
  bqt_cls_model_write(BQT_CLS_CPOLICER(24), 1u);
  bqt_cls_model_write(BQT_CLS_SPOLICER(3), 2u);
  for (i = 0u; i < 3u; i++) send(frame, draw->length, 0u, draw->start + 2u * i);
}

static outcome_t compose_frame(const uint8_t *frame, uint32_t length, uint32_t time,
                               unsigned long long *levels)
{
  outcome_t out = send(frame, length, 0u, time);

  bqt_cls_model_levels(0u, 24u, &levels[0], &levels[1]);
  bqt_cls_model_levels(1u, 3u, &levels[2], &levels[3]);
  return out;
}

// A frame red at the class level fills both levels to t1 and charges
// nothing, so a later frame must find the same buckets as without it. The
// first trials replay the state by a snapshot, the others by a new setup.
static void test_fill_composes(void)
{
  uint8_t big[9000];
  uint8_t frame[1500];
  uint32_t colors[3] = {0u, 0u, 0u};
  int trial;

  ethernet(big, sizeof big, 0, 0u, 0u, 0x0800u);
  ethernet(frame, sizeof frame, 0, 0u, 0u, 0x0800u);
  for (trial = 0; trial < 3000; trial++) {
    compose_t draw;
    uint32_t t1;
    uint32_t t2;
    unsigned long long direct[4];
    unsigned long long stepped[4];
    outcome_t first;
    outcome_t second;
    int handle = -1;

    compose_draw(&draw);
    t1 = draw.start + 4u + random_below(1u << random_below(23u));
    t2 = t1 + 2u + random_below(1u << random_below(23u));

    compose_setup(&draw, frame);
    if (trial < 50) handle = bqt_cls_model_save();
    first = compose_frame(frame, draw.length, t2, direct);

    if (handle >= 0) bqt_cls_model_restore((unsigned)handle);
    else compose_setup(&draw, frame);
    CHECK(send(big, sizeof big, 0u, t1).color == 2u, "trial %d: the big frame is not red", trial);
    second = compose_frame(frame, draw.length, t2, stepped);

    CHECK(first.color == second.color && memcmp(direct, stepped, sizeof direct) == 0,
          "trial %d: one step %u %llu %llu %llu %llu, two steps %u %llu %llu %llu %llu", trial,
          first.color, direct[0], direct[1], direct[2], direct[3], second.color, stepped[0],
          stepped[1], stepped[2], stepped[3]);
    colors[first.color % 3u]++;
  }
  CHECK(colors[0] >= 100u && colors[1] >= 100u && colors[2] >= 100u,
        "too few trials of a color: %u green, %u yellow, %u red", colors[0], colors[1], colors[2]);
}

// ============================================================================
// Parsing, express and priority
// ============================================================================

// IPv4 with options to UDP 319 carrying a Sync (type 0). The service sends
// type 0 express to port 5. Cut one byte short of the PTP byte, or
// fragmented, it is an ordinary frame.
static void test_express_ipv4(void)
{
  uint8_t frame[200];
  uint32_t record = (1u << (16u + 0u)) | (5u << 12) | (4u << 9);
  uint32_t l3;
  uint32_t udp;
  outcome_t out;

  one_service_setup(11u, record);
  l3 = ethernet(frame, sizeof frame, 1, (6u << 13) | 100u, 0u, 0x0800u);
  frame[l3] = 0x47;
  frame[l3 + 1u] = 46u << 2;
  frame[l3 + 9u] = 17u;
  udp = l3 + 28u;
  frame[udp + 2u] = 319u >> 8;
  frame[udp + 3u] = 319u & 0xFFu;
  frame[udp + 8u] = 0x10;

  out = send(frame, udp + 9u, 0u, 1u);
  CHECK(out.reason == 0 && out.qid == BQT_CLS_EXPRESS_QID(5u) && out.color == 0u &&
            out.prio == 6u,
        "sync: reason %d qid %u color %u prio %u", out.reason, out.qid, out.color, out.prio);

  out = send(frame, udp + 8u, 0u, 3u);
  CHECK(out.qid == 8u * 11u + 4u, "sync without its PTP byte: qid %u", out.qid);

  frame[l3 + 6u] = 0x20;
  out = send(frame, sizeof frame, 0u, 5u);
  CHECK(out.qid == 8u * 11u + 4u, "first fragment: qid %u", out.qid);

  frame[l3 + 6u] = 0x40;
  frame[l3 + 7u] = 1u;
  out = send(frame, sizeof frame, 0u, 7u);
  CHECK(out.qid == 8u * 11u + 4u, "later fragment: qid %u", out.qid);

  frame[l3 + 7u] = 0u;
  out = send(frame, sizeof frame, 0u, 9u);
  CHECK(out.qid == BQT_CLS_EXPRESS_QID(5u), "DF set: qid %u", out.qid);
}

// IPv6 to UDP 320 carrying a Pdelay_Req (type 2), untagged, and PTP over
// Ethernet (type 2) behind two tags, each cut just before and at its PTP byte
static void test_express_other(void)
{
  uint8_t frame[120];
  uint32_t record = (1u << (16u + 2u)) | (9u << 12);
  uint32_t l3;
  uint32_t ptp_at;
  outcome_t out;

  one_service_setup(13u, record);
  l3 = ethernet(frame, sizeof frame, 0, 0u, 0u, 0x86DDu);
  frame[l3] = 0x60;
  frame[l3 + 6u] = 17u;
  frame[l3 + 42u] = 320u >> 8;
  frame[l3 + 43u] = 320u & 0xFFu;
  ptp_at = l3 + 48u;
  frame[ptp_at] = 0x02;
  out = send(frame, ptp_at + 1u, 0u, 1u);
  CHECK(out.qid == BQT_CLS_EXPRESS_QID(9u), "IPv6 Pdelay_Req: qid %u", out.qid);
  out = send(frame, ptp_at, 0u, 3u);
  CHECK(out.qid == 8u * 13u, "IPv6 Pdelay_Req without its PTP byte: qid %u", out.qid);
  frame[ptp_at] = 0x03;
  out = send(frame, sizeof frame, 0u, 5u);
  CHECK(out.qid == 8u * 13u, "IPv6 type 3 outside the mask: qid %u", out.qid);

  l3 = ethernet(frame, sizeof frame, 2, 0u, 0u, 0x88F7u);
  frame[l3] = 0x12;
  out = send(frame, l3 + 1u, 0u, 7u);
  CHECK(out.qid == BQT_CLS_EXPRESS_QID(9u), "PTP over Ethernet: qid %u", out.qid);
  out = send(frame, l3, 0u, 9u);
  CHECK(out.qid == 8u * 13u, "PTP over Ethernet cut: qid %u", out.qid);
}

// IPv6 DSCP with DSCP-based PFC, QinQ, and trust DSCP through map 1
static void test_ipv6_dscp(void)
{
  uint8_t frame[100];
  uint32_t record = (BQT_CLS_TRUST_DSCP << BQT_CLS_SERVICE_TRUST_SHIFT) |
                    (1u << BQT_CLS_SERVICE_COS_MAP_SHIFT);
  uint32_t l3;
  outcome_t out;

  one_service_setup(12u, record);
  bqt_cls_model_write(BQT_CLS_PORT_CTRL(0), (12u << 16) | BQT_CLS_PORT_CTRL_PFC_DSCP_MASK |
                                              (1u << BQT_CLS_PORT_CTRL_DEFAULT_PRIO_SHIFT));
  bqt_cls_model_write(BQT_CLS_PORT_DSCP(0, BQT_CLS_PORT_DSCP_WORD(26u)),
                      3u << BQT_CLS_PORT_DSCP_SHIFT(26u));
  bqt_cls_model_write(BQT_CLS_COS(1, BQT_CLS_COS_DSCP(26u)), 5u);

  l3 = ethernet(frame, sizeof frame, 2, 7u << 13, 9u, 0x86DDu);
  frame[l3] = 0x60 | (26u >> 2);
  frame[l3 + 1u] = (uint8_t)((26u & 3u) << 6);
  out = send(frame, sizeof frame, 0u, 1u);
  CHECK(out.reason == 0 && out.qid == 8u * 12u + 5u && out.prio == 3u,
        "IPv6 DSCP 26: reason %d qid %u prio %u", out.reason, out.qid, out.prio);

  out = send(frame, l3 + 1u, 0u, 3u);
  CHECK(out.qid == 8u * 12u && out.prio == 1u, "IPv6 cut short: qid %u prio %u", out.qid,
        out.prio);
}

// ============================================================================
// Drop reasons and counters
// ============================================================================

static void test_counters(void)
{
  uint8_t frame[2000];
  uint32_t kept = 0u;
  uint32_t drops[8] = {0u};
  uint32_t green_frames = 0u;
  uint64_t green_bytes = 0u;
  uint32_t value;
  int i;

  one_service_setup(1u, 0u);
  bqt_cls_model_write(BQT_CLS_PORT_CTRL(1), 1u << 16);
  bqt_cls_model_write(BQT_CLS_PORT_CTRL(2), BQT_CLS_PORT_CTRL_MISS_DROP_MASK);
  bqt_cls_model_write(BQT_CLS_PORT_CTRL(3), 4u << 16);
  ethernet(frame, sizeof frame, 0, 0u, 0u, 0x0800u);

  for (i = 0; i < 5000; i++) {
    uint32_t port = random_below(4u);
    uint32_t length = 1u + random_below(sizeof frame);
    unsigned mac_error = random_below(16u) == 0u;
    unsigned keep_error = random_below(16u) == 0u;
    unsigned qid;
    unsigned prio;
    unsigned color;
    int expected;
    int reason;
    uint32_t j;

    if (port == 1u && random_below(4u) == 0u) length = 9217u + random_below(100u);
    for (j = 0u; j < length; j++) bqt_cls_model_byte(j < sizeof frame ? frame[j] : 0u);
    reason = bqt_cls_model_frame(port, (uint32_t)i, keep_error, mac_error, &qid, &prio, &color);

    if (mac_error) expected = 1;
    else if (length > 9216u) expected = 2;
    else if (keep_error) expected = 3;
    else if (length < 14u) expected = 4;
    else if (port == 2u) expected = 5;
    else if (port == 3u) expected = 6;
    else expected = 0;
    CHECK(reason == expected, "frame %d: reason %d, expected %d", i, reason, expected);

    if (expected == 0) {
      kept++;
      green_frames++;
      green_bytes += length;
    } else {
      drops[expected]++;
    }
  }

  bqt_cls_model_read(BQT_CLS_SVC_GREEN_FRAMES(1), &value);
  CHECK(value == green_frames, "green frames %u, expected %u", value, green_frames);
  bqt_cls_model_read(BQT_CLS_SVC_GREEN_BYTES_LO(1), &value);
  CHECK(value == (uint32_t)green_bytes, "green bytes %u", value);
  bqt_cls_model_write(BQT_CLS_SVC_GREEN_BYTES_LO(1), 0u);
  bqt_cls_model_read(BQT_CLS_SVC_GREEN_BYTES_LO(1), &value);
  CHECK(value == 0u, "green bytes after the clear %u", value);

  for (i = 0; i < 9; i++) {
    uint32_t sum = 0u;
    uint32_t port;
    for (port = 0u; port < 4u; port++) {
      bqt_cls_model_read(BQT_CLS_PORT_COUNT(port, (uint32_t)i), &value);
      sum += value;
    }
    if (i == 0) CHECK(sum == 5000u, "RX_FRAMES sum %u", sum);
    else if (i == 1) CHECK(sum == kept, "KEPT sum %u, expected %u", sum, kept);
    else CHECK(sum == drops[i - 1], "DROP[%d] sum %u, expected %u", i - 1, sum, drops[i - 1]);
  }
}

// Byte counter capture over 2^32 bytes, and the read outcomes
static void test_registers(void)
{
  uint8_t frame[9000];
  uint32_t low;
  uint32_t high;
  uint32_t value;
  int i;

  one_service_setup(6u, 0u);
  ethernet(frame, sizeof frame, 0, 0u, 0u, 0x0800u);
  for (i = 0; i < 480000; i++) send(frame, sizeof frame, 0u, (uint32_t)i * 200u);
  bqt_cls_model_read(BQT_CLS_SVC_GREEN_BYTES_LO(6), &low);
  bqt_cls_model_read(BQT_CLS_SVC_GREEN_BYTES_HI(6), &high);
  CHECK(((uint64_t)high << 32 | low) == 480000ull * 9000u, "bytes %u:%u", high, low);
  bqt_cls_model_read(BQT_CLS_SVC_GREEN_FRAMES(6), &value);
  bqt_cls_model_read(BQT_CLS_SVC_GREEN_BYTES_HI(6), &high);
  CHECK(value == 480000u && high == 0u, "frame count %u, capture after it %u", value, high);

  CHECK(bqt_cls_model_read(BQT_CLS_ID, &value) == 1 && value == BQT_CLS_ID_VALUE, "ID");
  CHECK(bqt_cls_model_read(BQT_CLS_ID + 2u, &value) == 0, "unaligned address mapped");
  CHECK(bqt_cls_model_read(BQT_CLS_PORT_COUNT(0, 9u), &value) == 0, "port counter 9 mapped");
  CHECK(bqt_cls_model_read(BQT_CLS_SVC_COUNT(0) + 0x0Cu, &value) == 0, "offset 0x0C mapped");
  CHECK(bqt_cls_model_read(0x40000u, &value) == 0, "window 4 mapped");
  CHECK(bqt_cls_model_read(BQT_CLS_LEVEL_C, &value) == 2, "LEVEL_C exact");

  write_profile(9u, 7u, 8u, 0x3FFFFFu, 100u, -2);
  bqt_cls_model_read(BQT_CLS_PROF_CBS(9), &value);
  CHECK(value == 0x1FFFFFu, "CBS %08x", value);
  bqt_cls_model_read(BQT_CLS_PROF_PBS(9), &value);
  CHECK(value == (100u | 0xFE000000u), "PBS %08x", value);
  bqt_cls_model_write(BQT_CLS_PROF_CIR(4), 99u);
  bqt_cls_model_read(BQT_CLS_PROF_CIR(4), &value);
  CHECK(value == 0u, "a staged CIR is readable");

  bqt_cls_model_reset(0u);
  CHECK(bqt_cls_model_read(BQT_CLS_SERVICE(16), &value) == 0, "service 16 mapped when reduced");
  CHECK(bqt_cls_model_read(BQT_CLS_CPOLICER(127), &value) == 1, "class policer 127 unmapped");
  bqt_cls_model_write(BQT_CLS_SERVICE(3), 0xFFFFFFFFu);
  bqt_cls_model_read(BQT_CLS_SERVICE(3), &value);
  CHECK(value == 0xFFFFFF9Fu, "reduced service record %08x", value);
}

// ============================================================================
// Unit steps
// ============================================================================

// The policing step from lookup results gives the frame path's outcome and
// levels, on random lengths, gaps, profiles and service records
static void test_police_step(void)
{
  uint8_t frame[1600];
  uint32_t time = 1000u;
  int i;

  one_service_setup(5u, 0u);
  write_profile(1u, 3u << 25, 5u << 25, 1500u, 4000u, -20);
  write_profile(2u, 1u << 24, 9u << 24, 3000u, 3000u, 60);
  ethernet(frame, sizeof frame, 0, 0u, 0u, 0x88B5u);
  for (i = 0; i < 3000; i++) {
    uint32_t record = 1u | (random_below(8u) << 9) | (random_below(4u) << 7);
    uint32_t length = 14u + random_below(1500u);
    uint32_t class_id = (record >> 9) & 7u;
    unsigned long long path_c, path_p, step_c, step_p;
    unsigned step_color;
    outcome_t out;
    int handle;
    int reason;

    if (i % 500 == 0) {
      bqt_cls_model_write(BQT_CLS_CPOLICER(40u + class_id), 1u + random_below(2u));
      bqt_cls_model_write(BQT_CLS_SPOLICER(5), random_below(3u));
    }
    bqt_cls_model_write(BQT_CLS_SERVICE(5), record);
    time += random_below(400u);
    handle = bqt_cls_model_save();
    out = send(frame, length, 0u, time);
    bqt_cls_model_levels(0u, 40u + class_id, &path_c, &path_p);
    bqt_cls_model_restore((unsigned)handle);
    reason = bqt_cls_model_police(0u, time, 0u, 0u, 0u, 0u, 0u, 0u, 5u, class_id, 0u,
                                  (record >> 7) & 1u, (record >> 8) & 1u, 0u, length, &step_color);
    bqt_cls_model_levels(0u, 40u + class_id, &step_c, &step_p);
    CHECK(reason == out.reason && step_color == out.color && out.qid == 40u + class_id,
          "frame %d: step %d/%u, path %d/%u", i, reason, step_color, out.reason, out.color);
    CHECK(step_c == path_c && step_p == path_p, "frame %d: levels %llu %llu, path %llu %llu", i,
          step_c, step_p, path_c, path_p);
  }
}

// Drop flags in precedence order, express counted green and never policed
static void test_police_step_flags(void)
{
  unsigned long long before_c, before_p, after_c, after_p;
  unsigned color;
  uint32_t flags;

  one_service_setup(1u, 0u);
  write_profile(1u, 0u, 0u, 100u, 100u, 0);
  bqt_cls_model_write(BQT_CLS_CPOLICER(8), 1u);
  for (flags = 1u; flags < 64u; flags++) {
    int expected = 1;
    while (!((flags >> (expected - 1)) & 1u)) expected++;
    CHECK(bqt_cls_model_police(0u, 10u, flags & 1u, (flags >> 1) & 1u, (flags >> 2) & 1u,
                               (flags >> 3) & 1u, (flags >> 4) & 1u, (flags >> 5) & 1u, 1u, 0u,
                               0u, 0u, 0u, 0u, 64u, &color) == expected,
          "flags %02x", flags);
  }
  bqt_cls_model_levels(0u, 8u, &before_c, &before_p);
  CHECK(bqt_cls_model_police(0u, 20u, 0u, 0u, 0u, 0u, 0u, 0u, 1u, 0u, 3u, 1u, 1u, 1u, 90u,
                             &color) == 0 && color == 0u,
        "express color %u", color);
  bqt_cls_model_levels(0u, 8u, &after_c, &after_p);
  CHECK(before_c == after_c && before_p == after_p, "express charged a policer");
  CHECK(bqt_cls_model_police(0u, 30u, 0u, 0u, 0u, 0u, 0u, 0u, 1u, 0u, 3u, 1u, 1u, 0u, 20u,
                             &color) == 7 && color == 2u,
        "initial color 3 on a red_drop service gave color %u", color);
}

// The parser alone sets ipv4 or ipv6 as the frame path's IP test
static void test_parse_step(void)
{
  unsigned int words[32];
  unsigned int f[13];
  uint8_t frame[128];
  uint32_t l3;
  uint32_t at;
  int i;

  for (i = 0; i < 2; i++) {
    memset(words, 0, sizeof words);
    l3 = ethernet(frame, sizeof frame, 1, 0x6123u, 0u, i ? 0x86DDu : 0x0800u);
    frame[l3] = i ? 0x6Bu : 0x45u;
    frame[l3 + 1u] = 0xC0u;
    for (at = 0u; at < sizeof frame; at++)
      words[at / 4u] |= (unsigned)frame[at] << (8u * (at % 4u));
    bqt_cls_model_parse(words, 100u, &f[0], &f[1], &f[2], &f[3], &f[4], &f[5], &f[6], &f[7],
                        &f[8], &f[9], &f[10], &f[11], &f[12]);
    CHECK(f[0] == 1u && f[1] == 3u && f[3] == 0x123u && f[6] == (unsigned)!i &&
              f[7] == (unsigned)i,
          "tag %u pcp %u vid %03x ipv4 %u ipv6 %u", f[0], f[1], f[3], f[6], f[7]);
    CHECK(f[8] == (i ? 0x2Fu : 0x30u), "dscp %02x", f[8]);
    bqt_cls_model_parse(words, l3 + 1u, &f[0], &f[1], &f[2], &f[3], &f[4], &f[5], &f[6], &f[7],
                        &f[8], &f[9], &f[10], &f[11], &f[12]);
    CHECK(f[6] == 0u && f[7] == 0u, "IP set with one L3 byte");
  }
}

// ============================================================================
// Reduced configuration
// ============================================================================

#define SMALL_PORTS    4u
#define SMALL_SERVICES 16u
#define SMALL_SETS     16u
#define SMALL_PROFILES 8u
#define SMALL_MAPS     4u
#define SMALL_FRAME    2048u

static int configure_small(void)
{
  return bqt_cls_model_configure(SMALL_PORTS, SMALL_SERVICES, SMALL_SETS, SMALL_PROFILES,
                                 SMALL_MAPS, 64u, 16u, SMALL_FRAME);
}

static int mapped(uint32_t addr)
{
  uint32_t value;

  return bqt_cls_model_read(addr, &value) != 0;
}

static uint32_t write_read(uint32_t addr, uint32_t data)
{
  uint32_t value;

  bqt_cls_model_write(addr, data);
  bqt_cls_model_read(addr, &value);
  return value;
}

// Sizes the block cannot be built with are refused and change nothing
static void test_small_sizes(void)
{
  static const uint32_t bad[9][8] = {
      {3u, 16u, 16u, 8u, 4u, 64u, 16u, 2048u},    {32u, 16u, 16u, 8u, 4u, 64u, 16u, 2048u},
      {4u, 2048u, 16u, 8u, 4u, 64u, 16u, 2048u},  {4u, 16u, 24u, 8u, 4u, 64u, 16u, 2048u},
      {4u, 16u, 16u, 512u, 4u, 64u, 16u, 2048u},  {4u, 16u, 16u, 8u, 32u, 64u, 16u, 2048u},
      {4u, 16u, 16u, 8u, 4u, 31u, 16u, 1985u},    {4u, 16u, 16u, 8u, 4u, 64u, 0u, 2048u},
      {4u, 16u, 16u, 8u, 4u, 64u, 16u, 13u},
  };
  int i;

  CHECK(configure_small() == 0, "reduced sizes refused");
  for (i = 0; i < 9; i++) {
    const uint32_t *b = bad[i];
    CHECK(bqt_cls_model_configure(b[0], b[1], b[2], b[3], b[4], b[5], b[6], b[7]) == -1,
          "sizes %d taken", i);
  }
  CHECK(mapped(BQT_CLS_SERVICE(15)) && !mapped(BQT_CLS_SERVICE(16)),
        "a refused configuration changed the sizes");
}

// Each table ends at its reduced size
static void test_small_map(void)
{
  static const uint32_t last[10][2] = {
      {BQT_CLS_PORT_COUNT(3, 8), BQT_CLS_PORT_COUNT(4, 0)},
      {BQT_CLS_PORT_CTRL(3), BQT_CLS_PORT_CTRL(4)},
      {BQT_CLS_PORT_DSCP(3, 7), BQT_CLS_PORT_DSCP(4, 0)},
      {BQT_CLS_COS(3, 127), BQT_CLS_COS(4, 0)},
      {BQT_CLS_SERVICE(15), BQT_CLS_SERVICE(16)},
      {BQT_CLS_FLOW_KEY(63), BQT_CLS_FLOW_SERVICE(64)},
      {BQT_CLS_PROF_PBS(7), BQT_CLS_PROF_CIR(8)},
      {BQT_CLS_SPOLICER(15), BQT_CLS_SPOLICER(16)},
      {BQT_CLS_CPOLICER(127), BQT_CLS_CPOLICER(128)},
      {BQT_CLS_SVC_RED_BYTES_HI(15), BQT_CLS_SVC_GREEN_FRAMES(16)},
  };
  int i;

  configure_small();
  for (i = 0; i < 10; i++)
    CHECK(mapped(last[i][0]) && !mapped(last[i][1]), "table %d ends at %05x", i, last[i][1]);
}

// Fields that name a table entry keep log2(entries) bits, and the rest of
// the reserved bits read zero
static void test_small_fields(void)
{
  static const uint32_t mask[8][2] = {
      {BQT_CLS_PORT_CTRL(2), 0x000F007Fu}, {BQT_CLS_SERVICE(9), 0xFFFFFF9Fu},
      {BQT_CLS_COS(1, 40), 0x0000001Fu},   {BQT_CLS_PORT_DSCP(3, 2), 0x77777777u},
      {BQT_CLS_SPOLICER(7), 0x00000007u},  {BQT_CLS_CPOLICER(99), 0x00000007u},
      {BQT_CLS_FLOW_KEY(21), 0xBFFFFFFFu}, {BQT_CLS_PROF_PBS(5), 0xFF1FFFFFu},
  };
  uint32_t value;
  int i;
  int k;

  configure_small();
  value = write_read(BQT_CLS_PORT_CTRL(3), 0xAE507AABu);
  CHECK(value == 0x0000002Bu, "PORT_CTRL %08x", value);
  value = write_read(BQT_CLS_SERVICE(11), 0x16E26176u);
  CHECK(value == 0x16E26116u, "SERVICE %08x", value);
  bqt_cls_model_write(BQT_CLS_FLOW_SERVICE(47), 0xB95F1E72u);
  bqt_cls_model_write(BQT_CLS_FLOW_KEY(47), 1u);
  bqt_cls_model_read(BQT_CLS_FLOW_SERVICE(47), &value);
  CHECK(value == 0x2u, "FLOW_SERVICE %08x", value);
  bqt_cls_model_read(BQT_CLS_FLOW_KEY(47), &value);
  CHECK(value == 0x1u, "FLOW_KEY %08x", value);
  value = write_read(BQT_CLS_SPOLICER(9), 0xFFFFFFFDu);
  CHECK(value == 5u, "SPOLICER %08x", value);

  for (i = 0; i < 8; i++) {
    for (k = 0; k < 500; k++) {
      uint32_t data = next_random();
      if (mask[i][0] == BQT_CLS_FLOW_KEY(21)) bqt_cls_model_write(BQT_CLS_FLOW_SERVICE(21), data);
      value = write_read(mask[i][0], data);
      CHECK(value == (data & mask[i][1]), "%05x written %08x reads %08x", mask[i][0], data, value);
    }
  }
  bqt_cls_model_read(BQT_CLS_FLOW_SERVICE(21), &value);
  CHECK(value <= 15u, "FLOW_SERVICE %08x", value);
}

// Frames of tuser ports beyond the table take its low bits for the port
// tables and counters, and their whole port in the key and tuser
static void test_small_ports(void)
{
  uint8_t frame[100];
  uint32_t key = BQT_CLS_KEY(0u, 9u, 0u, 0u);
  uint32_t value;
  outcome_t out;
  uint32_t p;

  configure_small();
  ethernet(frame, sizeof frame, 0, 0u, 0u, 0x0800u);
  bqt_cls_model_write(BQT_CLS_PORT_CTRL(1), 0x00050050u);
  bqt_cls_model_write(BQT_CLS_SERVICE(5), 0x00000601u);
  out = send(frame, sizeof frame, 9u, 10u);
  CHECK(out.reason == 0 && out.qid == 43u && out.prio == 5u && out.color == 0u,
        "port 9: reason %d qid %u prio %u color %u", out.reason, out.qid, out.prio, out.color);
  for (p = 0u; p < SMALL_PORTS; p++) {
    bqt_cls_model_read(BQT_CLS_PORT_RX_FRAMES(p), &value);
    CHECK(value == (p == 1u), "RX_FRAMES of port %u: %u", p, value);
    bqt_cls_model_read(BQT_CLS_PORT_KEPT(p), &value);
    CHECK(value == (p == 1u), "KEPT of port %u: %u", p, value);
  }

  // The key of port 9 names port 9, not 1
  bqt_cls_model_write(BQT_CLS_SERVICE(7), 0x00000401u);
  bqt_cls_model_write(BQT_CLS_FLOW_SERVICE(BQT_CLS_ENTRY(crc_serial(key) & 15u, 2u)), 7u);
  bqt_cls_model_write(BQT_CLS_FLOW_KEY(BQT_CLS_ENTRY(crc_serial(key) & 15u, 2u)),
                      BQT_CLS_FLOW_KEY_VALID_MASK | key);
  out = send(frame, sizeof frame, 9u, 20u);
  CHECK(out.reason == 0 && out.qid == 58u, "port 9 through its entry: qid %u", out.qid);
  out = send(frame, sizeof frame, 1u, 30u);
  CHECK(out.reason == 0 && out.qid == 43u, "port 1 hit the entry of port 9: qid %u", out.qid);
  out = send(frame, sizeof frame, 13u, 40u);
  CHECK(out.reason == 0 && out.qid == 43u, "port 13 hit the entry of port 9: qid %u", out.qid);
  bqt_cls_model_read(BQT_CLS_PORT_RX_FRAMES(1), &value);
  CHECK(value == 4u, "RX_FRAMES of port 1 after four frames: %u", value);

  // Default service 367 is service 15
  bqt_cls_model_write(BQT_CLS_PORT_CTRL(2), 367u << 16);
  bqt_cls_model_write(BQT_CLS_SERVICE(15), 0x00000801u);
  out = send(frame, sizeof frame, 6u, 50u);
  CHECK(out.reason == 0 && out.qid == 124u, "default service 367: reason %d qid %u", out.reason,
        out.qid);
}

// Sets, CoS maps, profiles, express queues and the frame limit
static void test_small_frames(void)
{
  uint8_t frame[SMALL_FRAME + 1u];
  uint32_t l3;
  uint32_t trial;
  outcome_t out;

  configure_small();
  for (trial = 1u; trial < SMALL_SERVICES; trial++)
    bqt_cls_model_write(BQT_CLS_SERVICE(trial), 1u | ((trial & 7u) << 9));
  for (trial = 0u; trial < 2000u; trial++) {
    uint32_t port = random_below(16u);
    uint32_t outer = random_below(4096u);
    uint32_t key = BQT_CLS_KEY(1u, port, outer, 0u);
    uint32_t set = crc_serial(key) & 15u;
    uint32_t entry = BQT_CLS_ENTRY(set, random_below(4u));
    uint32_t other = BQT_CLS_ENTRY(set ^ (1u + random_below(15u)), random_below(4u));
    uint32_t service = 1u + random_below(SMALL_SERVICES - 1u);

    ethernet(frame, 64u, 1, outer, 0u, 0x0800u);
    bqt_cls_model_write(BQT_CLS_PORT_CTRL(port & 3u), 1u | BQT_CLS_PORT_CTRL_MISS_DROP_MASK);
    bqt_cls_model_write(BQT_CLS_FLOW_SERVICE(entry), service | (random_below(64u) << 4));
    bqt_cls_model_write(BQT_CLS_FLOW_KEY(entry), BQT_CLS_FLOW_KEY_VALID_MASK | key);
    out = send(frame, 64u, port, trial);
    CHECK(out.reason == 0 && out.qid == 8u * service + (service & 7u),
          "key %08x set %u: reason %d qid %u, service %u", key, set, out.reason, out.qid, service);
    bqt_cls_model_write(BQT_CLS_FLOW_KEY(entry), 0u);
    bqt_cls_model_write(BQT_CLS_FLOW_KEY(other), BQT_CLS_FLOW_KEY_VALID_MASK | key);
    out = send(frame, 64u, port, trial);
    CHECK(out.reason == BQT_CLS_DROP_MISS, "key %08x in set %u: reason %d", key, other / 4u,
          out.reason);
    bqt_cls_model_write(BQT_CLS_FLOW_KEY(other), 0u);
  }

  // cos_map 14 is map 2, and class policer 8 x 15 + 6 takes profile 0xF9 as 1
  configure_small();
  bqt_cls_model_write(BQT_CLS_PORT_CTRL(0), 15u << 16);
  bqt_cls_model_write(BQT_CLS_SERVICE(15), 1u | (BQT_CLS_TRUST_PCP << 1) | (14u << 3) | (1u << 7));
  bqt_cls_model_write(BQT_CLS_COS(2, BQT_CLS_COS_PCP(5, 0)), 6u | (1u << 3));
  bqt_cls_model_write(BQT_CLS_COS(2, BQT_CLS_COS_PCP(4, 0)), 2u);
  write_profile(1u, 0u, 0u, 0u, 0u, 0);
  bqt_cls_model_write(BQT_CLS_CPOLICER(126), 0xF9u);
  ethernet(frame, 200u, 1, 5u << 13, 0u, 0x0800u);
  out = send(frame, 200u, 4u, 10u);
  CHECK(out.reason == 0 && out.qid == 126u && out.prio == 5u && out.color == 2u,
        "map 2 entry 10: reason %d qid %u prio %u color %u", out.reason, out.qid, out.prio,
        out.color);
  ethernet(frame, 200u, 1, 4u << 13, 0u, 0x0800u);
  out = send(frame, 200u, 8u, 20u);
  CHECK(out.reason == 0 && out.qid == 122u && out.color == 0u, "map 2 entry 8: qid %u color %u",
        out.qid, out.color);

  // Express queue 8 x 16 + p
  bqt_cls_model_write(BQT_CLS_SERVICE(15), 1u | (9u << 12) | (1u << 16));
  l3 = ethernet(frame, 100u, 0, 0u, 0u, 0x88F7u);
  frame[l3] = 0x10u;
  out = send(frame, 100u, 12u, 30u);
  CHECK(out.reason == 0 && out.qid == 137u && out.color == 0u, "express qid %u color %u", out.qid,
        out.color);

  // Frame limit
  ethernet(frame, sizeof frame, 0, 0u, 0u, 0x0800u);
  out = send(frame, SMALL_FRAME, 0u, 40u);
  CHECK(out.reason == 0, "%u bytes: reason %d", SMALL_FRAME, out.reason);
  out = send(frame, SMALL_FRAME + 1u, 0u, 50u);
  CHECK(out.reason == BQT_CLS_DROP_LONG, "%u bytes: reason %d", SMALL_FRAME + 1u, out.reason);
}

// A configuration of neither standard size follows the same rules
static void test_other_size(void)
{
  uint8_t frame[4097];
  uint32_t value;
  outcome_t out;

  CHECK(bqt_cls_model_configure(8u, 64u, 32u, 16u, 8u, 128u, 32u, 4096u) == 0, "sizes refused");
  CHECK(mapped(BQT_CLS_PORT_CTRL(7)) && !mapped(BQT_CLS_PORT_CTRL(8)), "PORT_CTRL ends");
  CHECK(mapped(BQT_CLS_CPOLICER(511)) && !mapped(BQT_CLS_CPOLICER(512)), "CPOLICER ends");
  value = write_read(BQT_CLS_PORT_CTRL(5), 0xFFFFFFFFu);
  CHECK(value == 0x003F007Fu, "PORT_CTRL %08x", value);
  value = write_read(BQT_CLS_SERVICE(63), 0xFFFF0FFFu);
  CHECK(value == 0xFFFF0FBFu, "SERVICE %08x", value);
  bqt_cls_model_write(BQT_CLS_PORT_CTRL(5), 63u << 16);
  bqt_cls_model_write(BQT_CLS_SERVICE(63), 0x00000201u);
  ethernet(frame, sizeof frame, 0, 0u, 0u, 0x0800u);
  out = send(frame, 4096u, 13u, 10u);
  CHECK(out.reason == 0 && out.qid == 505u, "port 13: reason %d qid %u", out.reason, out.qid);
  out = send(frame, 4097u, 13u, 20u);
  CHECK(out.reason == BQT_CLS_DROP_LONG, "4,097 bytes: reason %d", out.reason);
  bqt_cls_model_read(BQT_CLS_PORT_DROP(5, BQT_CLS_DROP_LONG), &value);
  CHECK(value == 1u, "LONG drops of port 5: %u", value);
}

int main(void)
{
  test_hash_formulas();
  test_hash_lookup();
  test_cut_tags();
  test_rfc_by_hand();
  test_rfc_fractions();
  test_fraction_residue();
  test_two_levels();
  test_initial_color();
  test_fill_composes();
  test_express_ipv4();
  test_express_other();
  test_ipv6_dscp();
  test_counters();
  test_registers();
  test_police_step();
  test_police_step_flags();
  test_parse_step();
  test_small_sizes();
  test_small_map();
  test_small_fields();
  test_small_ports();
  test_small_frames();
  test_other_size();

  printf("%d checks, %d failed\n", checks, failures);
  if (failures == 0) printf("PASSED\n");
  return failures == 0 ? 0 : 1;
}
