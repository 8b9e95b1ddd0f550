/* Top-level testbench link model and wire invariants */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#include "svdpi.h"
#include "tb_host.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Transmit-idle cycles after which a received ACK must stop a retransmission */
#define TB_CONFIRM_IDLE 64
#define TB_TRACK_PSNS 65536u
#define TB_OP_ACK 0x11u
#define TB_OP_CNP 0x12u
#define TB_OP_READ_RESP 0x0Du
#define TB_OP_ATOMIC_RESP 0x10u
#define TB_BYTE_EIGHTHS_PER_CYCLE 375 /* 200 Gb/s at 533 MHz, in eighths of a byte */
#define TB_WINDOW 256u
#define TB_HALF_SPACE 0x800000u
#define TB_REQUESTER_BITMAPS 256
#define TB_HOLDS 64
#define TB_SYNDROME_SEQUENCE 0x01u
#define TB_SYNDROME_RNR 0x02u
#define TB_SYNDROME_SELECTIVE 0x05u
#define TB_STAMPS 32
#define TB_HELD_HISTORY 8192
#define TB_HELD_RUNS 256

typedef struct tb_frame {
  uint8_t *bytes;
  int len;
  unsigned long long ready_at;
  int mac_error;
  int bad;
  int forged;
  int cut;
  int quiet; /* a bench frame no monitor follows */
  struct tb_frame *next;
} tb_frame;

typedef struct {
  int ok;
  int ipv6;
  int ip;
  int th;
  uint8_t opcode;
  uint32_t qpn;
  uint32_t psn;
  int ext;
  int pay;
  int pay_len;
} tb_header;

typedef struct tb_ack_event {
  unsigned long long at;
  long long cycle;
  long long held;
  long long waiting;
  uint32_t cum;
  int sacks;
  uint32_t first[4];
  uint32_t count[4];
  int ignored;
  struct tb_ack_event *next;
} tb_ack_event;

typedef struct {
  uint32_t send_base;
  uint32_t recv_base;
  uint8_t delivered[TB_TRACK_PSNS / 8];
  uint8_t sacked[TB_TRACK_PSNS / 8];
  uint8_t sent[TB_TRACK_PSNS / 8];
  uint32_t contig;
  uint32_t answered;
  uint32_t cum;
  uint32_t max_sent;
  uint32_t acked;
  int bitmap_held;
  uint32_t sack_end;
  int sack_sent;
  int sequence_naks;
  tb_ack_event *head;
  tb_ack_event *tail;
  tb_ack_event applied[TB_STAMPS];
  int applied_count;
} tb_inv;

/* Directed loss of one PSN toward one QP, and ACKs held back for a QP */
typedef struct tb_rule {
  uint32_t qpn;
  uint32_t psn;
  int copies;
  int dropped;
  struct tb_rule *next;
} tb_rule;

typedef struct {
  int drop;
  int duplicate;
  int reorder;
  int corrupt;
  int mac_error;
  int ecn;
  int forge;
  int ready_pct;
  int gap_pct;
  int pace;
  int delay;
  uint64_t rng;
  uint8_t build[8192];
  int build_len;
  tb_frame *queue;
  tb_frame *current;
  int beat;
  int rx_tokens;
  int tx_tokens;
  int canary_set;
  uint32_t canary_key;
  uint64_t canary_va;
  tb_rule *drops;
  int holds;
  uint32_t hold_qpn[TB_HOLDS];
  uint32_t hold_psn[TB_HOLDS];
  tb_frame *held;
  long long count[48];
  long long now;
  long long held_total;
  long long held_at[TB_HELD_HISTORY];
  long long run_from;
  long long run_begin[TB_HELD_RUNS];
  long long run_end[TB_HELD_RUNS];
  int runs;
  long long first_valid;
  long long last_valid;
  int stop_rate;
  int stop_min;
  int stop_max;
  int stop_left;
} tb_dir;

/* Directed impairment of the nth frame of one opcode, counted from when it is set */
#define TB_OP_RULES 32
enum { TB_RULE_NONE, TB_RULE_DROP, TB_RULE_DUPLICATE, TB_RULE_DELAY, TB_RULE_CORRUPT, TB_RULE_MAC_ERROR };

typedef struct {
  int opcode;
  int nth;
  int action;
  int delay;
  int seen;
} tb_op_rule;

/* Counters of one direction, read by the bench */
enum {
  TB_SENT,
  TB_DELIVERED,
  TB_DROPPED,
  TB_DUPLICATED,
  TB_CORRUPTED,
  TB_MAC_ERRORS,
  TB_MARKED,
  TB_FORGED,
  TB_REORDERED,
  TB_CUT,
  TB_DELIVERED_BAD_CRC,
  TB_DELIVERED_MAC_ERROR,
  TB_DELIVERED_FORGED,
  TB_DATA_SENT,
  TB_BYTES_SENT,
  TB_BYTES_DELIVERED,
  TB_DATA_BYTES,
  TB_RETX_FRAMES,
  TB_RETX_BYTES,
  TB_DROPPED_DATA,
  TB_DROPPED_BYTES,
  TB_SACK_ACKS,
  TB_HELD,
  TB_SEQUENCE_NAKS,
  TB_SELECTIVE_NAKS,
  TB_BEYOND_WINDOW,
  TB_RANGES_IGNORED,
  TB_RX_VALID_CYCLES,
  TB_RX_HELD_CYCLES,
  TB_RX_LONGEST_HELD,
  TB_RX_SPAN,
  TB_RX_OFFERED_BYTES,
  TB_RX_WAIT_SUM,
  TB_RX_WAIT_MAX,
  TB_RX_WAIT_FRAMES,
  TB_RESENDS_EXEMPT,
  TB_RESENDS_LATE,
  TB_BEYOND_TRACKING,
  TB_RX_BUSY_CYCLES,
  TB_RX_BEATS,
  TB_NAKS_IN,
  TB_SEQUENCE_NAKS_IN,
  TB_SELECTIVE_NAKS_IN,
  TB_RNR_NAKS_IN
};

static const int tb_ext_len[19] = {8, 8, 8, 12, 8, 12, 16, 16, 16, 20, 16, 20, 24, 8, 32, 32, 12, 24, 0};
static tb_dir tb_dirs[GM_ENGINES];
static tb_op_rule tb_op_rules[GM_ENGINES][TB_OP_RULES];
static tb_inv *tb_invs[GM_ENGINES][GM_QPS];

/* Requests each engine's responder has taken in order and not yet answered by an ACK or response */
static long long tb_waiting[GM_ENGINES];

/* Retransmission bitmaps the monitor sees each requester borrow */
static int tb_bitmaps_lent[GM_ENGINES];
static FILE *tb_capture;

/* Per-QP CE marking rates, in per mille, and payload bytes sent, by destination QPN */
#define TB_QPN_SPACE 65536
static short tb_ecn_qp[GM_ENGINES][TB_QPN_SPACE];
static int tb_ecn_next[GM_ENGINES][TB_QPN_SPACE];
static long long tb_qp_bytes[GM_ENGINES][TB_QPN_SPACE];
static long long tb_data_bytes[GM_ENGINES];

/* Frames other than ACKs, NAKs and CNPs sent in direction d, by destination QPN */
static long long tb_qp_frames[GM_ENGINES][TB_QPN_SPACE];

/* ACK rewriting of a direction, to stand in for a peer without SACK ranges */
enum { TB_ACKS_KEPT, TB_ACKS_NO_RANGES, TB_ACKS_ONE_NAK, TB_ACKS_FIRST_NAK };
static int tb_ack_mode[GM_ENGINES];
static uint32_t tb_nak_cum[GM_ENGINES][TB_QPN_SPACE];

/* ACKs toward one QP dropped while their cum_psn covers a PSN */
#define TB_ACK_DROPS 16
typedef struct {
  uint32_t qpn;
  uint32_t psn;
  int copies;
} tb_ack_drop;
static tb_ack_drop tb_ack_drops[GM_ENGINES][TB_ACK_DROPS];

/* Requests sent toward one QP, in wire order */
#define TB_TRACE_FRAMES 65536
enum { TB_TRACE_PSN, TB_TRACE_OPCODE, TB_TRACE_OLDEST, TB_TRACE_CYCLE };
typedef struct {
  uint32_t psn;
  uint8_t opcode;
  uint32_t oldest;
  long long cycle;
} tb_trace_entry;
static int tb_trace_qpn[GM_ENGINES] = {-1, -1};
static int tb_trace_count[GM_ENGINES];
static tb_trace_entry *tb_trace_log[GM_ENGINES];

static uint32_t tb_dir_random(tb_dir *dir) {
  dir->rng ^= dir->rng << 13;
  dir->rng ^= dir->rng >> 7;
  dir->rng ^= dir->rng << 17;
  return (uint32_t)(dir->rng >> 16);
}

static uint32_t tb_be(const uint8_t *bytes, int count) {
  uint32_t value = 0;
  int i;
  for (i = 0; i < count; i++) value = (value << 8) | bytes[i];
  return value;
}

static void tb_put_be(uint8_t *bytes, uint64_t value, int count) {
  int i;
  for (i = count - 1; i >= 0; i--) {
    bytes[i] = (uint8_t)value;
    value >>= 8;
  }
}

static int tb_bit(const uint8_t *map, uint32_t index) { return (map[index >> 3] >> (index & 7)) & 1; }

static void tb_set_bit(uint8_t *map, uint32_t index) { map[index >> 3] |= (uint8_t)(1u << (index & 7)); }

/* Frame parsing by the specification's offsets */
static tb_header tb_parse(const uint8_t *bytes, int len) {
  tb_header header;
  int l2;
  uint32_t type;
  int udp;
  memset(&header, 0, sizeof(header));
  if (len < 62) return header;
  l2 = tb_be(bytes + 12, 2) == 0x8100u ? 18 : 14;
  type = tb_be(bytes + l2 - 2, 2);
  header.ip = l2;
  if (type == 0x0800u) {
    udp = l2 + 20;
  } else if (type == 0x86DDu) {
    header.ipv6 = 1;
    udp = l2 + 40;
  } else {
    return header;
  }
  header.th = udp + 8;
  if (header.th + 16 > len) return header;
  header.opcode = bytes[header.th];
  if (header.opcode > TB_OP_CNP) return header;
  header.ext = tb_ext_len[header.opcode];
  header.qpn = tb_be(bytes + header.th + 5, 3);
  header.psn = tb_be(bytes + header.th + 9, 3);
  header.pay = header.th + 16 + header.ext;
  header.pay_len = (int)tb_be(bytes + udp + 4, 2) - 8 - 16 - header.ext - 4;
  header.ok = header.pay_len >= 0 && header.pay + header.pay_len + 4 == len;
  return header;
}

static int tb_is_request(uint8_t opcode) {
  return opcode <= 0x0Cu || opcode == 0x0Eu || opcode == 0x0Fu;
}

/* Checksums of a frame the link changed */
static uint16_t tb_ones_sum(const uint8_t *bytes, int len) {
  uint32_t sum = 0;
  int i;
  for (i = 0; i < len; i += 2) sum += tb_be(bytes + i, 2);
  while (sum >> 16) sum = (sum & 0xFFFFu) + (sum >> 16);
  return (uint16_t)sum;
}

static void tb_fix_ipv4(uint8_t *bytes, int ip) {
  bytes[ip + 10] = 0;
  bytes[ip + 11] = 0;
  tb_put_be(bytes + ip + 10, (uint16_t)~tb_ones_sum(bytes + ip, 20), 2);
}

static void tb_fix_transport(uint8_t *bytes, const tb_header *header) {
  uint32_t crc;
  int end = header->pay + header->pay_len;
  bytes[header->th + 2] = 0;
  bytes[header->th + 3] = 0;
  tb_put_be(bytes + header->th + 2, (uint16_t)~tb_ones_sum(bytes + header->th, 16 + header->ext), 2);
  crc = (uint32_t)crc32(0L, bytes + header->th, (uInt)(end - header->th));
  gm_put_le(bytes + end, crc, 4);
}

/* Invariant state per QP */

static long long tb_inv_waiting(const tb_inv *inv) {
  return inv->contig > inv->answered ? (long long)(inv->contig - inv->answered) : 0;
}

/* Note that a responder QP has answered every request before an offset */
static void tb_inv_answer(int engine, tb_inv *inv, uint32_t count) {
  if (!inv || count > TB_TRACK_PSNS || count <= inv->answered) return;
  tb_waiting[engine] -= tb_inv_waiting(inv);
  inv->answered = count;
  tb_waiting[engine] += tb_inv_waiting(inv);
}

void tb_inv_qp(int engine, uint32_t qpn, uint32_t send_psn, uint32_t recv_psn) {
  tb_inv *inv = tb_invs[engine][qpn];
  if (!inv) {
    inv = (tb_inv *)malloc(sizeof(tb_inv));
    tb_invs[engine][qpn] = inv;
  } else {
    if (inv->bitmap_held) tb_bitmaps_lent[engine]--;
    tb_waiting[engine] -= tb_inv_waiting(inv);
    while (inv->head) {
      tb_ack_event *next = inv->head->next;
      free(inv->head);
      inv->head = next;
    }
  }
  memset(inv, 0, sizeof(tb_inv));
  inv->send_base = send_psn & TB_PSN_MASK;
  inv->recv_base = recv_psn & TB_PSN_MASK;
  tb_order_qp(engine, qpn, send_psn);
}

static tb_inv *tb_requester(int engine, uint32_t peer_qpn) {
  uint32_t local = gm_qp_remote(gm_peer(engine), peer_qpn);
  return tb_invs[engine][local & 0xFFFFu];
}

static void tb_apply_acks(tb_inv *inv, unsigned long long until) {
  while (inv->head && inv->head->at <= until) {
    tb_ack_event *event = inv->head;
    int range;
    if (event->cum <= TB_TRACK_PSNS && event->cum > inv->cum) inv->cum = event->cum;
    for (range = 0; range < event->sacks && !event->ignored; range++) {
      uint32_t i;
      for (i = 0; i < event->count[range]; i++) {
        uint32_t offset = (event->first[range] + i) & TB_PSN_MASK;
        if (offset < TB_TRACK_PSNS) tb_set_bit(inv->sacked, offset);
      }
    }
    inv->head = event->next;
    if (!inv->head) inv->tail = NULL;
    inv->applied[inv->applied_count++ % TB_STAMPS] = *event;
    free(event);
  }
}

/* Cycles the receive port toward engine e was held back, in all and in a span of cycles */
static long long tb_held_between(const tb_dir *dir, long long from, long long to) {
  long long oldest = dir->now - TB_HELD_HISTORY + 1;
  if (from < oldest) from = oldest;
  if (from < 0) from = 0;
  if (to > dir->now) to = dir->now;
  if (to < from) return 0;
  return dir->held_at[to % TB_HELD_HISTORY] -
         (from > 0 ? dir->held_at[(from - 1) % TB_HELD_HISTORY] : 0);
}

static long long tb_longest_run(const tb_dir *dir, long long from, long long to) {
  long long longest = 0;
  int i;
  for (i = 0; i < TB_HELD_RUNS && i < dir->runs; i++) {
    int slot = (dir->runs - 1 - i) % TB_HELD_RUNS;
    long long begin = dir->run_begin[slot];
    long long end = dir->run_end[slot];
    if (end < from) break;
    if (begin < from) begin = from;
    if (end > to) end = to;
    if (end - begin + 1 > longest) longest = end - begin + 1;
  }
  if (dir->run_from && dir->now >= from) {
    long long begin = dir->run_from - 1 < from ? from : dir->run_from - 1;
    if (dir->now - begin + 1 > longest) longest = dir->now - begin + 1;
  }
  return longest;
}

/* The latest ACK taken that covers a PSN offset, among those the check has applied */
static const tb_ack_event *tb_covering_ack(const tb_inv *inv, uint32_t offset, int *found) {
  int i;
  int kept = inv->applied_count < TB_STAMPS ? inv->applied_count : TB_STAMPS;
  for (i = 0; i < kept; i++) {
    const tb_ack_event *event = &inv->applied[(inv->applied_count - 1 - i) % TB_STAMPS];
    int range;
    if (event->cum <= TB_TRACK_PSNS && offset < event->cum) {
      *found = 1;
      return event;
    }
    for (range = 0; range < event->sacks && !event->ignored; range++) {
      if (((offset - event->first[range]) & TB_PSN_MASK) < event->count[range]) {
        *found = 1;
        return event;
      }
    }
  }

  /* Fall back to the oldest ACK kept, which is taken after the covering one */
  *found = 0;
  return kept ? &inv->applied[(inv->applied_count - kept) % TB_STAMPS] : NULL;
}

/* A PSN the link's tables do not reach, which no check can follow */
static void tb_fail_untracked(tb_dir *dir, int engine, const char *what, uint32_t psn,
                              uint32_t qpn) {
  char text[256];
  dir->count[TB_BEYOND_TRACKING]++;
  snprintf(text, sizeof(text),
           "engine %d %s PSN 0x%06x (QP %u), outside the %u PSNs from the QP's first that the "
           "link follows",
           engine, what, psn, qpn, TB_TRACK_PSNS);
  tb_fail_text(text);
}

/* A resend of a covered PSN. Rule RX-1 makes no claim while a request received ahead of the ACK
   waits for the responder. The ports show that only as a request the engine had taken and not yet
   answered when the ACK arrived, with the receive port held back after the ACK. Such a resend is
   counted and printed, and every other one fails. */
static void tb_late_resend(int engine, const tb_inv *inv, const tb_header *header, uint32_t offset,
                           unsigned long long idle, long long cycle) {
  const tb_dir *in = &tb_dirs[gm_peer(engine)];
  int found = 0;
  const tb_ack_event *ack = tb_covering_ack(inv, offset, &found);
  long long held_since = ack ? in->held_total - ack->held : 0;
  long long held_before = ack ? tb_held_between(in, ack->cycle - 4096, ack->cycle) : 0;
  long long longest = ack ? tb_longest_run(in, ack->cycle - 4096, cycle) : 0;
  char text[512];
  tb_dirs[engine].count[TB_RESENDS_LATE]++;
  snprintf(text, sizeof(text),
           "engine %d sent PSN 0x%06x to QP %u at cycle %lld after it was acknowledged (%s): "
           "ACK%s taken at cycle %lld, %llu transmit-idle cycles before, receive port held back "
           "%lld cycles since and %lld in the 4096 before, longest run %lld",
           engine, header->psn, header->qpn, cycle, offset < inv->cum ? "cumulative" : "selective",
           found ? "" : " (oldest kept, the covering one is older)", ack ? ack->cycle : -1LL,
           ack ? idle - ack->at : 0ULL, held_since, held_before, longest);
  if (held_since > 0 && ack && ack->waiting > 0) {
    tb_dirs[engine].count[TB_RESENDS_EXEMPT]++;
    printf("tb: link: exempt from Rule RX-1: %s\n", text);
  } else {
    tb_fail_text(text);
  }
}

/* A data frame leaving the requester: never one the ACKs had covered */
static void tb_check_resend(int engine, const tb_header *header, const uint8_t *bytes,
                            unsigned long long idle, long long cycle) {
  tb_inv *inv = tb_requester(engine, header->qpn);
  tb_dir *dir = &tb_dirs[engine];
  uint32_t offset;
  int resent;
  dir->count[TB_DATA_BYTES] += header->pay_len;
  if (!inv) return;
  if (idle >= TB_CONFIRM_IDLE) tb_apply_acks(inv, idle - TB_CONFIRM_IDLE);
  offset = (header->psn - inv->send_base) & TB_PSN_MASK;
  if (offset >= TB_TRACK_PSNS) {
    tb_fail_untracked(dir, engine, "sent", header->psn, header->qpn);
    return;
  }

  /* Count a PSN sent before as a retransmission */
  resent = tb_bit(inv->sent, offset);
  if (resent) {
    dir->count[TB_RETX_FRAMES]++;
    dir->count[TB_RETX_BYTES] += header->pay_len;
  }
  tb_set_bit(inv->sent, offset);
  tb_order_sent(engine, gm_qp_remote(gm_peer(engine), header->qpn) & 0xFFFFu, header->opcode,
                header->psn, cycle);

  /* A READ or atomic counts as answered by its responses, not by ACKs */
  if (tb_read_sent(engine, gm_qp_remote(gm_peer(engine), header->qpn) & 0xFFFFu, header->opcode,
                   header->psn, bytes + header->th + 16, idle,
                   offset < inv->cum || tb_bit(inv->sacked, offset), resent, cycle)) {
  } else if (offset < inv->cum || tb_bit(inv->sacked, offset)) {
    tb_late_resend(engine, inv, header, offset, idle, cycle);
  } else {
    tb_pass_count();
  }
  if (offset + 1 > inv->max_sent) inv->max_sent = offset + 1;
}

/* An ACK leaving the responder: it covers only PSNs delivered intact */
static void tb_check_ack(int engine, const uint8_t *bytes, const tb_header *header) {
  uint32_t local = gm_qp_remote(gm_peer(engine), header->qpn) & 0xFFFFu;
  tb_inv *inv = tb_invs[engine][local];
  const uint8_t *ext = bytes + header->th + 16;
  uint32_t cum = tb_be(ext + 1, 3);
  uint32_t count = (cum + 1 - (inv ? inv->recv_base : 0)) & TB_PSN_MASK;
  int ranges = ext[4];
  int range;
  char text[256];
  if (ext[0] == TB_SYNDROME_SEQUENCE) tb_dirs[engine].count[TB_SEQUENCE_NAKS]++;
  if (ext[0] == TB_SYNDROME_SELECTIVE) tb_dirs[engine].count[TB_SELECTIVE_NAKS]++;
  if (!inv) return;
  if (ranges > 0) inv->sack_sent = 1;

  /* A sequence NAK names epsn, one past cum_psn */
  if (ext[0] == TB_SYNDROME_SEQUENCE) {
    uint32_t named = tb_be(ext + 5, 3);
    inv->sequence_naks++;
    if (named != ((cum + 1) & TB_PSN_MASK)) {
      snprintf(text, sizeof(text),
               "engine %d QP %u sent a sequence NAK naming PSN 0x%06x with cum_psn 0x%06x, "
               "expected nak_psn cum_psn + 1",
               engine, local, named, cum);
      tb_fail_text(text);
      return;
    }
  }
  if (count > inv->contig && count <= TB_TRACK_PSNS) {
    snprintf(text, sizeof(text),
             "engine %d QP %u acknowledged up to PSN 0x%06x, intact only below offset %u", engine,
             local, cum, inv->contig);
    tb_fail_text(text);
    return;
  }
  if (count > TB_TRACK_PSNS && count < TB_HALF_SPACE) {
    tb_fail_untracked(&tb_dirs[engine], engine, "acknowledged up to", cum, local);
    return;
  }
  tb_inv_answer(engine, inv, count);
  /* Check the shape of the ranges */
  if (ranges > 4) {
    snprintf(text, sizeof(text), "engine %d QP %u sent an ACK with %d SACK ranges", engine, local,
             ranges);
    tb_fail_text(text);
    return;
  }
  if (ranges > 0) tb_dirs[engine].count[TB_SACK_ACKS]++;
  {
    uint32_t floor = 1;
    for (range = 0; range < ranges; range++) {
      uint32_t start = (tb_be(ext + 9 + 4 * range, 3) - (cum + 1)) & TB_PSN_MASK;
      uint32_t end = start + (uint32_t)ext[8 + 4 * range];
      if (start < floor || end > 255) {
        snprintf(text, sizeof(text),
                 "engine %d QP %u SACK range %d at epsn+%u to epsn+%u, expected ascending, "
                 "separate runs from epsn+%u to epsn+255",
                 engine, local, range, start, end, floor);
        tb_fail_text(text);
        return;
      }
      floor = end + 2;
    }
    for (range = ranges; range < 4; range++) {
      if (tb_be(ext + 8 + 4 * range, 4) != 0) {
        snprintf(text, sizeof(text), "engine %d QP %u SACK range %d past sack_count %d not zero",
                 engine, local, range, ranges);
        tb_fail_text(text);
        return;
      }
    }
  }

  for (range = 0; range < ranges; range++) {
    uint32_t length = (uint32_t)ext[8 + 4 * range] + 1;
    uint32_t first = tb_be(ext + 9 + 4 * range, 3);
    uint32_t i;
    for (i = 0; i < length; i++) {
      uint32_t offset = (first + i - inv->recv_base) & TB_PSN_MASK;
      if (offset >= TB_TRACK_PSNS || !tb_bit(inv->delivered, offset)) {
        snprintf(text, sizeof(text),
                 "engine %d QP %u selectively acknowledged PSN 0x%06x, never delivered intact",
                 engine, local, (first + i) & TB_PSN_MASK);
        tb_fail_text(text);
        return;
      }
    }
  }
  tb_pass_count();
}

/* Follow the requester's bitmap pool in ACK arrival order. With the pool empty the requester
   ignores the ranges and goes back, so those ranges must not count as acknowledgments. */
static void tb_requester_pool(int engine, tb_inv *inv, tb_ack_event *event) {
  uint32_t highest = 0;
  int range;
  if (event->cum < TB_HALF_SPACE && event->cum > inv->acked && event->cum <= inv->max_sent) {
    inv->acked = event->cum;
  }
  if (inv->bitmap_held && inv->acked >= inv->sack_end) {
    inv->bitmap_held = 0;
    tb_bitmaps_lent[engine]--;
  }
  for (range = 0; range < event->sacks; range++) {
    uint32_t end = event->first[range] + event->count[range];
    if (event->first[range] < TB_HALF_SPACE && end > highest) highest = end;
  }
  if (highest <= inv->acked) return;
  if (!inv->bitmap_held && tb_bitmaps_lent[engine] >= TB_REQUESTER_BITMAPS) {
    event->ignored = 1;
    tb_dirs[gm_peer(engine)].count[TB_RANGES_IGNORED]++;
    return;
  }
  if (!inv->bitmap_held) {
    inv->bitmap_held = 1;
    inv->sack_end = 0;
    tb_bitmaps_lent[engine]++;
  }
  if (highest > inv->sack_end) inv->sack_end = highest;
}

/* A frame delivered whole and intact to an engine */
static void tb_delivered(int engine, const tb_frame *frame, unsigned long long idle) {
  tb_header header = tb_parse(frame->bytes, frame->len);
  tb_inv *inv;
  if (!header.ok) return;
  inv = tb_invs[engine][header.qpn & 0xFFFFu];
  if (!inv || header.qpn > 0xFFFFu) return;
  if (tb_is_request(header.opcode)) {
    uint32_t offset = (header.psn - inv->recv_base) & TB_PSN_MASK;
    uint32_t ahead = (offset - inv->contig) & TB_PSN_MASK;

    /* Leave a request beyond the window unmarked, so an ACK that covers it fails */
    if (inv->contig < TB_TRACK_PSNS && ahead >= TB_WINDOW && ahead < TB_HALF_SPACE) {
      tb_dirs[gm_peer(engine)].count[TB_BEYOND_WINDOW]++;
      return;
    }
    if (offset >= TB_TRACK_PSNS && offset < TB_HALF_SPACE) {
      tb_fail_untracked(&tb_dirs[gm_peer(engine)], engine, "received", header.psn, header.qpn);
      return;
    }
    if (offset < TB_TRACK_PSNS) tb_set_bit(inv->delivered, offset);
    tb_waiting[engine] -= tb_inv_waiting(inv);
    while (inv->contig < TB_TRACK_PSNS && tb_bit(inv->delivered, inv->contig)) inv->contig++;
    tb_waiting[engine] += tb_inv_waiting(inv);
  } else if (header.opcode == TB_OP_ACK) {
    const uint8_t *ext = frame->bytes + header.th + 16;
    tb_ack_event *event = (tb_ack_event *)calloc(1, sizeof(tb_ack_event));
    long long *in = tb_dirs[gm_peer(engine)].count;
    int range;

    /* Count the NAKs the engine takes by syndrome, as they arrive after any rewrite */
    if (ext[0] >= TB_SYNDROME_SEQUENCE && ext[0] <= TB_SYNDROME_SELECTIVE) in[TB_NAKS_IN]++;
    if (ext[0] == TB_SYNDROME_SEQUENCE) in[TB_SEQUENCE_NAKS_IN]++;
    if (ext[0] == TB_SYNDROME_SELECTIVE) in[TB_SELECTIVE_NAKS_IN]++;
    if (ext[0] == TB_SYNDROME_RNR) in[TB_RNR_NAKS_IN]++;
    event->at = idle;
    event->cycle = tb_dirs[gm_peer(engine)].now;
    event->held = tb_dirs[gm_peer(engine)].held_total;
    event->waiting = tb_waiting[engine];
    event->cum = (tb_be(ext + 1, 3) + 1 - inv->send_base) & TB_PSN_MASK;
    event->sacks = ext[4] > 4 ? 4 : ext[4];
    for (range = 0; range < event->sacks; range++) {
      event->count[range] = (uint32_t)ext[8 + 4 * range] + 1;
      event->first[range] = (tb_be(ext + 9 + 4 * range, 3) - inv->send_base) & TB_PSN_MASK;
    }
    tb_requester_pool(engine, inv, event);
    tb_order_ack(engine, header.qpn, ext, event->ignored, inv->bitmap_held);
    if (inv->tail) {
      inv->tail->next = event;
    } else {
      inv->head = event;
    }
    inv->tail = event;
  } else {
    tb_read_delivered(engine, header.qpn, header.opcode, header.psn, frame->bytes + header.th + 16,
                      idle);
  }
}

/* Link configuration of the direction from engine d to the other, rates in per mille */
void tb_link_config(int d, int drop, int duplicate, int reorder, int corrupt, int mac_error,
                    int ecn, int forge, int ready_pct, int gap_pct, int pace, int delay) {
  tb_dir *dir = &tb_dirs[d];
  dir->drop = drop;
  dir->duplicate = duplicate;
  dir->reorder = reorder;
  dir->corrupt = corrupt;
  dir->mac_error = mac_error;
  dir->ecn = ecn;
  dir->forge = forge;
  dir->ready_pct = ready_pct;
  dir->gap_pct = gap_pct;
  dir->pace = pace;
  dir->delay = delay;
  if (!dir->rng) dir->rng = 0x5851F42D4C957F2Dull * (uint64_t)(d + 3);
}

/* Transmit stops of engine d: a stop of min to max cycles starts in rate of 100,000 cycles */
void tb_link_stops(int d, int rate, int min, int max) {
  tb_dir *dir = &tb_dirs[d];
  dir->stop_rate = rate;
  dir->stop_min = min;
  dir->stop_max = max < min ? min : max;
  dir->stop_left = 0;
}

/* Draw the link's impairments of direction d from a seed of the test */
void tb_link_seed(int d, int seed) {
  tb_dirs[d].rng = 0x5851F42D4C957F2Dull * (uint64_t)(d + 3) ^ (0x9E3779B97F4A7C15ull * (uint32_t)seed);
  if (!tb_dirs[d].rng) tb_dirs[d].rng = 1;
}

/* Loop engine e's transmit port back to its own receive port, so its QPs connect to each other */
void tb_link_loopback(int engine, int on) { gm_set_loopback(engine, on); }

void tb_link_canary(int engine, int key, long long va) {
  tb_dir *dir = &tb_dirs[gm_peer(engine)];
  dir->canary_set = 1;
  dir->canary_key = (uint32_t)key;
  dir->canary_va = (uint64_t)va;
}

long long tb_link_count(int d, int which) { return tb_dirs[d].count[which]; }

/* CE marking rate of the requests to one QP in direction d, per mille; below 0 follows the direction */
void tb_link_ecn_qp(int d, int qpn, int ecn) {
  tb_ecn_qp[d][qpn % TB_QPN_SPACE] = (short)(ecn < 0 ? 0 : ecn + 1);
}

/* Mark CE on the next requests to one QP in direction d that the link delivers, then stop */
void tb_link_ecn_next(int d, int qpn, int frames) {
  tb_ecn_next[d][qpn % TB_QPN_SPACE] = frames < 0 ? 0 : frames;
}

/* Payload bytes of requests sent in direction d, to one QP or in all */
long long tb_link_qp_bytes(int d, int qpn) { return tb_qp_bytes[d][qpn % TB_QPN_SPACE]; }
long long tb_link_data_bytes(int d) { return tb_data_bytes[d]; }
long long tb_link_qp_frames(int d, int qpn) { return tb_qp_frames[d][qpn % TB_QPN_SPACE]; }

static void tb_enqueue(tb_dir *dir, tb_frame *frame) {
  tb_frame **link = &dir->queue;
  dir->count[TB_RX_OFFERED_BYTES] += frame->len;
  while (*link && (*link)->ready_at <= frame->ready_at) link = &(*link)->next;
  frame->next = *link;
  *link = frame;
}

static tb_frame *tb_copy(const uint8_t *bytes, int len, unsigned long long ready_at) {
  tb_frame *frame = (tb_frame *)calloc(1, sizeof(tb_frame));
  frame->bytes = (uint8_t *)malloc((size_t)len);
  memcpy(frame->bytes, bytes, (size_t)len);
  frame->len = len;
  frame->ready_at = ready_at;
  return frame;
}

static void tb_capture_frame(int engine, unsigned long long cycle, const uint8_t *bytes, int len) {
  int i;
  if (!tb_capture) {
    char path[1100];
    snprintf(path, sizeof(path), "%s/frames.txt", tb_work_dir());
    tb_capture = fopen(path, "w");
    if (!tb_capture) {
      tb_fail_text("cannot open the frame capture file");
      return;
    }
    printf("tb: capturing transmitted frames to %s\n", path);
  }
  fprintf(tb_capture, "%d %llu ", engine, cycle);
  for (i = 0; i < len; i++) fprintf(tb_capture, "%02x", bytes[i]);
  fputc('\n', tb_capture);
}

void tb_capture_flush(void) {
  if (tb_capture) fflush(tb_capture);
}

/* An ACK toward the held QP that covers the held PSN */
static int tb_held_ack(const tb_dir *dir, const uint8_t *bytes, const tb_header *header) {
  uint32_t cum;
  int i;
  if (!dir->holds || !header->ok || header->opcode != TB_OP_ACK) return 0;
  cum = tb_be(bytes + header->th + 17, 3);
  for (i = 0; i < dir->holds; i++) {
    if (header->qpn != dir->hold_qpn[i]) continue;
    if (((cum + 1 - dir->hold_psn[i]) & TB_PSN_MASK) - 1u < 0x7FFFFFu) return 1;
  }
  return 0;
}

/* Set or clear a directed impairment of one opcode */
void tb_link_rule(int d, int opcode, int nth, int action, int delay) {
  int i;
  for (i = 0; i < TB_OP_RULES; i++) {
    tb_op_rule *rule = &tb_op_rules[d][i];
    if (action == TB_RULE_NONE) {
      rule->action = TB_RULE_NONE;
    } else if (rule->action == TB_RULE_NONE) {
      rule->opcode = opcode;
      rule->nth = nth;
      rule->action = action;
      rule->delay = delay;
      rule->seen = 0;
      return;
    }
  }
}

static int tb_op_rule_match(int d, const tb_header *header, int *delay) {
  int action = TB_RULE_NONE;
  int i;
  for (i = 0; i < TB_OP_RULES && header->ok; i++) {
    tb_op_rule *rule = &tb_op_rules[d][i];
    if (rule->action == TB_RULE_NONE || rule->opcode != header->opcode) continue;
    if (rule->seen++ == rule->nth) {
      action = rule->action;
      *delay = rule->delay;
    }
  }
  return action;
}

/* Impairments of one frame, decided on the direction's own seed */
static void tb_impair(int d, const uint8_t *bytes, int len, const tb_header *header,
                      unsigned long long cycle) {
  tb_dir *dir = &tb_dirs[d];
  int copies = 1;
  int copy;
  int request = header->ok && tb_is_request(header->opcode);
  tb_rule *rule;
  int delay = 0;
  int forced = tb_op_rule_match(d, header, &delay);
  uint8_t edited[8192];

  /* Rewrite an ACK as a peer without SACK ranges sends it */
  if (header->ok && header->opcode == TB_OP_ACK && tb_ack_mode[d] != TB_ACKS_KEPT &&
      len <= (int)sizeof(edited) && bytes[header->th + 20] != 0) {
    uint8_t *ext = edited + header->th + 16;
    uint32_t cum;
    memcpy(edited, bytes, (size_t)len);
    cum = tb_be(ext + 1, 3) | 0x1000000u;
    if (ext[0] == 0 && (tb_ack_mode[d] == TB_ACKS_ONE_NAK
                            ? tb_nak_cum[d][header->qpn % TB_QPN_SPACE] != cum
                            : tb_ack_mode[d] == TB_ACKS_FIRST_NAK &&
                                  tb_nak_cum[d][header->qpn % TB_QPN_SPACE] == 0)) {
      tb_nak_cum[d][header->qpn % TB_QPN_SPACE] = cum;
      ext[0] = TB_SYNDROME_SEQUENCE;
    }
    ext[4] = 0;
    memset(ext + 8, 0, 16);
    tb_fix_transport(edited, header);
    bytes = edited;
  }

  /* Drop an ACK toward a QP that covers a chosen PSN */
  if (header->ok && header->opcode == TB_OP_ACK) {
    uint32_t cum = tb_be(bytes + header->th + 17, 3);
    int i;
    for (i = 0; i < TB_ACK_DROPS; i++) {
      tb_ack_drop *drop = &tb_ack_drops[d][i];
      if (drop->copies == 0 || drop->qpn != header->qpn) continue;
      if (((cum + 1 - drop->psn) & TB_PSN_MASK) - 1u < 0x7FFFFFu) {
        drop->copies--;
        forced = TB_RULE_DROP;
        break;
      }
    }
  }

  /* Apply a directed drop before the random one, which keeps its draws */
  for (rule = request ? dir->drops : NULL; rule; rule = rule->next) {
    if (rule->copies != 0 && rule->qpn == header->qpn && rule->psn == header->psn) break;
  }
  if (rule || forced == TB_RULE_DROP || (int)(tb_dir_random(dir) % 1000) < dir->drop) {
    if (rule && rule->copies > 0) rule->copies--;
    if (rule) rule->dropped++;
    dir->count[TB_DROPPED]++;
    if (request) {
      dir->count[TB_DROPPED_DATA]++;
      dir->count[TB_DROPPED_BYTES] += header->pay_len;
    }
    return;
  }
  if ((int)(tb_dir_random(dir) % 1000) < dir->duplicate || forced == TB_RULE_DUPLICATE) {
    copies = 2;
    dir->count[TB_DUPLICATED]++;
  }
  for (copy = 0; copy < copies; copy++) {
    unsigned long long at = cycle + (unsigned long long)dir->delay;
    tb_frame *frame;
    int counted;
    if ((int)(tb_dir_random(dir) % 1000) < dir->reorder) {
      at += 100 + tb_dir_random(dir) % 1500;
      dir->count[TB_REORDERED]++;
    }
    if (copy) at += 50 + tb_dir_random(dir) % 500;
    if (forced != TB_RULE_NONE && copy + 1 == copies) at += (unsigned long long)delay;
    frame = tb_copy(bytes, len, at);

    /* Corrupt one byte after the transport header, so only the CRC fails */
    if (header->ok && (int)(tb_dir_random(dir) % 1000) < dir->corrupt) {
      int start = header->pay;
      int offset = start + (int)(tb_dir_random(dir) % (uint32_t)(len - start));
      frame->bytes[offset] ^= (uint8_t)(1u + tb_dir_random(dir) % 255u);
      frame->bad = 1;
      dir->count[TB_CORRUPTED]++;
    }
    if ((int)(tb_dir_random(dir) % 1000) < dir->mac_error) {
      frame->mac_error = 1;
      dir->count[TB_MAC_ERRORS]++;
    }

    /* Change one byte of a directed frame, behind a bad CRC or a good CRC with a MAC error */
    if (header->ok && (forced == TB_RULE_CORRUPT || forced == TB_RULE_MAC_ERROR)) {
      int start = header->pay_len > 0 ? header->pay : header->th + 16;
      int span = len - 4 - start;

      /* Damage only the CRC of a frame without payload, since a changed extension byte
         fails the header checksum first and is counted there */
      if (forced == TB_RULE_CORRUPT && header->pay_len == 0) {
        start = len - 4;
        span = 4;
      }
      if (span > 0) frame->bytes[start + (int)(tb_random() % (uint32_t)span)] ^= 0x5Au;
      if (forced == TB_RULE_CORRUPT) {
        frame->bad = 1;
        dir->count[TB_CORRUPTED]++;
      } else {
        tb_fix_transport(frame->bytes, header);
        frame->mac_error = 1;
        dir->count[TB_MAC_ERRORS]++;
      }
    }

    /* Mark CE on a counted request, or at the QP's own rate where one is set */
    counted = request && tb_ecn_next[d][header->qpn % TB_QPN_SPACE] > 0;
    if (counted) tb_ecn_next[d][header->qpn % TB_QPN_SPACE]--;
    if (header->ok && ((int)(tb_dir_random(dir) % 1000) <
                           (tb_ecn_qp[d][header->qpn % TB_QPN_SPACE] > 0
                                ? tb_ecn_qp[d][header->qpn % TB_QPN_SPACE] - 1
                                : dir->ecn) ||
                       counted)) {
      if (header->ipv6) {
        frame->bytes[header->ip + 1] |= 0x30u;
      } else {
        frame->bytes[header->ip + 1] |= 0x03u;
        tb_fix_ipv4(frame->bytes, header->ip);
      }
      dir->count[TB_MARKED]++;
    }
    if (tb_held_ack(dir, bytes, header)) {
      frame->next = NULL;
      tb_frame **tail = &dir->held;
      while (*tail) tail = &(*tail)->next;
      *tail = frame;
      dir->count[TB_HELD]++;
    } else {
      tb_enqueue(dir, frame);
    }
  }

  /* Forge a copy beyond the window, aimed at the canary buffer */
  if (header->ok && dir->canary_set && header->opcode >= 0x06u && header->opcode <= 0x0Bu &&
      (int)(tb_dir_random(dir) % 1000) < dir->forge) {
    tb_inv *inv = tb_requester(d, header->qpn);
    tb_frame *frame;
    if (inv) {
      frame = tb_copy(bytes, len, cycle + (unsigned long long)dir->delay + 20);
      tb_put_be(frame->bytes + header->th + 9, (inv->send_base + inv->max_sent + 300) & TB_PSN_MASK, 3);
      tb_put_be(frame->bytes + header->th + 16, dir->canary_va, 8);
      tb_put_be(frame->bytes + header->th + 24, dir->canary_key, 4);
      tb_fix_transport(frame->bytes, header);
      frame->forged = 1;
      dir->count[TB_FORGED]++;
      tb_enqueue(dir, frame);
    }
  }
}

/* Transmit beat accepted from engine d */
void tb_link_tx_beat(int d, long long cycle, const svBitVecVal *data, const svBitVecVal *keep,
                     int last, long long idle) {
  tb_dir *dir = &tb_dirs[d];
  int i;
  for (i = 0; i < 64; i++) {
    if (((keep[i / 32] >> (i % 32)) & 1u) && dir->build_len < (int)sizeof(dir->build)) {
      dir->build[dir->build_len++] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
    }
  }
  if (!last) return;

  {
    tb_header header = tb_parse(dir->build, dir->build_len);
    dir->count[TB_SENT]++;
    dir->count[TB_BYTES_SENT] += dir->build_len;
    tb_capture_frame(d, (unsigned long long)cycle, dir->build, dir->build_len);
    if (!header.ok) {
      tb_fail_text("transmitted frame does not parse");
    } else if (tb_is_request(header.opcode)) {
      tb_qp_frames[d][header.qpn % TB_QPN_SPACE]++;
      dir->count[TB_DATA_SENT]++;
      tb_qp_bytes[d][header.qpn % TB_QPN_SPACE] += header.pay_len;
      tb_data_bytes[d] += header.pay_len;
      if ((int)header.qpn == tb_trace_qpn[d] && tb_trace_count[d] < TB_TRACE_FRAMES) {
        tb_trace_entry *entry = &tb_trace_log[d][tb_trace_count[d]++];
        entry->psn = header.psn;
        entry->opcode = header.opcode;
        entry->oldest = tb_be(dir->build + header.th + 13, 3);
        entry->cycle = cycle;
      }
      tb_check_resend(d, &header, dir->build, (unsigned long long)idle, cycle);
    } else if (header.opcode == TB_OP_ACK) {
      tb_check_ack(d, dir->build, &header);
    } else if (header.opcode != TB_OP_CNP) {
      tb_qp_frames[d][header.qpn % TB_QPN_SPACE]++;

      /* Take a READ or atomic response as the answer of its request and those before it */
      if (header.opcode == TB_OP_READ_RESP || header.opcode == TB_OP_ATOMIC_RESP) {
        tb_inv *inv = tb_invs[d][gm_qp_remote(gm_peer(d), header.qpn) & 0xFFFFu];
        if (inv) tb_inv_answer(d, inv, (header.psn + 1 - inv->recv_base) & TB_PSN_MASK);
      }
    }
    tb_impair(d, dir->build, dir->build_len, &header, (unsigned long long)cycle);
  }
  dir->build_len = 0;
}

/* Pacing, stops and transmit ready of engine d for this cycle */
int tb_link_cycle(int d) {
  tb_dir *dir = &tb_dirs[d];
  if (dir->stop_left > 0) {
    dir->stop_left--;
    return 0;
  }
  if (dir->stop_rate && (int)(tb_dir_random(dir) % 100000) < dir->stop_rate) {
    dir->stop_left = dir->stop_min + (int)(tb_dir_random(dir) % (uint32_t)(dir->stop_max - dir->stop_min + 1));
    return 0;
  }
  if (dir->pace) {
    dir->rx_tokens += TB_BYTE_EIGHTHS_PER_CYCLE;
    if (dir->rx_tokens > 8 * 128) dir->rx_tokens = 8 * 128;
    dir->tx_tokens += TB_BYTE_EIGHTHS_PER_CYCLE;
    if (dir->tx_tokens > 8 * 128) dir->tx_tokens = 8 * 128;
    if (dir->tx_tokens < 0) return 0;
  }
  return (int)(tb_dir_random(dir) % 100) < dir->ready_pct;
}

void tb_link_tx_taken(int d, int bytes) {
  if (tb_dirs[d].pace) tb_dirs[d].tx_tokens -= 8 * bytes;
}

/* Next receive beat toward the engine that d sends to; 0 when none this cycle */
int tb_link_rx_beat(int d, long long cycle, svBitVecVal *data, svBitVecVal *keep, int *last,
                    int *user) {
  tb_dir *dir = &tb_dirs[d];
  tb_frame *frame;
  int base;
  int i;
  if (!dir->current) {
    if (!dir->queue || dir->queue->ready_at > (unsigned long long)cycle) return 0;
    dir->current = dir->queue;
    dir->queue = dir->queue->next;
    dir->beat = 0;

    /* Measure the wait in the link queue */
    {
      long long wait = cycle - (long long)dir->current->ready_at;
      dir->count[TB_RX_WAIT_SUM] += wait;
      dir->count[TB_RX_WAIT_FRAMES]++;
      if (wait > dir->count[TB_RX_WAIT_MAX]) dir->count[TB_RX_WAIT_MAX] = wait;
    }
  }
  if ((int)(tb_dir_random(dir) % 100) < dir->gap_pct) return 0;
  if (dir->pace && dir->rx_tokens < 0) return 0;
  frame = dir->current;
  base = 64 * dir->beat;
  for (i = 0; i < 16; i++) data[i] = 0;
  keep[0] = 0;
  keep[1] = 0;
  for (i = 0; i < 64 && base + i < frame->len; i++) {
    data[i / 4] |= (svBitVecVal)frame->bytes[base + i] << (8 * (i % 4));
    keep[i / 32] |= 1u << (i % 32);
  }
  *last = base + 64 >= frame->len;
  *user = *last && frame->mac_error;
  return 1;
}

/* Receive port state of one cycle, for the rates and the held-back runs */
void tb_link_rx_cycle(int d, long long cycle, int valid, int ready) {
  tb_dir *dir = &tb_dirs[d];
  int held = valid && !ready;
  dir->now = cycle;
  if (dir->current || (dir->queue && dir->queue->ready_at <= (unsigned long long)cycle)) {
    dir->count[TB_RX_BUSY_CYCLES]++;
  }
  if (valid && ready) dir->count[TB_RX_BEATS]++;
  if (valid) {
    if (!dir->count[TB_RX_VALID_CYCLES]) dir->first_valid = cycle;
    dir->last_valid = cycle;
    dir->count[TB_RX_VALID_CYCLES]++;
    dir->count[TB_RX_SPAN] = dir->last_valid - dir->first_valid + 1;
  }
  if (held) {
    dir->held_total++;
    dir->count[TB_RX_HELD_CYCLES]++;
    if (!dir->run_from) dir->run_from = cycle + 1;
    if (cycle + 2 - dir->run_from > dir->count[TB_RX_LONGEST_HELD]) {
      dir->count[TB_RX_LONGEST_HELD] = cycle + 2 - dir->run_from;
    }
  } else if (dir->run_from) {
    dir->run_begin[dir->runs % TB_HELD_RUNS] = dir->run_from - 1;
    dir->run_end[dir->runs % TB_HELD_RUNS] = cycle - 1;
    dir->runs++;
    dir->run_from = 0;
  }
  dir->held_at[cycle % TB_HELD_HISTORY] = dir->held_total;
}

void tb_link_rx_taken(int d, long long idle) {
  tb_dir *dir = &tb_dirs[d];
  tb_frame *frame = dir->current;
  if (!frame) return;
  /* Charge the bytes of the beat, as the transmit side does, so a paced link delivers at the
     rate it accepts */
  if (dir->pace) {
    int left = frame->len - 64 * dir->beat;
    dir->rx_tokens -= 8 * (left < 64 ? left : 64);
  }
  dir->beat++;
  if (64 * dir->beat < frame->len) return;
  dir->count[TB_DELIVERED]++;
  dir->count[TB_BYTES_DELIVERED] += frame->len;
  if (frame->cut) {
    dir->count[TB_CUT]++;
  } else if (frame->mac_error) {
    dir->count[TB_DELIVERED_MAC_ERROR]++;
  } else if (frame->bad) {
    dir->count[TB_DELIVERED_BAD_CRC]++;
  } else if (frame->forged) {
    dir->count[TB_DELIVERED_FORGED]++;
  } else if (!frame->quiet) {
    tb_delivered(gm_peer(d), frame, (unsigned long long)idle);
  }

  /* Bad copies of WRITE and READ response payload may be placed and overwritten */
  if ((frame->bad || frame->mac_error) && !frame->cut && !frame->quiet) {
    tb_header header = tb_parse(frame->bytes, frame->len);
    int engine = gm_peer(d);
    if (header.ok) {
      tb_read_bad_copy(engine, header.qpn, header.opcode, header.psn,
                       frame->bytes + header.th + 16, header.pay_len);
    }
    if (header.ok && header.opcode <= 0x05u) {
      tb_send_bad_copy(engine, header.qpn, frame->bytes + header.th + 16, header.pay_len);
    }
    if (header.ok && header.opcode >= 0x06u && header.opcode <= 0x0Bu) {
      uint64_t va = ((uint64_t)tb_be(frame->bytes + header.th + 16, 4) << 32) |
                    tb_be(frame->bytes + header.th + 20, 4);
      uint32_t key = tb_be(frame->bytes + header.th + 24, 4);
      int i;
      for (i = 0; i < header.pay_len; i++) {
        uint64_t pa;
        if (gm_translate(engine, key, va + (uint64_t)i, &pa)) {
          gm_page *page = gm_mem_page(&tb_memory[engine], pa, 1);
          if (page->allow[pa & (GM_PAGE - 1)] < 255) page->allow[pa & (GM_PAGE - 1)]++;
        }
      }
    }
  }
  free(frame->bytes);
  free(frame);
  dir->current = NULL;
}

/* An engine reset: its partial transmit frame is lost and its counters restart */
void tb_link_engine_reset(int engine) {
  tb_dir *out = &tb_dirs[engine];
  tb_dir *in = &tb_dirs[gm_peer(engine)];
  uint32_t qpn;
  for (qpn = 0; qpn < GM_QPS; qpn++) {
    if (tb_invs[engine][qpn]) tb_invs[engine][qpn]->bitmap_held = 0;
  }
  tb_bitmaps_lent[engine] = 0;
  out->build_len = 0;
  out->count[TB_SENT] = 0;
  out->count[TB_DATA_SENT] = 0;
  out->count[TB_BYTES_SENT] = 0;
  in->count[TB_DELIVERED] = 0;
  in->count[TB_BYTES_DELIVERED] = 0;
  in->count[TB_CUT] = 0;
  in->count[TB_DELIVERED_BAD_CRC] = 0;
  in->count[TB_DELIVERED_MAC_ERROR] = 0;
  in->count[TB_DELIVERED_FORGED] = 0;
  if (in->current && in->beat > 0) in->current->cut = 1;
}

/* A frame no engine accepts: broadcast destination, counted as a destination MAC drop */
void tb_link_inject_foreign(int d, long long cycle) {
  uint8_t bytes[64];
  memset(bytes, 0, sizeof(bytes));
  memset(bytes, 0xFF, 6);
  tb_put_be(bytes + 6, tb_addresses[d].mac, 6);
  tb_put_be(bytes + 12, 0x0800u, 2);
  bytes[14] = 0x45;
  tb_put_be(bytes + 16, 50, 2);
  bytes[22] = 64;
  bytes[23] = 17;
  tb_fix_ipv4(bytes, 14);
  tb_enqueue(&tb_dirs[d], tb_copy(bytes, 64, (unsigned long long)cycle));
}

/* A request the bench sends in place of engine d, over IPv4 without a tag */
static tb_frame *tb_inject(int d, long long cycle, const uint8_t *transport, int len, int forged) {
  uint8_t bytes[8192];
  int udp_len = 8 + len + 4;
  tb_header header;
  memset(bytes, 0, 42);
  tb_put_be(bytes, tb_addresses[gm_peer(d)].mac, 6);
  tb_put_be(bytes + 6, tb_addresses[d].mac, 6);
  tb_put_be(bytes + 12, 0x0800u, 2);
  bytes[14] = 0x45;
  tb_put_be(bytes + 16, (uint64_t)(20 + udp_len), 2);
  tb_put_be(bytes + 20, 0x4000u, 2);
  bytes[22] = 64;
  bytes[23] = 17;
  tb_put_be(bytes + 26, tb_addresses[d].ipv4, 4);
  tb_put_be(bytes + 30, tb_addresses[gm_peer(d)].ipv4, 4);
  tb_fix_ipv4(bytes, 14);
  tb_put_be(bytes + 34, 0xC000u, 2);
  tb_put_be(bytes + 36, 0x4744u, 2);
  tb_put_be(bytes + 38, (uint64_t)udp_len, 2);
  memcpy(bytes + 42, transport, (size_t)len);
  header = tb_parse(bytes, 42 + len + 4);
  if (!header.ok) {
    tb_fail_text("bench request frame does not parse");
    return NULL;
  }
  tb_fix_transport(bytes, &header);
  {
    tb_frame *frame = tb_copy(bytes, 42 + len + 4,
                              (unsigned long long)cycle + (unsigned long long)tb_dirs[d].delay);
    frame->forged = forged;
    if (forged) tb_dirs[d].count[TB_FORGED]++;
    tb_enqueue(&tb_dirs[d], frame);
    return frame;
  }
}

void tb_link_inject_request(int d, long long cycle, const uint8_t *transport, int len) {
  tb_inject(d, cycle, transport, len, 0);
}

/* A WRITE only of 64 bytes from engine d's address to QP qpn of the other engine, at a chosen
   PSN, aimed at a buffer no message owns */
void tb_link_inject_forged(int d, long long cycle, int qpn, int psn, int oldest, long long va,
                           int key) {
  uint8_t transport[16 + 16 + 64];
  int i;
  memset(transport, 0, sizeof(transport));
  transport[0] = 0x0Au;
  transport[1] = 0x81u;
  tb_put_be(transport + 5, (uint32_t)qpn, 3);
  tb_put_be(transport + 9, (uint32_t)psn & TB_PSN_MASK, 3);
  tb_put_be(transport + 13, (uint32_t)oldest & TB_PSN_MASK, 3);
  tb_put_be(transport + 16, (uint64_t)va, 8);
  tb_put_be(transport + 24, (uint32_t)key, 4);
  tb_put_be(transport + 28, 64, 4);
  for (i = 0; i < 64; i++) transport[32 + i] = (uint8_t)tb_random();
  tb_inject(d, cycle, transport, (int)sizeof(transport), 1);
}

/* A packet of any opcode from engine d's address to QP qpn of the other engine, with an
   extension and payload of random bytes, that no monitor follows. Damage 1 spoils the CRC, 2 sets
   the MAC error, 3 ends the frame a few bytes before its IP length and 4 runs it past it. */
enum { TB_DAMAGE_NONE, TB_DAMAGE_CRC, TB_DAMAGE_MAC, TB_DAMAGE_SHORT, TB_DAMAGE_LONG };

void tb_link_inject_packet(int d, long long cycle, int opcode, int qpn, int psn, int pay_len,
                           int damage) {
  uint8_t transport[16 + 32 + 4096 + 64];
  int ext = opcode >= 0 && opcode <= (int)TB_OP_CNP ? tb_ext_len[opcode] : 0;
  int len = 16 + ext + pay_len;
  tb_dir *dir = &tb_dirs[d];
  tb_frame *frame;
  int i;
  if (pay_len < 0 || pay_len > 4096) {
    tb_fail_text("bench packet payload out of range");
    return;
  }
  memset(transport, 0, sizeof(transport));
  transport[0] = (uint8_t)opcode;
  transport[1] = 0x81u;
  tb_put_be(transport + 5, (uint32_t)qpn, 3);
  tb_put_be(transport + 9, (uint32_t)psn & TB_PSN_MASK, 3);
  for (i = 16; i < len; i++) transport[i] = (uint8_t)tb_random();
  frame = tb_inject(d, cycle, transport, len, 0);
  if (!frame) return;

  /* Damage the queued frame */
  frame->quiet = 1;
  if (damage == TB_DAMAGE_CRC) {
    frame->bytes[frame->len - 1] ^= 0x5Au;
    frame->bad = 1;
    dir->count[TB_CORRUPTED]++;
  } else if (damage == TB_DAMAGE_MAC) {
    frame->mac_error = 1;
    dir->count[TB_MAC_ERRORS]++;
  } else if (damage == TB_DAMAGE_SHORT) {
    frame->len -= 8;
  } else if (damage == TB_DAMAGE_LONG) {
    uint8_t *longer = (uint8_t *)calloc(1, (size_t)frame->len + 8);
    memcpy(longer, frame->bytes, (size_t)frame->len);
    free(frame->bytes);
    frame->bytes = longer;
    frame->len += 8;
  }
}

/* A frame of one beat, given byte by byte from bit 0, that no monitor follows */
void tb_link_inject_raw(int d, long long cycle, const svBitVecVal *data, int len) {
  uint8_t bytes[64];
  tb_frame *frame;
  int i;
  if (len < 1 || len > 64) {
    tb_fail_text("bench raw frame length out of range");
    return;
  }
  for (i = 0; i < len; i++) bytes[i] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
  frame = tb_copy(bytes, len, (unsigned long long)cycle + (unsigned long long)tb_dirs[d].delay);
  frame->quiet = 1;
  tb_enqueue(&tb_dirs[d], frame);
}

/* Drop the next copies of one PSN sent toward a QP; a negative count drops every copy */
void tb_link_drop_psn(int d, int qpn, int psn, int copies) {
  tb_rule *rule = (tb_rule *)calloc(1, sizeof(tb_rule));
  rule->qpn = (uint32_t)qpn;
  rule->psn = (uint32_t)psn & TB_PSN_MASK;
  rule->copies = copies;
  rule->next = tb_dirs[d].drops;
  tb_dirs[d].drops = rule;
}

/* Copies the rules for one PSN toward a QP have dropped so far */
int tb_link_drop_count(int d, int qpn, int psn) {
  int count = 0;
  tb_rule *rule;
  for (rule = tb_dirs[d].drops; rule; rule = rule->next) {
    if (rule->qpn == (uint32_t)qpn && rule->psn == ((uint32_t)psn & TB_PSN_MASK)) count += rule->dropped;
  }
  return count;
}

/* Let every later copy toward one QP through */
void tb_link_drop_stop(int d, int qpn) {
  tb_rule *rule;
  for (rule = tb_dirs[d].drops; rule; rule = rule->next) {
    if (rule->qpn == (uint32_t)qpn) rule->copies = 0;
  }
}

void tb_link_drop_clear(int d) {
  while (tb_dirs[d].drops) {
    tb_rule *next = tb_dirs[d].drops->next;
    free(tb_dirs[d].drops);
    tb_dirs[d].drops = next;
  }
}

/* Hold back every ACK toward a QP whose cum_psn reaches a PSN, until released */
void tb_link_hold_acks(int d, int qpn, int psn) {
  tb_dir *dir = &tb_dirs[d];
  if (dir->holds == TB_HOLDS) {
    tb_fail_text("more QPs with held ACKs than the link keeps");
    return;
  }
  dir->hold_qpn[dir->holds] = (uint32_t)qpn;
  dir->hold_psn[dir->holds] = (uint32_t)psn & TB_PSN_MASK;
  dir->holds++;
}

int tb_link_held(int d) {
  int count = 0;
  tb_frame *frame;
  for (frame = tb_dirs[d].held; frame; frame = frame->next) count++;
  return count;
}

/* Deliver the held ACKs in their order, the first one ready at a given cycle */
void tb_link_release(int d, long long at) {
  tb_dir *dir = &tb_dirs[d];
  unsigned long long ready = (unsigned long long)at;
  dir->holds = 0;
  while (dir->held) {
    tb_frame *frame = dir->held;
    dir->held = frame->next;
    frame->ready_at = ready++;
    tb_enqueue(dir, frame);
  }
}

/* Whether engine e has sent an ACK with SACK ranges for its QP qpn, and its requester bitmaps */
int tb_link_qp_sacked(int engine, int qpn) {
  tb_inv *inv = tb_invs[engine][qpn & 0xFFFF];
  return inv ? inv->sack_sent : 0;
}

int tb_link_bitmaps_lent(int engine) { return tb_bitmaps_lent[engine]; }

/* Sequence NAKs engine e has sent for its QP qpn */
int tb_link_qp_sequence_naks(int engine, int qpn) {
  tb_inv *inv = tb_invs[engine][qpn & 0xFFFF];
  return inv ? inv->sequence_naks : 0;
}

/* Whether a request PSN toward a QP has left engine d (bit 0) and reached the QP intact (bit 1) */
int tb_link_psn_state(int d, int qpn, int psn) {
  tb_inv *sender = tb_requester(d, (uint32_t)qpn);
  tb_inv *receiver = tb_invs[gm_peer(d)][qpn & 0xFFFF];
  int state = 0;
  if (sender) {
    uint32_t offset = ((uint32_t)psn - sender->send_base) & TB_PSN_MASK;
    if (offset < TB_TRACK_PSNS && tb_bit(sender->sent, offset)) state |= 1;
  }
  if (receiver) {
    uint32_t offset = ((uint32_t)psn - receiver->recv_base) & TB_PSN_MASK;
    if (offset < TB_TRACK_PSNS && tb_bit(receiver->delivered, offset)) state |= 2;
  }
  return state;
}

/* ACKs in direction d as sent, without SACK ranges (1), or without them and with the first
   ACK that shows a gap at each cum_psn (2) or of each QP (3) turned into a sequence NAK */
void tb_link_ack_mode(int d, int mode) {
  tb_ack_mode[d] = mode;
  memset(tb_nak_cum[d], 0, sizeof(tb_nak_cum[d]));
}

/* Drop the next copies of ACKs toward a QP whose cum_psn covers a PSN; 0 copies clears them */
void tb_link_drop_acks(int d, int qpn, int psn, int copies) {
  int i;
  for (i = 0; i < TB_ACK_DROPS; i++) {
    tb_ack_drop *drop = &tb_ack_drops[d][i];
    if (copies == 0) {
      drop->copies = 0;
    } else if (drop->copies == 0) {
      drop->qpn = (uint32_t)qpn;
      drop->psn = (uint32_t)psn & TB_PSN_MASK;
      drop->copies = copies;
      return;
    }
  }
  if (copies != 0) tb_fail_text("more ACK drop rules than the link keeps");
}

/* Record the requests sent in direction d toward one QP from now on */
void tb_link_trace(int d, int qpn) {
  if (!tb_trace_log[d]) {
    tb_trace_log[d] = (tb_trace_entry *)calloc(TB_TRACE_FRAMES, sizeof(tb_trace_entry));
  }
  tb_trace_qpn[d] = qpn;
  tb_trace_count[d] = 0;
}

int tb_link_trace_count(int d) { return tb_trace_count[d]; }

/* One field of a recorded request: PSN, opcode, oldest_psn or the cycle of its last beat */
long long tb_link_trace_field(int d, int index, int which) {
  const tb_trace_entry *entry;
  if (index < 0 || index >= tb_trace_count[d]) return -1;
  entry = &tb_trace_log[d][index];
  switch (which) {
    case TB_TRACE_PSN: return entry->psn;
    case TB_TRACE_OPCODE: return entry->opcode;
    case TB_TRACE_OLDEST: return entry->oldest;
    default: return entry->cycle;
  }
}

int tb_link_busy(int d) {
  return tb_dirs[d].queue != NULL || tb_dirs[d].current != NULL || tb_dirs[d].held != NULL;
}

#ifdef __cplusplus
}
#endif
