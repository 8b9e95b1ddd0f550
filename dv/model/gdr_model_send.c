/* SEND reference model */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gdr_model.h"

#define GM_SEND_PSN_MASK 0xFFFFFFu
#define GM_SEND_TARGETS 256u
#define GM_RIGHT_LOCAL_WRITE 0x02u
#define GM_RIGHT_REMOTE_WRITE 0x04u
#define GM_CFG_REMOTE_WRITE 0x04u

/* A send WQE that waits behind a SEND whose receive WQE is not posted */
typedef struct gm_send_wait {
  uint8_t wqe[64];
  gm_cqe *cqe;
  struct gm_send_wait *next;
} gm_send_wait;

/* Receive WQE a SEND used, kept for bad copies that may be placed */
typedef struct {
  int valid;
  uint32_t ssn;
  uint32_t lkey;
  uint64_t addr;
  uint32_t len;
} gm_send_target;

typedef struct {
  gm_send_wait *head;
  gm_send_wait *tail;
  gm_send_target target[GM_SEND_TARGETS];
} gm_send_qp;

static gm_send_qp *gm_send_qps[GM_ENGINES][GM_QPS];

static void gm_send_fault(const char *text, int engine, uint32_t qpn) {
  gm_errors++;
  printf("model: error: %s (engine %d, QP %u)\n", text, engine, qpn);
}

static gm_send_qp *gm_send_state(int engine, uint32_t qpn) {
  gm_send_qp **slot = &gm_send_qps[engine][qpn & 0xFFFFu];
  if (!*slot) *slot = (gm_send_qp *)calloc(1, sizeof(gm_send_qp));
  return *slot;
}

void gm_send_forget(int engine, uint32_t qpn) {
  gm_send_qp *state = gm_send_qps[engine][qpn & 0xFFFFu];
  if (!state) return;
  while (state->head) {
    gm_send_wait *next = state->head->next;
    free(state->head);
    state->head = next;
  }
  free(state);
  gm_send_qps[engine][qpn & 0xFFFFu] = NULL;
}

void gm_send_reset(int engine) {
  uint32_t qpn;
  for (qpn = 0; qpn < GM_QPS; qpn++) gm_send_forget(engine, qpn);
}

int gm_send_holds(int engine, uint32_t qpn) {
  gm_send_qp *state = gm_send_qps[engine][qpn & 0xFFFFu];
  return state && state->head;
}

static void gm_send_queue(gm_send_qp *state, const uint8_t *wqe, gm_cqe *cqe) {
  gm_send_wait *wait = (gm_send_wait *)calloc(1, sizeof(gm_send_wait));
  memcpy(wait->wqe, wqe, 64);
  wait->cqe = cqe;
  if (state->tail) {
    state->tail->next = wait;
  } else {
    state->head = wait;
  }
  state->tail = wait;
}

/* A WRITE behind a SEND that waits out RNR NAKs is sent meanwhile and may be placed ahead of
   epsn, so its target may hold its payload before the SEND is resent, or for good when the
   requester gives up */
static void gm_send_early_write(int engine, uint32_t qpn, const uint8_t *wqe) {
  gm_qp_view qp;
  gm_qp_view peer;
  uint32_t len = (uint32_t)gm_get_le(wqe + 4, 4);
  uint64_t laddr = gm_get_le(wqe + 8, 8);
  uint64_t raddr = gm_get_le(wqe + 16, 8);
  uint32_t rkey = (uint32_t)gm_get_le(wqe + 24, 4);
  uint32_t lkey = (uint32_t)gm_get_le(wqe + 28, 4);
  uint32_t i;
  if (wqe[0] != GM_WQE_WRITE && wqe[0] != GM_WQE_WRITE_IMM) return;
  if (!gm_qp_look(engine, qpn, &qp) || qp.error) return;
  if (!gm_qp_look(gm_peer(engine), qp.remote_qpn, &peer) || peer.error || peer.state != 1) return;
  if (!(peer.flags & GM_CFG_REMOTE_WRITE)) return;
  if (!gm_access(gm_peer(engine), rkey, peer.pd, raddr, len, GM_RIGHT_REMOTE_WRITE)) return;
  for (i = 0; i < len; i++) {
    uint64_t source;
    uint64_t target;
    uint8_t value;
    gm_page *page;
    if (wqe[1] & 1u) {
      value = i < 32 ? wqe[32 + i] : 0;
    } else if (gm_translate(engine, lkey, laddr + i, &source)) {
      value = gm_mem_get(gm_image(engine), source);
    } else {
      return;
    }
    if (!gm_translate(gm_peer(engine), rkey, raddr + i, &target)) return;
    page = gm_mem_page(gm_image(gm_peer(engine)), target, 1);
    page->tag[target & (GM_PAGE - 1)] |= GM_TAG_OPTIONAL | GM_TAG_TRACK;
    gm_allow_value(gm_peer(engine), target, value);
  }
}

void gm_send_hold(int engine, uint32_t qpn, const uint8_t *wqe) {
  gm_send_early_write(engine, qpn, wqe);
  gm_send_queue(gm_send_state(engine, qpn), wqe, NULL);
}

/* Mark the bytes of one packet placed in the responder's image */
static int gm_send_place(int engine, uint32_t key, uint64_t va, const uint8_t *bytes,
                         uint64_t len) {
  uint64_t i;
  for (i = 0; i < len; i++) {
    uint64_t pa;
    gm_page *page;
    if (!gm_translate(engine, key, va + i, &pa)) return 0;
    page = gm_mem_page(gm_image(engine), pa, 1);
    page->data[pa & (GM_PAGE - 1)] = bytes[i];
    page->tag[pa & (GM_PAGE - 1)] |= GM_TAG_TARGET | GM_TAG_TRACK;
  }
  return 1;
}

/* Deliver a SEND whose receive WQE is posted, packet by packet */
static void gm_send_deliver(int engine, uint32_t qpn, const gm_qp_view *qp, const uint8_t *wqe,
                            gm_cqe *cqe) {
  int peer_engine = gm_peer(engine);
  uint32_t peer_qpn = qp->remote_qpn;
  gm_qp_view peer;
  uint8_t opcode = wqe[0];
  uint32_t len = (uint32_t)gm_get_le(wqe + 4, 4);
  uint64_t laddr = gm_get_le(wqe + 8, 8);
  uint32_t lkey = (uint32_t)gm_get_le(wqe + 28, 4);
  uint32_t ssn = (uint32_t)gm_get_le(wqe + 36, 4);
  uint32_t packets = len == 0 ? 1 : (len + qp->mtu - 1) / qp->mtu;
  uint16_t index = (uint16_t)ssn;
  uint8_t rwqe[64];
  uint64_t addr;
  uint32_t buffer_len;
  uint32_t buffer_key;
  uint8_t *payload;
  gm_cqe *done;
  uint8_t status = GM_ST_OK;
  uint32_t i;

  gm_qp_look(peer_engine, peer_qpn, &peer);
  for (i = 0; i < 64; i++) {
    rwqe[i] = gm_mem_get(gm_image(peer_engine),
                         peer.rq_base + 64ull * ((uint64_t)index & ((1ull << peer.rq_log) - 1)) + i);
  }
  addr = gm_get_le(rwqe, 8);
  buffer_len = (uint32_t)gm_get_le(rwqe + 8, 4);
  buffer_key = (uint32_t)gm_get_le(rwqe + 12, 4);
  if ((uint16_t)gm_get_le(rwqe + 16, 2) != index) {
    gm_send_fault("receive WQE index differs from its slot", peer_engine, peer_qpn);
  }
  if (gm_qp_recv_take(peer_engine, peer_qpn) != (int)index) {
    gm_send_fault("SEND ssn does not name the next receive WQE", peer_engine, peer_qpn);
  }

  /* Gather the message from the requester's image */
  payload = (uint8_t *)malloc(len + 1);
  for (i = 0; i < len; i++) {
    uint64_t pa;
    if (!gm_translate(engine, lkey, laddr + i, &pa)) {
      gm_send_fault("SEND source page not mapped", engine, qpn);
      break;
    }
    payload[i] = gm_mem_get(gm_image(engine), pa);
  }

  /* Check and place each packet, as the responder does at HEAD */
  for (i = 0; i < packets; i++) {
    uint64_t offset = (uint64_t)i * qp->mtu;
    uint64_t size = i + 1 < packets ? qp->mtu : len - offset;
    if (offset + size > buffer_len) {
      status = GM_ST_REMOTE_INVALID;
      break;
    }
    if (!gm_access(peer_engine, buffer_key, peer.pd, addr + offset, size, GM_RIGHT_LOCAL_WRITE) ||
        !gm_send_place(peer_engine, buffer_key, addr + offset, payload + offset, size)) {
      status = GM_ST_REMOTE_ACCESS;
      break;
    }
    gm_qp_track(engine, qpn, peer_engine, buffer_key, addr + offset, size);
    gm_qp_advance(peer_engine, peer_qpn, 0, 1);
  }
  free(payload);

  /* Remember where its copies land */
  {
    gm_send_target *target = &gm_send_state(peer_engine, peer_qpn)->target[ssn % GM_SEND_TARGETS];
    target->valid = 1;
    target->ssn = ssn;
    target->lkey = buffer_key;
    target->addr = addr;
    target->len = buffer_len;
  }

  done = gm_qp_expect(peer_engine, peer_qpn, 1, status);
  done->wqe_index = index;
  done->opcode = opcode;
  if (status != GM_ST_OK) {
    /* The error entry of the receive WQE in use may carry its opcode or 0xFF */
    done->opcode_loose = 1;
    if (cqe) {
      cqe->status_mask = (uint8_t)(1u << status);
      gm_qp_fail(engine, qpn);
    }
    gm_qp_fail(peer_engine, peer_qpn);
    return;
  }
  done->imm_valid = opcode == GM_WQE_SEND_IMM;
  done->byte_len = len;
  done->imm = opcode == GM_WQE_SEND_IMM ? (uint32_t)gm_get_le(wqe + 32, 4) : 0;
}

/* Receive WQE for a SEND posted: the producer is after the ssn modulo 2^16 */
static int gm_send_ready(int engine, uint32_t qpn, const gm_qp_view *qp, const uint8_t *wqe) {
  (void)engine;
  (void)qpn;
  return gm_qp_rq_posted(gm_peer(engine), qp->remote_qpn, (uint16_t)gm_get_le(wqe + 36, 4));
}

/* One SEND or SEND with immediate, taken in WQE order */
void gm_send(int engine, uint32_t qpn, const uint8_t *wqe) {
  gm_qp_view qp;
  gm_qp_view peer;
  uint32_t len = (uint32_t)gm_get_le(wqe + 4, 4);
  uint64_t laddr = gm_get_le(wqe + 8, 8);
  uint32_t lkey = (uint32_t)gm_get_le(wqe + 28, 4);
  gm_cqe *cqe;
  if (!gm_qp_look(engine, qpn, &qp)) return;
  cqe = gm_qp_expect(engine, qpn, 0, GM_ST_OK);
  cqe->wqe_index = (uint16_t)gm_get_le(wqe + 2, 2);

  if (wqe[1] & 1u) {
    gm_send_fault("inline SEND is not defined, since ssn overlaps the payload", engine, qpn);
    return;
  }
  if (!gm_access(engine, lkey, qp.pd, laddr, len, 0)) {
    cqe->status_mask = 1u << GM_ST_LOCAL_ACCESS;
    gm_qp_fail(engine, qpn);
    return;
  }
  gm_qp_advance(engine, qpn, len == 0 ? 1 : (len + qp.mtu - 1) / qp.mtu, 0);
  if (!gm_qp_look(gm_peer(engine), qp.remote_qpn, &peer)) {
    gm_send_fault("SEND to a QP the model does not know", gm_peer(engine), qp.remote_qpn);
    return;
  }

  /* A responder in error or not READY drops it, and the requester times out */
  if (peer.error || peer.state != 1) {
    cqe->status_mask = 1u << GM_ST_RETRY;
    gm_qp_fail(engine, qpn);
  } else if (gm_send_ready(engine, qpn, &qp, wqe)) {
    gm_send_deliver(engine, qpn, &qp, wqe, cqe);
  } else {
    gm_send_queue(gm_send_state(engine, qpn), wqe, cqe);
  }
}

/* Take the WQEs that waited behind the head SEND, in order */
static void gm_send_release(int engine, uint32_t qpn, gm_send_wait *rest) {
  while (rest) {
    gm_send_wait *next = rest->next;
    if (gm_send_holds(engine, qpn)) {
      gm_send_hold(engine, qpn, rest->wqe);
    } else {
      gm_post_one(engine, qpn, rest->wqe);
    }
    free(rest);
    rest = next;
  }
}

/* Receive WQEs posted at a responder: deliver the SENDs its peer held */
void gm_send_recv_posted(int engine, uint32_t qpn) {
  int requester = gm_peer(engine);
  uint32_t requester_qpn = gm_qp_remote(engine, qpn) & 0xFFFFu;
  gm_send_qp *state = gm_send_qps[requester][requester_qpn];
  gm_qp_view qp;
  gm_qp_view peer;
  gm_send_wait *head;
  if (!state || !state->head || !gm_qp_look(requester, requester_qpn, &qp)) return;
  if (qp.remote_qpn != qpn || !gm_qp_look(engine, qpn, &peer) || peer.error) return;
  head = state->head;
  if (!gm_send_ready(requester, requester_qpn, &qp, head->wqe)) return;
  state->head = NULL;
  state->tail = NULL;
  gm_send_deliver(requester, requester_qpn, &qp, head->wqe, head->cqe);
  gm_send_release(requester, requester_qpn, head->next);
  free(head);
}

/* The requester gave up on its held SEND at the RNR retry limit */
void gm_send_give_up(int engine, uint32_t qpn) {
  gm_send_qp *state = gm_send_qps[engine][qpn & 0xFFFFu];
  gm_send_wait *head;
  if (!state || !state->head) {
    gm_send_fault("no SEND waits for a receive WQE", engine, qpn);
    return;
  }
  head = state->head;
  state->head = NULL;
  state->tail = NULL;
  head->cqe->status_mask = 1u << GM_ST_RNR;
  gm_qp_fail(engine, qpn);
  gm_send_release(engine, qpn, head->next);
  free(head);
}

/* Receive buffer bytes a copy of SEND ssn at an offset lands on */
int gm_send_target_of(int engine, uint32_t qpn, uint32_t ssn, uint32_t *key, uint64_t *addr,
                      uint32_t *len) {
  gm_send_qp *state = gm_send_qps[engine][qpn & 0xFFFFu];
  gm_send_target *target;
  if (!state) return 0;
  target = &state->target[ssn % GM_SEND_TARGETS];
  if (!target->valid || target->ssn != ssn) return 0;
  *key = target->lkey;
  *addr = target->addr;
  *len = target->len;
  return 1;
}

/* A SEND the bench sends in place of the requester, accepted by the responder */
void gm_send_injected(int engine, uint32_t qpn, const uint8_t *wqe) {
  gm_qp_view qp;
  if (!gm_qp_look(engine, qpn, &qp)) return;
  gm_send_deliver(engine, qpn, &qp, wqe, NULL);
}
