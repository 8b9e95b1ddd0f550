/* Top-level testbench SEND set-up and checks */

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "tb_host.h"

#ifdef __cplusplus
extern "C" {
#endif

long long tb_qpc_base(void);

/* Address of a queue slot from the QP's CFG: send queue at 48 and 18, receive queue at 56 and 19 */
static uint64_t tb_send_slot(int engine, int qpn, int index, int base_at, int log_at) {
  uint8_t line[64];
  int i;
  for (i = 0; i < 64; i++) {
    uint64_t addr = (uint64_t)tb_qpc_base() + (uint64_t)qpn * GM_LINE_BYTES + (uint64_t)i;
    line[i] = gm_mem_get(gm_image(engine), addr);
  }
  return gm_get_le(line + base_at, 8) + 64ull * ((uint64_t)index & ((1ull << line[log_at]) - 1));
}

/* Receive WQE in its ring slot */
void tb_rwqe(int engine, int qpn, int index, long long addr, int len, int lkey) {
  uint8_t wqe[64];
  memset(wqe, 0, sizeof(wqe));
  gm_put_le(wqe, (uint64_t)addr, 8);
  gm_put_le(wqe + 8, (uint64_t)(uint32_t)len, 4);
  gm_put_le(wqe + 12, (uint64_t)(uint32_t)lkey, 4);
  gm_put_le(wqe + 16, (uint64_t)index, 2);
  tb_setup(engine, tb_send_slot(engine, qpn, index, 56, 19), wqe, 64);
}

/* Send sequence number of a SEND WQE already in its slot, bytes 36 to 39 */
void tb_wqe_ssn(int engine, int qpn, int index, int ssn) {
  uint8_t bytes[4];
  gm_put_le(bytes, (uint64_t)(uint32_t)ssn, 4);
  tb_setup(engine, tb_send_slot(engine, qpn, index, 48, 18) + 36, bytes, 4);
}

/* RNR retry limit and RNR delay of a line not yet loaded, CFG bytes 22, 30 and 31 */
void tb_qp_rnr(int engine, int qpn, int limit, int delay) {
  uint64_t addr = (uint64_t)tb_qpc_base() + (uint64_t)qpn * GM_LINE_BYTES;
  uint8_t bytes[2];
  bytes[0] = (uint8_t)limit;
  tb_setup(engine, addr + 22, bytes, 1);
  gm_put_le(bytes, (uint64_t)(uint32_t)delay, 2);
  tb_setup(engine, addr + 30, bytes, 2);
}

/* A line whose fill failed reads as zeros, so the model takes the QP as RESET */
void tb_ctx_failed(int engine, int qpn) {
  gm_mem_put(gm_image(engine), (uint64_t)tb_qpc_base() + (uint64_t)qpn * GM_LINE_BYTES, 0);
  gm_qp_load(engine, (uint32_t)qpn);
}

/* A SEND held for want of a receive WQE that will never be posted */
void tb_send_give_up(int engine, int qpn) { gm_send_give_up(engine, (uint32_t)qpn); }

/* A QP moved to error by MODIFY: its receive WQEs are flushed */
void tb_qp_fail(int engine, int qpn) { gm_qp_fail(engine, (uint32_t)qpn); }

/* A bad copy of a SEND packet may be placed before its CRC fails, and is written again */
void tb_send_bad_copy(int engine, uint32_t qpn, const uint8_t *ext, int pay_len) {
  uint32_t ssn = 0;
  uint32_t offset = 0;
  uint32_t key;
  uint64_t addr;
  uint32_t len;
  int i;

  /* Take ssn and offset from the extension, in network order */
  for (i = 0; i < 4; i++) {
    ssn = (ssn << 8) | ext[i];
    offset = (offset << 8) | ext[4 + i];
  }
  if (!gm_send_target_of(engine, qpn & 0xFFFFu, ssn, &key, &addr, &len)) return;
  for (i = 0; i < pay_len && offset + (uint32_t)i < len; i++) {
    uint64_t pa;
    if (gm_translate(engine, key, addr + offset + (uint64_t)i, &pa)) {
      gm_page *page = gm_mem_page(&tb_memory[engine], pa, 1);
      if (page->allow[pa & (GM_PAGE - 1)] < 255) page->allow[pa & (GM_PAGE - 1)]++;
    }
  }
}

static void tb_send_put_be(uint8_t *bytes, uint32_t value, int count) {
  int i;
  for (i = count - 1; i >= 0; i--) {
    bytes[i] = (uint8_t)value;
    value >>= 8;
  }
}

/* Packets first to first + count - 1 of a SEND that the bench sends in place of QP qpn of engine
   d, with payload from engine d's buffer. With expect set the model takes the message as placed.
   Returns the number of packets of the message */
int tb_send_inject(int d, int qpn, int psn, int opcode, int ssn, int imm, int key, long long va,
                   int len, int first, int count, long long cycle, int expect) {
  int mtu = gm_qp_mtu(d, (uint32_t)qpn);
  int packets = len == 0 ? 1 : (len + mtu - 1) / mtu;
  int with_imm = opcode == GM_WQE_SEND_IMM;
  int i;
  if (expect) {
    uint8_t wqe[64];
    memset(wqe, 0, sizeof(wqe));
    wqe[0] = (uint8_t)opcode;
    gm_put_le(wqe + 4, (uint64_t)(uint32_t)len, 4);
    gm_put_le(wqe + 8, (uint64_t)va, 8);
    gm_put_le(wqe + 28, (uint64_t)(uint32_t)key, 4);
    gm_put_le(wqe + 32, (uint64_t)(uint32_t)imm, 4);
    gm_put_le(wqe + 36, (uint64_t)(uint32_t)ssn, 4);
    gm_send_injected(d, (uint32_t)qpn, wqe);
  }

  /* Build each packet: base header, SEND extension, payload */
  for (i = first; i < first + count && i < packets; i++) {
    uint8_t transport[16 + 12 + 4096];
    int offset = i * mtu;
    int size = i + 1 < packets ? mtu : len - offset;
    int ext = 8;
    int j;
    memset(transport, 0, 28);
    if (packets == 1) {
      transport[0] = with_imm ? 0x05 : 0x04;
    } else if (i == 0) {
      transport[0] = 0x00;
    } else if (i + 1 < packets) {
      transport[0] = 0x01;
    } else {
      transport[0] = with_imm ? 0x03 : 0x02;
    }
    if (transport[0] == 0x03 || transport[0] == 0x05) ext = 12;
    transport[1] = (uint8_t)((i + 1 == packets ? 0x80u : 0u) | 1u);
    tb_send_put_be(transport + 5, gm_qp_remote(d, (uint32_t)qpn), 3);
    tb_send_put_be(transport + 9, (uint32_t)(psn + i) & 0xFFFFFFu, 3);
    tb_send_put_be(transport + 13, (uint32_t)psn & 0xFFFFFFu, 3);
    tb_send_put_be(transport + 16, (uint32_t)ssn, 4);
    tb_send_put_be(transport + 20, (uint32_t)offset, 4);
    if (ext == 12) tb_send_put_be(transport + 24, (uint32_t)imm, 4);
    for (j = 0; j < size; j++) {
      uint64_t pa;
      transport[16 + ext + j] =
          gm_translate(d, (uint32_t)key, (uint64_t)va + (uint64_t)(offset + j), &pa)
              ? gm_mem_get(gm_image(d), pa)
              : 0;
    }
    tb_link_inject_request(d, cycle, transport, 16 + ext + size);
  }
  return packets;
}

/* Transmit order of each requester QP */

#define TB_ORDER_PSNS 65536u
#define TB_ORDER_HALF 0x800000u
#define TB_ORDER_TRIGGERS 1024
#define TB_ORDER_FAULTS 4
#define TB_ORDER_SHOWN 8
#define TB_ORDER_HISTORY 24
#define TB_ORDER_READ_REQ 0x0Cu
#define TB_SYNDROME_SEQUENCE 0x01u
#define TB_SYNDROME_RNR 0x02u
#define TB_SYNDROME_SELECTIVE 0x05u

/* Kinds of round: none open, a go-back that sends every outstanding PSN, or holes and single PSNs */
enum { TB_ROUND_NONE, TB_ROUND_GOBACK, TB_ROUND_SELECTED };

/* Events that can start a round: a go-back from a PSN, a round of holes, one PSN alone, or the
   resend from a receiver-not-ready NAK's PSN after its wait */
enum { TB_EVENT_GOBACK, TB_EVENT_HOLES, TB_EVENT_SINGLE, TB_EVENT_RNR };

/* Rounds started by a frame taken, rounds taken as a timeout's, READ re-requests drawn by responses,
   and passes of covered READ and atomic resends taken as a timeout's */
enum { TB_ORDER_TRIGGERED, TB_ORDER_TIMEOUT, TB_ORDER_REREQUEST, TB_ORDER_READ_TIMEOUT, TB_ORDER_KINDS };

typedef struct {
  int kind;
  uint32_t from;
  uint32_t to;
} tb_order_event;

typedef struct {
  uint32_t base;
  uint32_t next;
  uint32_t last;
  int round;
  uint32_t round_to;
  uint32_t round_end;
  int sel_valid;
  uint32_t sel_psn;
  int rnr_wait;
  uint32_t rnr_psn;
  int events;
  tb_order_event event[TB_ORDER_TRIGGERS];
  uint32_t cum;
  uint32_t floor;
  int bitmap;
  int faults;
  int read_pass;
  uint32_t read_last;
  uint32_t read_range;
  uint32_t mark_end;
  int fallback;
  uint32_t fallback_at;
  uint8_t marked[TB_ORDER_PSNS / 8];
  uint8_t sent[TB_ORDER_PSNS / 8];
  uint8_t noted[TB_ORDER_PSNS / 8];
  int notes;
  char note[TB_ORDER_HISTORY][112];
} tb_order;

static tb_order *tb_orders[GM_ENGINES][GM_QPS];
static long long tb_order_counts[GM_ENGINES][TB_ORDER_KINDS];
static int tb_order_shown;

static int tb_order_bit(const uint8_t *map, uint32_t offset) {
  return offset < TB_ORDER_PSNS && ((map[offset >> 3] >> (offset & 7)) & 1u);
}

static int tb_order_marked(const tb_order *order, uint32_t offset) {
  return tb_order_bit(order->marked, offset);
}

/* A PSN the requester may leave out of a round: acknowledged by an ACK or a response, or marked */
static int tb_order_settled(const tb_order *order, uint32_t offset) {
  return offset < order->cum || offset < order->floor || tb_order_marked(order, offset);
}

static uint32_t tb_order_be(const uint8_t *bytes, int count) {
  uint32_t value = 0;
  int i;
  for (i = 0; i < count; i++) value = (value << 8) | bytes[i];
  return value;
}

/* Keep the last frames and resends of a QP, printed with its first fault */
static void tb_order_note(tb_order *order, const char *format, ...) {
  va_list args;
  va_start(args, format);
  vsnprintf(order->note[order->notes++ % TB_ORDER_HISTORY], sizeof(order->note[0]), format, args);
  va_end(args);
}

static void tb_order_fail(int engine, uint32_t qpn, tb_order *order, const char *text) {
  char full[512];
  int i;
  if (order->faults++ >= TB_ORDER_FAULTS) return;
  snprintf(full, sizeof(full), "engine %d QP %u %s (transmit order)", engine, qpn, text);
  tb_fail_text(full);
  if (order->faults > 1) return;

  /* Print what led to the first fault */
  printf("tb: order: engine %d QP %u history before the fault, PSNs as offsets from 0x%06x:\n",
         engine, qpn, order->base);
  for (i = order->notes > TB_ORDER_HISTORY ? order->notes - TB_ORDER_HISTORY : 0; i < order->notes; i++) {
    printf("tb: order:   %s\n", order->note[i % TB_ORDER_HISTORY]);
  }
}

/* A QP connected at send_psn starts with no PSN sent */
void tb_order_qp(int engine, uint32_t qpn, uint32_t send_psn) {
  tb_order *order = tb_orders[engine][qpn & 0xFFFFu];
  if (!order) {
    order = (tb_order *)malloc(sizeof(tb_order));
    tb_orders[engine][qpn & 0xFFFFu] = order;
  }
  memset(order, 0, sizeof(tb_order));
  order->base = send_psn & TB_PSN_MASK;
}

/* The lowest offset from which every PSN up to offset is settled or a READ that has had a response */
static uint32_t tb_order_clear_from(int engine, uint32_t qpn, const tb_order *order, uint32_t offset,
                                    uint32_t lowest) {
  while (offset > lowest) {
    uint32_t below = offset - 1;
    if (!tb_order_settled(order, below) &&
        !tb_read_answered(engine, qpn, (order->base + below) & TB_PSN_MASK)) {
      break;
    }
    offset = below;
  }
  return offset;
}

/* The oldest waiting event that can start a round whose first resend is offset, or -1. A go-back
   starts at its PSN and passes over settled PSNs only, a round of holes starts below the highest
   mark, and a single resend is its own PSN. */
static int tb_order_match(int engine, uint32_t qpn, const tb_order *order, uint32_t offset,
                          int *goback) {
  uint32_t lowest = offset;
  uint32_t clear;
  int found = -1;
  int i;
  for (i = 0; i < order->events; i++) {
    if ((order->event[i].kind == TB_EVENT_GOBACK || order->event[i].kind == TB_EVENT_RNR) &&
        order->event[i].from < lowest) {
      lowest = order->event[i].from;
    }
  }
  clear = tb_order_clear_from(engine, qpn, order, offset, lowest);
  *goback = 1;
  for (i = 0; i < order->events; i++) {
    const tb_order_event *event = &order->event[i];
    int backward = event->kind == TB_EVENT_GOBACK || event->kind == TB_EVENT_RNR;
    int fits = (event->kind == TB_EVENT_HOLES && event->from <= offset && offset < event->to) ||
               (event->kind == TB_EVENT_SINGLE && event->from == offset) ||
               (backward && event->from <= offset && event->from >= clear);
    if (!fits) continue;
    if (!backward) *goback = 0;
    if (found < 0) found = i;
  }
  return found;
}

/* Every PSN a go-back leaves out between two of its resends must be settled */
static void tb_order_gap(int engine, uint32_t qpn, tb_order *order, uint32_t from, uint32_t to,
                         long long cycle) {
  uint32_t offset;
  char text[256];
  for (offset = from; offset < to; offset++) {
    if (tb_order_settled(order, offset)) continue;

    /* Leave READ re-requests, which take no place in the round, to the READ check */
    if (tb_read_answered(engine, qpn, (order->base + offset) & TB_PSN_MASK)) continue;
    snprintf(text, sizeof(text),
             "left PSN 0x%06x out of a go-back: PSN 0x%06x went at cycle %lld with it neither "
             "acknowledged nor marked",
             (order->base + offset) & TB_PSN_MASK, (order->base + to) & TB_PSN_MASK, cycle);
    tb_order_fail(engine, qpn, order, text);
    return;
  }
}

/* A request leaving engine's QP qpn, first copy or resend */
void tb_order_sent(int engine, uint32_t qpn, uint8_t opcode, uint32_t psn, long long cycle) {
  tb_order *order = tb_orders[engine][qpn & 0xFFFFu];
  uint32_t offset;
  uint32_t lowest;
  char text[256];
  if (!order) return;
  offset = (psn - order->base) & TB_PSN_MASK;
  if (offset >= TB_ORDER_PSNS) return;

  /* Check that first copies leave in PSN order, none overtaken */
  if (!tb_order_bit(order->sent, offset)) {
    if (offset != order->next) {
      snprintf(text, sizeof(text),
               "sent the first copy of PSN 0x%06x at cycle %lld while PSN 0x%06x had not left",
               psn, cycle, (order->base + order->next) & TB_PSN_MASK);
      tb_order_fail(engine, qpn, order, text);
    }
    order->sent[offset >> 3] |= (uint8_t)(1u << (offset & 7));
    while (tb_order_bit(order->sent, order->next)) order->next++;
    return;
  }

  tb_order_note(order, "cycle %lld resend +%u (round %d, last +%u, round_end +%u, %d events)", cycle,
                offset, order->round, order->last, order->round_end, order->events);

  /* Let a READ re-request for missing responses repeat its PSN or come between resends */
  if (opcode == TB_ORDER_READ_REQ && tb_read_answered(engine, qpn, psn)) {
    tb_order_counts[engine][TB_ORDER_REREQUEST]++;
    return;
  }

  /* Take a resend of a selective NAK's own PSN as a round of its own, which may come between the
     resends of another round, unless it is the next PSN of an open go-back */
  {
    int i;
    for (i = 0; i < order->events; i++) {
      int next_of_goback;
      if (order->event[i].kind != TB_EVENT_SINGLE || order->event[i].from != offset) continue;
      next_of_goback = order->round == TB_ROUND_GOBACK && offset > order->last &&
                       tb_order_clear_from(engine, qpn & 0xFFFFu, order, offset, order->last + 1) ==
                           order->last + 1;
      tb_order_counts[engine][TB_ORDER_TRIGGERED]++;
      memmove(&order->event[i], &order->event[i + 1],
              sizeof(tb_order_event) * (size_t)(order->events - i - 1));
      order->events--;
      if (next_of_goback || order->round == TB_ROUND_NONE) order->last = offset;
      return;
    }
  }

  /* Continue the open round in PSN order, a round of holes only up to its highest mark. The
     check does not close a go-back, so a round of holes waiting for this PSN is taken here too.
     Otherwise that event stays and claims a later timeout's resend. */
  if (order->round != TB_ROUND_NONE && offset > order->last &&
      (order->round == TB_ROUND_GOBACK || offset < order->round_to)) {
    if (order->round == TB_ROUND_GOBACK) {
      int i;
      tb_order_gap(engine, qpn, order, order->last + 1, offset, cycle);
      for (i = 0; i < order->events; i++) {
        if (order->event[i].kind != TB_EVENT_HOLES || order->event[i].from > offset ||
            offset >= order->event[i].to) {
          continue;
        }
        tb_order_counts[engine][TB_ORDER_TRIGGERED]++;
        memmove(&order->event[i], &order->event[i + 1],
                sizeof(tb_order_event) * (size_t)(order->events - i - 1));
        order->events--;
        break;
      }
    }
    order->last = offset;
    return;
  }

  /* Start a round on a NAK or an ACK with SACK ranges taken since the last round started, which
     fits the PSN the round starts at */
  {
    int goback;
    int found = tb_order_match(engine, qpn & 0xFFFFu, order, offset, &goback);
    if (found >= 0) {
      int kept = 0;
      int i;
      tb_order_counts[engine][TB_ORDER_TRIGGERED]++;
      order->round = goback ? TB_ROUND_GOBACK : TB_ROUND_SELECTED;
      order->round_to = order->event[found].to;
      if (order->event[found].kind == TB_EVENT_RNR) order->rnr_wait = 0;

      /* Close the window of selective resends up to the PSNs sent so far, which the requester's
         own round end cannot be before */
      if (goback) {
        order->sel_valid = 0;
        memset(order->noted, 0, sizeof(order->noted));
        if (order->next > order->round_end) order->round_end = order->next;
      }

      /* Drop the event used and the go-backs and holes taken before it. The requester takes its
         events in arrival order, so an older one that does not fit this round acted only as an
         ACK or started a round that was withdrawn whole. */
      for (i = 0; i < order->events; i++) {
        if (i == found || (i < found && order->event[i].kind != TB_EVENT_SINGLE)) continue;
        order->event[kept++] = order->event[i];
      }
      order->events = kept;
      order->last = offset;
      return;
    }
  }

  /* Otherwise only a timeout starts a round, at the oldest PSN neither acknowledged nor marked */
  lowest = order->cum > order->floor ? order->cum : order->floor;
  while (lowest < order->next && tb_order_marked(order, lowest)) lowest++;
  if (offset <= lowest) {
    tb_order_counts[engine][TB_ORDER_TIMEOUT]++;
    if (tb_order_shown++ < TB_ORDER_SHOWN) {
      printf("tb: order: engine %d QP %u sent PSN 0x%06x again at cycle %lld with no NAK or SACK "
             "range since its last round, taken as a timeout's round\n",
             engine, qpn, psn, cycle);
    }
    order->round = TB_ROUND_GOBACK;
    order->last = offset;
    order->sel_valid = 0;
    order->rnr_wait = 0;
    memset(order->noted, 0, sizeof(order->noted));
    if (order->next > order->round_end) order->round_end = order->next;
    return;
  }
  snprintf(text, sizeof(text),
           "sent PSN 0x%06x again at cycle %lld after PSN 0x%06x of its round, with no NAK, SACK "
           "range or timeout that starts a round there (oldest outstanding PSN 0x%06x, %d events "
           "waiting)",
           psn, cycle, (order->base + order->last) & TB_PSN_MASK, (order->base + lowest) & TB_PSN_MASK,
           order->events);
  tb_order_fail(engine, qpn, order, text);
  order->round = TB_ROUND_SELECTED;
  order->last = offset;
}

static void tb_order_event_add(tb_order *order, int kind, uint32_t from, uint32_t to) {
  if (order->events >= TB_ORDER_TRIGGERS) return;
  order->event[order->events].kind = kind;
  order->event[order->events].from = from < TB_ORDER_PSNS ? from : 0;
  order->event[order->events].to = to;
  order->events++;
}

/* An ACK or NAK taken by engine's QP qpn, after the link has followed the bitmap pool */
void tb_order_ack(int engine, uint32_t qpn, const uint8_t *ext, int ignored, int bitmap) {
  tb_order *order = tb_orders[engine][qpn & 0xFFFFu];
  uint32_t cum;
  uint32_t nak;
  uint32_t acked;
  uint32_t prior_end;
  int sacks;
  int range;
  if (!order) return;
  cum = (tb_order_be(ext + 1, 3) + 1 - order->base) & TB_PSN_MASK;
  nak = (tb_order_be(ext + 5, 3) - order->base) & TB_PSN_MASK;
  sacks = ext[4] > 4 ? 4 : ext[4];
  tb_order_note(order, "frame syndrome %u cum +%u nak +%u, %d ranges%s, next +%u, mark_end +%u, round_end +%u, %d events",
                ext[0], cum, nak, sacks, ignored ? " ignored" : "", order->next, order->mark_end,
                order->round_end, order->events);
  if (cum < TB_ORDER_HALF && cum > order->cum) order->cum = cum;
  for (range = 0; range < sacks && !ignored; range++) {
    uint32_t first = (tb_order_be(ext + 9 + 4 * range, 3) - order->base) & TB_PSN_MASK;
    uint32_t i;
    for (i = 0; i <= ext[8 + 4 * range]; i++) {
      uint32_t offset = (first + i) & TB_PSN_MASK;
      if (offset < TB_ORDER_PSNS) order->marked[offset >> 3] |= (uint8_t)(1u << (offset & 7));
      if (offset < TB_ORDER_PSNS && offset + 1 > order->mark_end) order->mark_end = offset + 1;
    }
  }
  if (bitmap && !order->bitmap) memset(order->noted, 0, sizeof(order->noted));
  order->bitmap = bitmap;

  /* Forget the selective resend once the acknowledged PSN passes it */
  acked = order->cum > order->floor ? order->cum : order->floor;
  if (order->sel_valid && acked > order->sel_psn) order->sel_valid = 0;

  /* Take every frame only as an ACK while a receiver-not-ready wait runs (Receiver-not-ready wait).
     An ACK past the refused PSN leaves the wait with nothing to resend, so the check stops
     waiting there. */
  if (order->rnr_wait && acked > order->rnr_psn) order->rnr_wait = 0;
  if (order->rnr_wait) return;

  /* Wait on a receiver-not-ready NAK inside the window. Resends chosen before it can still leave,
     so the events already taken are kept. */
  if (ext[0] == TB_SYNDROME_RNR) {
    if (nak >= acked && nak < order->next) {
      order->rnr_wait = 1;
      order->rnr_psn = nak;
      tb_order_event_add(order, TB_EVENT_RNR, nak, order->next);
    }
    return;
  }

  /* Go back from a sequence NAK's PSN (Requester reactions, Sequence NAK) */
  if (ext[0] == TB_SYNDROME_SEQUENCE) {
    tb_order_event_add(order, TB_EVENT_GOBACK, nak, order->next);
    order->sel_valid = 0;
    memset(order->noted, 0, sizeof(order->noted));
    return;
  }

  /* Go back once per acknowledged PSN when the bitmap pool is empty, whether an ACK or a response
     moved it */
  if (ignored) {
    if (order->fallback && order->fallback_at == acked) return;
    order->fallback = 1;
    order->fallback_at = acked;
    tb_order_event_add(order, TB_EVENT_GOBACK, order->cum, order->next);
    order->sel_valid = 0;
    memset(order->noted, 0, sizeof(order->noted));
    return;
  }

  /* Start a round of holes over the PSNs the last round did not cover, up to the highest mark, if
     the ACK shows a hole there (Requester reactions, ACK) */
  prior_end = order->round_end;
  if (sacks > 0) {
    uint32_t from = acked > order->round_end ? acked : order->round_end;
    uint32_t offset;
    for (offset = from; offset < order->mark_end; offset++) {
      if (!tb_order_settled(order, offset)) break;
    }
    if (offset < order->mark_end) {
      tb_order_event_add(order, TB_EVENT_HOLES, from, order->mark_end);
      order->round_end = order->mark_end;
    }
  }

  /* Send a selective NAK's PSN alone if it lies in the window, after the end of the rounds before
     this frame, and was not resent this way already (Requester reactions, Selective NAK). With a
     bitmap the PSNs resent so far in the round are noted, and without one only the last is kept.
     The end before the frame's own holes is taken, so that a NAK with SACK ranges keeps both
     events. */
  if (ext[0] == TB_SYNDROME_SELECTIVE && nak >= acked && nak < order->next && nak >= prior_end &&
      !(order->sel_valid && order->sel_psn == nak) && !(bitmap && tb_order_bit(order->noted, nak))) {
    tb_order_event_add(order, TB_EVENT_SINGLE, nak, nak + 1);
    order->sel_valid = 1;
    order->sel_psn = nak;
    if (bitmap) order->noted[nak >> 3] |= (uint8_t)(1u << (nak & 7));
  }
}

/* A READ or atomic response taken: without a bitmap it acknowledges its request and every PSN before */
void tb_order_answer(int engine, uint32_t qpn, uint32_t psn) {
  tb_order *order = tb_orders[engine][qpn & 0xFFFFu];
  uint32_t offset;
  if (!order || order->bitmap) return;
  offset = (psn - order->base) & TB_PSN_MASK;
  if (offset < TB_ORDER_PSNS && offset + 1 > order->floor) order->floor = offset + 1;
}

/* Whether a response acknowledged a READ or atomic, by the rule above */
int tb_order_answered_ack(int engine, uint32_t qpn, uint32_t psn) {
  tb_order *order = tb_orders[engine][qpn & 0xFFFFu];
  uint32_t offset;
  if (!order) return 0;
  offset = (psn - order->base) & TB_PSN_MASK;
  return offset < TB_ORDER_PSNS && offset < order->floor;
}

/* A READ or atomic sent again after an ACK covered it, with its response incomplete and not drawn
   by its last response. Only a timeout's round does that, and one round takes the requests and
   ranges in increasing order, so a step back starts another pass. */
void tb_order_read_timeout(int engine, uint32_t qpn, uint32_t psn, uint32_t range, long long cycle) {
  tb_order *order = tb_orders[engine][qpn & 0xFFFFu];
  uint32_t offset;
  if (!order) return;
  offset = (psn - order->base) & TB_PSN_MASK;
  if (!order->read_pass || offset < order->read_last ||
      (offset == order->read_last && range <= order->read_range)) {
    tb_order_counts[engine][TB_ORDER_READ_TIMEOUT]++;
    if (tb_order_shown++ < TB_ORDER_SHOWN) {
      printf("tb: order: engine %d QP %u sent READ or atomic PSN 0x%06x again at cycle %lld after "
             "an ACK covered it, with its response incomplete, taken as a timeout's\n",
             engine, qpn, psn, cycle);
    }
  }
  order->read_pass = 1;
  order->read_last = offset;
  order->read_range = range;
}

/* Rounds by trigger (0), rounds taken as a timeout's (1), READ re-requests (2) and READ or atomic
   passes taken as a timeout's (3) */
long long tb_order_count(int engine, int which) {
  return tb_order_counts[engine][which % TB_ORDER_KINDS];
}

void tb_order_reset(int engine) {
  memset(tb_order_counts[engine], 0, sizeof(tb_order_counts[engine]));
}

#ifdef __cplusplus
}
#endif
