/* Geldrop-RDMA transport reference model */

#include "gdr_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define GM_PSN_MASK 0xFFFFFFu
#define GM_WINDOW 256u

typedef struct {
  int valid;
  uint8_t rights;
  int page_2m;
  uint16_t pd;
  uint32_t key_tag;
  uint64_t base;
  uint64_t length;
  uint64_t pt_base;
} gm_region;

typedef struct {
  int valid;
  int log_size;
  uint8_t vector;
  uint64_t base;
  uint32_t written;
} gm_cq;

typedef struct {
  uint64_t addr;
  uint32_t data;
} gm_msi;

typedef struct {
  int engine;
  uint32_t key;
  uint64_t va;
  uint64_t len;
} gm_range;

typedef struct {
  int used;
  int lenient;
  uint8_t state;
  uint8_t flags;
  uint32_t mtu;
  uint16_t pd;
  uint8_t sq_cqn;
  uint8_t rq_cqn;
  uint8_t sq_log;
  uint8_t rq_log;
  uint32_t remote_qpn;
  uint64_t sq_base;
  uint64_t rq_base;
  uint32_t next_psn;
  uint32_t epsn;
  uint16_t sq_next;
  uint16_t rq_producer;
  uint16_t rq_done;
  int error;
  uint32_t behind_refusal;
  int last_index[2];
  gm_cqe *head[2];
  gm_cqe *tail[2];
  gm_range *ranges;
  int range_count;
  int range_room;
} gm_qp;

typedef struct {
  gm_mem image;
  uint64_t qpc_base;
  gm_region region[GM_REGIONS];
  gm_cq cq[GM_CQS];
  gm_msi msi[GM_VECTORS];
  gm_qp *qp[GM_QPS];
  int expected;
} gm_engine;

/* CFG flag bits */
#define GM_CFG_IPV6 0x01u
#define GM_CFG_REMOTE_WRITE 0x04u

/* Region rights */
#define GM_RIGHT_LOCAL_WRITE 0x02u
#define GM_RIGHT_REMOTE_WRITE 0x04u

/* Send WQE flag bits */
#define GM_WQE_FENCE 0x04u

int gm_errors;
static gm_engine gm_engines[GM_ENGINES];

/* Sparse memory */

gm_page *gm_mem_page(gm_mem *mem, uint64_t addr, int create) {
  uint64_t base = addr & ~(uint64_t)(GM_PAGE - 1);
  uint32_t hash = (uint32_t)((base >> 12) ^ (base >> 28)) & (GM_BUCKETS - 1);
  gm_page *page;
  for (page = mem->bucket[hash]; page; page = page->next) {
    if (page->base == base) return page;
  }
  if (!create) return NULL;
  page = (gm_page *)calloc(1, sizeof(gm_page));
  page->base = base;
  page->next = mem->bucket[hash];
  mem->bucket[hash] = page;
  return page;
}

uint8_t gm_mem_get(gm_mem *mem, uint64_t addr) {
  gm_page *page = gm_mem_page(mem, addr, 0);
  return page ? page->data[addr & (GM_PAGE - 1)] : 0;
}

void gm_mem_put(gm_mem *mem, uint64_t addr, uint8_t value) {
  gm_mem_page(mem, addr, 1)->data[addr & (GM_PAGE - 1)] = value;
}

void gm_mem_clear(gm_mem *mem) {
  uint32_t i;
  for (i = 0; i < GM_BUCKETS; i++) {
    while (mem->bucket[i]) {
      gm_page *next = mem->bucket[i]->next;
      free(mem->bucket[i]);
      mem->bucket[i] = next;
    }
  }
}

uint64_t gm_get_le(const uint8_t *bytes, int count) {
  uint64_t value = 0;
  int i;
  for (i = count - 1; i >= 0; i--) value = (value << 8) | bytes[i];
  return value;
}

void gm_put_le(uint8_t *bytes, uint64_t value, int count) {
  int i;
  for (i = 0; i < count; i++) bytes[i] = (uint8_t)(value >> (8 * i));
}

static void gm_read(gm_mem *mem, uint64_t addr, uint8_t *bytes, int count) {
  int i;
  for (i = 0; i < count; i++) bytes[i] = gm_mem_get(mem, addr + (uint64_t)i);
}

static void gm_fault(const char *text, int engine, uint32_t qpn) {
  gm_errors++;
  printf("model: error: %s (engine %d, QP %u)\n", text, engine, qpn);
}

/* Tables */

gm_mem *gm_image(int engine) { return &gm_engines[engine].image; }

/* Engines whose transmit port is looped back to their own receive port */
static int gm_loopback[GM_ENGINES];

void gm_set_loopback(int engine, int on) { gm_loopback[engine] = on != 0; }

/* Engine that holds the remote QP of every QP of an engine */
int gm_peer(int engine) { return gm_loopback[engine] ? engine : 1 - engine; }

void gm_reset_engine(int engine) {
  gm_engine *state = &gm_engines[engine];
  uint32_t qpn;
  for (qpn = 0; qpn < GM_QPS; qpn++) gm_qp_forget(engine, qpn);
  memset(state->region, 0, sizeof(state->region));
  memset(state->cq, 0, sizeof(state->cq));
  memset(state->msi, 0, sizeof(state->msi));
  gm_read_atomic_reset(engine);
  gm_send_reset(engine);
}

void gm_set_qpc_base(int engine, uint64_t base) { gm_engines[engine].qpc_base = base; }

void gm_region_set(int engine, int index, const uint32_t words[8]) {
  gm_region *region = &gm_engines[engine].region[index];
  region->valid = words[0] & 1u;
  region->rights = (uint8_t)(words[0] & 0x1Eu);
  region->page_2m = (words[0] >> 5) & 1u;
  region->pd = (uint16_t)(words[0] >> 16);
  region->key_tag = words[1] >> 10;
  region->base = ((uint64_t)words[3] << 32) | words[2];
  region->length = ((uint64_t)words[5] << 32) | words[4];
  region->pt_base = ((uint64_t)words[7] << 32) | words[6];
}

void gm_cq_set(int engine, int index, const uint32_t words[3]) {
  gm_cq *cq = &gm_engines[engine].cq[index];
  cq->valid = words[0] & 1u;
  cq->log_size = (words[0] >> 8) & 0xFu;
  cq->vector = (uint8_t)(words[0] >> 16);
  cq->base = ((uint64_t)words[2] << 32) | (words[1] & ~0x3Fu);
  cq->written = 0;
}

void gm_msi_set(int engine, int index, const uint32_t words[4]) {
  gm_msi *msi = &gm_engines[engine].msi[index];
  msi->addr = ((uint64_t)words[1] << 32) | (words[0] & ~3u);
  msi->data = words[2];
}

int gm_msi_lookup(int engine, uint64_t addr, uint32_t *data) {
  int vector;
  for (vector = 0; vector < GM_VECTORS; vector++) {
    gm_msi *msi = &gm_engines[engine].msi[vector];
    if (msi->addr != 0 && msi->addr == addr) {
      *data = msi->data;
      return vector;
    }
  }
  return -1;
}

int gm_cq_lookup(int engine, uint64_t addr) {
  int cqn;
  for (cqn = 0; cqn < GM_CQS; cqn++) {
    gm_cq *cq = &gm_engines[engine].cq[cqn];
    uint64_t size = (uint64_t)64 << cq->log_size;
    if (cq->valid && addr >= cq->base && addr < cq->base + size) return cqn;
  }
  return -1;
}

/* Region check and translation */

static int gm_region_check(int engine, uint32_t key, uint16_t pd, uint64_t va, uint64_t len,
                           uint8_t right) {
  gm_region *region = &gm_engines[engine].region[key & 0x3FFu];
  if (!region->valid || region->key_tag != (key >> 10) || region->pd != pd) return 0;
  if (va < region->base || len > region->length || va - region->base > region->length - len) {
    return 0;
  }
  return (region->rights & right) == right;
}

uint64_t gm_pte_addr(int engine, uint32_t key, uint64_t va) {
  gm_region *region = &gm_engines[engine].region[key & 0x3FFu];
  int shift = region->page_2m ? 21 : 12;
  uint64_t page_mask = ((uint64_t)1 << shift) - 1;
  return region->pt_base + 8 * ((va - (region->base & ~page_mask)) >> shift);
}

int gm_translate(int engine, uint32_t key, uint64_t va, uint64_t *pa) {
  gm_region *region = &gm_engines[engine].region[key & 0x3FFu];
  int shift = region->page_2m ? 21 : 12;
  uint64_t page_mask = ((uint64_t)1 << shift) - 1;
  uint8_t bytes[8];
  uint64_t pte;
  gm_read(&gm_engines[engine].image, gm_pte_addr(engine, key, va), bytes, 8);
  pte = gm_get_le(bytes, 8);
  if (!(pte & 1u)) return 0;
  *pa = (pte & ~page_mask) + (va & page_mask);
  return 1;
}

/* Whether every byte of a range has a valid page-table entry */
int gm_mapped(int engine, uint32_t key, uint64_t va, uint64_t len) {
  uint64_t i;
  uint64_t pa;
  for (i = 0; i < len; i++) {
    if (!gm_translate(engine, key, va + i, &pa)) return 0;
  }
  return 1;
}

/* Queue pairs */

static gm_qp *gm_qp_get(int engine, uint32_t qpn) {
  gm_qp *qp = gm_engines[engine].qp[qpn & 0xFFFFu];
  return (qp && qp->used) ? qp : NULL;
}

void gm_qp_forget(int engine, uint32_t qpn) {
  gm_qp *qp = gm_engines[engine].qp[qpn];
  int side;
  if (!qp) return;
  for (side = 0; side < 2; side++) {
    while (qp->head[side]) {
      gm_cqe *next = qp->head[side]->next;
      free(qp->head[side]);
      qp->head[side] = next;
      gm_engines[engine].expected--;
    }
  }
  free(qp->ranges);
  free(qp);
  gm_engines[engine].qp[qpn] = NULL;
  gm_read_fence(engine, qpn);
  gm_send_forget(engine, qpn);
}

void gm_qp_load(int engine, uint32_t qpn) {
  gm_engine *state = &gm_engines[engine];
  uint8_t line[256];
  gm_qp *qp;
  gm_qp_forget(engine, qpn);
  qp = (gm_qp *)calloc(1, sizeof(gm_qp));
  state->qp[qpn] = qp;
  gm_read(&state->image, state->qpc_base + (uint64_t)qpn * GM_LINE_BYTES, line, 256);
  qp->used = 1;
  qp->state = line[0];
  qp->flags = line[1];
  qp->mtu = line[2] == 0 ? 1024 : line[2] == 1 ? 2048 : 4096;
  qp->pd = (uint16_t)gm_get_le(line + 14, 2);
  qp->sq_cqn = line[16];
  qp->rq_cqn = line[17];
  qp->sq_log = line[18];
  qp->rq_log = line[19];
  qp->remote_qpn = (uint32_t)gm_get_le(line + 8, 3);
  qp->sq_base = gm_get_le(line + 48, 8);
  qp->rq_base = gm_get_le(line + 56, 8);
  qp->epsn = (uint32_t)gm_get_le(line + 64, 3);
  qp->next_psn = (uint32_t)gm_get_le(line + 128, 3);
  qp->sq_next = (uint16_t)gm_get_le(line + 146, 2);
  qp->error = qp->state == 2;
  qp->last_index[0] = -1;
  qp->last_index[1] = -1;
}

static gm_cqe *gm_expect(int engine, gm_qp *qp, uint32_t qpn, int recv, uint8_t status) {
  gm_cqe *cqe = (gm_cqe *)calloc(1, sizeof(gm_cqe));
  gm_engines[engine].expected++;
  cqe->opcode = 0xFF;
  cqe->status_mask = (uint8_t)(1u << status);
  cqe->recv = (uint8_t)recv;
  cqe->qpn = qpn;
  cqe->cqn = recv ? qp->rq_cqn : qp->sq_cqn;
  if (qp->tail[recv]) {
    qp->tail[recv]->next = cqe;
  } else {
    qp->head[recv] = cqe;
  }
  qp->tail[recv] = cqe;
  return cqe;
}

/* Flush the receive WQEs a QP holds when it enters error */
static void gm_flush_recv(int engine, gm_qp *qp, uint32_t qpn) {
  while (qp->rq_done != qp->rq_producer) {
    gm_expect(engine, qp, qpn, 1, GM_ST_FLUSHED)->wqe_index = qp->rq_done;
    qp->rq_done++;
  }
}

static void gm_enter_error(int engine, gm_qp *qp, uint32_t qpn) {
  if (qp->error) return;
  qp->error = 1;
  gm_flush_recv(engine, qp, qpn);
}

static void gm_add_range(gm_qp *qp, int engine, uint32_t key, uint64_t va, uint64_t len) {
  if (qp->range_count == qp->range_room) {
    qp->range_room = qp->range_room ? 2 * qp->range_room : 64;
    qp->ranges = (gm_range *)realloc(qp->ranges, sizeof(gm_range) * (size_t)qp->range_room);
  }
  qp->ranges[qp->range_count].engine = engine;
  qp->ranges[qp->range_count].key = key;
  qp->ranges[qp->range_count].va = va;
  qp->ranges[qp->range_count].len = len;
  qp->range_count++;
}

/* Place one packet's payload in the responder's image */
static void gm_place(int engine, uint32_t key, uint64_t va, const uint8_t *bytes, uint64_t len) {
  gm_mem *image = &gm_engines[engine].image;
  uint64_t i;
  for (i = 0; i < len; i++) {
    uint64_t pa;
    gm_page *page;
    if (!gm_translate(engine, key, va + i, &pa)) {
      gm_fault("target page not mapped", engine, key);
      return;
    }
    page = gm_mem_page(image, pa, 1);

    /* Allow one more write of a byte an earlier message already targets */
    if ((page->tag[pa & (GM_PAGE - 1)] & (GM_TAG_TARGET | GM_TAG_OPTIONAL)) &&
        page->allow[pa & (GM_PAGE - 1)] < 255) {
      page->allow[pa & (GM_PAGE - 1)]++;
    }
    page->data[pa & (GM_PAGE - 1)] = bytes[i];
    page->tag[pa & (GM_PAGE - 1)] |= GM_TAG_TARGET | GM_TAG_TRACK;
  }
}

/* A packet behind a request that the peer refuses can arrive ahead of epsn and be placed before
   epsn reaches the refusal, so each byte it would write may hold its payload */
static void gm_place_maybe(int engine, uint32_t key, uint16_t pd, uint64_t va,
                           const uint8_t *bytes, uint64_t len) {
  uint64_t i;
  if (!gm_region_check(engine, key, pd, va, len, GM_RIGHT_REMOTE_WRITE)) return;
  if (!gm_mapped(engine, key, va, len)) return;
  for (i = 0; i < len; i++) {
    uint64_t pa;
    gm_page *page;
    gm_translate(engine, key, va + i, &pa);
    page = gm_mem_page(&gm_engines[engine].image, pa, 1);
    if ((page->tag[pa & (GM_PAGE - 1)] & (GM_TAG_TARGET | GM_TAG_OPTIONAL)) &&
        page->allow[pa & (GM_PAGE - 1)] < 255) {
      page->allow[pa & (GM_PAGE - 1)]++;
    }
    page->tag[pa & (GM_PAGE - 1)] |= GM_TAG_OPTIONAL | GM_TAG_TRACK;
    gm_allow_value(engine, pa, bytes[i]);
  }
}

/* Start the span of packets behind a refusal at the peer */
static void gm_refused(gm_qp *qp) { qp->behind_refusal = GM_WINDOW; }

void gm_qp_refused(int engine, uint32_t qpn) {
  gm_qp *qp = gm_qp_get(engine, qpn);
  if (qp) gm_refused(qp);
}

/* Gather a WRITE's payload from the requester's memory; 0 when a local check fails */
static int gm_gather(int engine, gm_qp *qp, const uint8_t *wqe, uint8_t *payload) {
  uint32_t len = (uint32_t)gm_get_le(wqe + 4, 4);
  uint64_t laddr = gm_get_le(wqe + 8, 8);
  uint32_t lkey = (uint32_t)gm_get_le(wqe + 28, 4);
  uint32_t i;
  if (wqe[1] & 1u) {
    memcpy(payload, wqe + 32, len > 32 ? 32 : len);
    return 1;
  }
  if (!gm_region_check(engine, lkey, qp->pd, laddr, len, 0)) return 0;
  for (i = 0; i < len; i++) {
    uint64_t pa;
    if (!gm_translate(engine, lkey, laddr + i, &pa)) return 0;
    payload[i] = gm_mem_get(&gm_engines[engine].image, pa);
  }
  return 1;
}

/* Let the packets of a WQE flushed behind a refusal be placed, within one window of the refusal */
static void gm_flushed_behind(int engine, gm_qp *qp, const uint8_t *wqe) {
  int peer_engine = gm_peer(engine);
  gm_qp *peer = gm_qp_get(peer_engine, qp->remote_qpn);
  uint32_t len = (uint32_t)gm_get_le(wqe + 4, 4);
  uint64_t raddr = gm_get_le(wqe + 16, 8);
  uint32_t rkey = (uint32_t)gm_get_le(wqe + 24, 4);
  uint32_t packets = len == 0 ? 1 : (len + qp->mtu - 1) / qp->mtu;
  uint8_t *payload;
  uint32_t i;
  if (wqe[0] != GM_WQE_WRITE && wqe[0] != GM_WQE_WRITE_IMM) {
    qp->behind_refusal = packets < qp->behind_refusal ? qp->behind_refusal - packets : 0;
    return;
  }
  payload = (uint8_t *)malloc(len + 1);
  if (peer && (peer->flags & GM_CFG_REMOTE_WRITE) && gm_gather(engine, qp, wqe, payload)) {
    for (i = 0; i < packets && i < qp->behind_refusal; i++) {
      uint64_t offset = (uint64_t)i * qp->mtu;
      uint64_t size = i + 1 < packets ? qp->mtu : len - offset;
      gm_place_maybe(peer_engine, rkey, peer->pd, raddr + offset, payload + offset, size);
    }
  }
  qp->behind_refusal = packets < qp->behind_refusal ? qp->behind_refusal - packets : 0;
  free(payload);
}

/* One WRITE or WRITE with immediate, decided as a whole */
static void gm_write(int engine, gm_qp *qp, uint32_t qpn, const uint8_t *wqe) {
  int peer_engine = gm_peer(engine);
  gm_qp *peer = gm_qp_get(peer_engine, qp->remote_qpn);
  uint8_t opcode = wqe[0];
  uint16_t index = (uint16_t)gm_get_le(wqe + 2, 2);
  uint32_t len = (uint32_t)gm_get_le(wqe + 4, 4);
  uint64_t raddr = gm_get_le(wqe + 16, 8);
  uint32_t rkey = (uint32_t)gm_get_le(wqe + 24, 4);
  uint32_t packets = len == 0 ? 1 : (len + qp->mtu - 1) / qp->mtu;
  gm_cqe *cqe = gm_expect(engine, qp, qpn, 0, GM_ST_OK);
  uint8_t *payload = (uint8_t *)malloc(len + 1);
  uint32_t i;
  cqe->wqe_index = index;

  /* Gather the message */
  if ((wqe[1] & 1u) && len > 32) gm_fault("inline WQE longer than 32 bytes", engine, qpn);
  if (!gm_gather(engine, qp, wqe, payload)) {
    cqe->status_mask = 1u << GM_ST_LOCAL_ACCESS;
    gm_enter_error(engine, qp, qpn);
    free(payload);
    return;
  }
  qp->next_psn = (qp->next_psn + packets) & GM_PSN_MASK;
  if (!peer) {
    gm_fault("WRITE to a QP the model does not know", peer_engine, qp->remote_qpn);
    free(payload);
    return;
  }

  /* Responder checks, packet by packet */
  if (peer->error || peer->state != 1) {
    cqe->status_mask = 1u << GM_ST_RETRY;
    gm_enter_error(engine, qp, qpn);
  } else if (!(peer->flags & GM_CFG_REMOTE_WRITE)) {
    cqe->status_mask = 1u << GM_ST_REMOTE_INVALID;
    gm_enter_error(engine, qp, qpn);
    gm_enter_error(peer_engine, peer, qp->remote_qpn);
    gm_refused(qp);
  } else {
    for (i = 0; i < packets; i++) {
      uint64_t offset = (uint64_t)i * qp->mtu;
      uint64_t size = i + 1 < packets ? qp->mtu : len - offset;
      if (!gm_region_check(peer_engine, rkey, peer->pd, raddr + offset, size,
                           GM_RIGHT_REMOTE_WRITE) ||
          !gm_mapped(peer_engine, rkey, raddr + offset, size)) {
        cqe->status_mask = 1u << GM_ST_REMOTE_ACCESS;
        gm_enter_error(engine, qp, qpn);
        gm_enter_error(peer_engine, peer, qp->remote_qpn);
        gm_refused(qp);
        break;
      }
      gm_place(peer_engine, rkey, raddr + offset, payload + offset, size);
      gm_read_observe(engine, qpn, rkey, raddr + offset, size);
      gm_add_range(qp, peer_engine, rkey, raddr + offset, size);
      peer->epsn = (peer->epsn + 1) & GM_PSN_MASK;
    }
    for (i++; i < packets && qp->behind_refusal > 0; i++, qp->behind_refusal--) {
      uint64_t offset = (uint64_t)i * qp->mtu;
      uint64_t size = i + 1 < packets ? qp->mtu : len - offset;
      gm_place_maybe(peer_engine, rkey, peer->pd, raddr + offset, payload + offset, size);
    }
    if (!qp->error && opcode == GM_WQE_WRITE_IMM) {
      gm_cqe *done = gm_expect(peer_engine, peer, qp->remote_qpn, 1, GM_ST_OK);
      done->opcode = GM_WQE_WRITE_IMM;
      done->imm_valid = 1;
      done->byte_len = len;
      done->imm = (uint32_t)gm_get_le(wqe + 32, 4);
    }
  }
  free(payload);
}

/* Decide one send WQE, in WQE order */
void gm_post_one(int engine, uint32_t qpn, const uint8_t *wqe) {
  gm_qp *qp = gm_qp_get(engine, qpn);
  if (!qp) return;
  if (qp->error) {
    gm_expect(engine, qp, qpn, 0, GM_ST_FLUSHED)->wqe_index = (uint16_t)gm_get_le(wqe + 2, 2);
    if (qp->behind_refusal > 0) gm_flushed_behind(engine, qp, wqe);
  } else if (wqe[0] == GM_WQE_WRITE || wqe[0] == GM_WQE_WRITE_IMM) {
    gm_write(engine, qp, qpn, wqe);
  } else if (wqe[0] == GM_WQE_SEND || wqe[0] == GM_WQE_SEND_IMM) {
    gm_send(engine, qpn, wqe);
  } else if (wqe[0] >= GM_WQE_READ && wqe[0] <= GM_WQE_FETCH_ADD) {
    gm_read_atomic(engine, qpn, wqe);
  } else {
    gm_fault("WQE opcode not modeled", engine, qpn);
  }
}

int gm_post_send(int engine, uint32_t qpn, uint16_t producer) {
  gm_engine *state = &gm_engines[engine];
  gm_qp *qp = gm_qp_get(engine, qpn);
  int count = 0;
  if (!qp) {
    gm_fault("send doorbell for a QP the model does not know", engine, qpn);
    return 0;
  }
  if (qp->state == 0) return 0;

  /* Take every WQE up to the producer index, in index order */
  while ((uint16_t)(producer - qp->sq_next) != 0 && (uint16_t)(producer - qp->sq_next) < 0x8000u) {
    uint8_t wqe[64];
    uint64_t slot = qp->sq_next & ((1u << qp->sq_log) - 1u);
    gm_read(&state->image, qp->sq_base + slot * 64, wqe, 64);
    if ((uint16_t)gm_get_le(wqe + 2, 2) != qp->sq_next) {
      gm_fault("WQE index differs from its slot", engine, qpn);
    }
    if (!qp->error && (wqe[1] & GM_WQE_FENCE)) gm_read_fence(engine, qpn);
    if (gm_send_holds(engine, qpn)) {
      gm_send_hold(engine, qpn, wqe);
    } else {
      gm_post_one(engine, qpn, wqe);
    }
    qp->sq_next++;
    count++;
  }
  return count;
}

int gm_post_recv(int engine, uint32_t qpn, uint16_t producer) {
  gm_qp *qp = gm_qp_get(engine, qpn);
  if (!qp) return 0;
  if ((uint16_t)(producer - qp->rq_producer) < 0x8000u) qp->rq_producer = producer;
  if (qp->error) gm_flush_recv(engine, qp, qpn);
  gm_send_recv_posted(engine, qpn);
  return 1;
}

/* Take the next receive WQE for a SEND; returns its index */
int gm_qp_recv_take(int engine, uint32_t qpn) {
  gm_qp *qp = gm_qp_get(engine, qpn);
  if (!qp) return -1;
  return (int)qp->rq_done++;
}

int gm_qp_rq_posted(int engine, uint32_t qpn, uint16_t index) {
  gm_qp *qp = gm_qp_get(engine, qpn);
  uint16_t ahead;
  if (!qp) return 0;
  ahead = (uint16_t)(qp->rq_producer - index);
  return ahead != 0 && ahead < 0x8000u;
}

/* Give up exact predictions for a QP cut by a reset */
void gm_set_lenient(int engine, uint32_t qpn) {
  gm_qp *qp = gm_qp_get(engine, qpn);
  int side;
  if (!qp) return;
  qp->lenient = 1;
  gm_send_forget(engine, qpn);
  qp->last_index[0] = (int)(qp->head[0] ? qp->head[0]->wqe_index : qp->sq_next) - 1;
  for (side = 0; side < 2; side++) {
    while (qp->head[side]) {
      gm_cqe *next = qp->head[side]->next;
      free(qp->head[side]);
      qp->head[side] = next;
      gm_engines[engine].expected--;
    }
    qp->tail[side] = NULL;
  }
  gm_qp_loosen(engine, qpn);
}

/* Let every byte a QP's messages target hold any value */
void gm_qp_loosen(int engine, uint32_t qpn) {
  gm_qp *qp = gm_qp_get(engine, qpn);
  int i;
  if (!qp) return;
  for (i = 0; i < qp->range_count; i++) {
    gm_range *range = &qp->ranges[i];
    uint64_t offset;
    for (offset = 0; offset < range->len; offset++) {
      uint64_t pa;
      if (gm_translate(range->engine, range->key, range->va + offset, &pa)) {
        gm_mem_page(&gm_engines[range->engine].image, pa, 1)->tag[pa & (GM_PAGE - 1)] |=
            GM_TAG_ANY;
      }
    }
  }
}

uint32_t gm_qp_next_psn(int engine, uint32_t qpn) {
  gm_qp *qp = gm_qp_get(engine, qpn);
  return qp ? qp->next_psn : 0;
}

uint32_t gm_qp_epsn(int engine, uint32_t qpn) {
  gm_qp *qp = gm_qp_get(engine, qpn);
  return qp ? qp->epsn : 0;
}

int gm_qp_error(int engine, uint32_t qpn) {
  gm_qp *qp = gm_qp_get(engine, qpn);
  return qp ? qp->error : 0;
}

uint32_t gm_qp_remote(int engine, uint32_t qpn) {
  gm_qp *qp = gm_qp_get(engine, qpn);
  return qp ? qp->remote_qpn : 0;
}

int gm_qp_mtu(int engine, uint32_t qpn) {
  gm_qp *qp = gm_qp_get(engine, qpn);
  return qp ? (int)qp->mtu : 0;
}

/* Completion scoreboard */

int gm_cqe_check(int engine, int cqn, uint64_t addr, const uint8_t *entry, char *why,
                 int why_len) {
  gm_cq *cq = &gm_engines[engine].cq[cqn];
  uint32_t slots = 1u << cq->log_size;
  uint64_t slot_addr = cq->base + (uint64_t)(cq->written & (slots - 1)) * 64;
  uint8_t phase = ((cq->written >> cq->log_size) & 1u) ? 0 : 1;
  uint8_t status = entry[1];
  uint8_t imm_valid = entry[2] & 1u;
  uint8_t recv = (entry[2] >> 1) & 1u;
  uint32_t qpn = (uint32_t)gm_get_le(entry + 4, 4);
  uint16_t index = (uint16_t)gm_get_le(entry + 8, 2);
  gm_qp *qp = gm_qp_get(engine, qpn);
  gm_cqe *head;
  cq->written++;

  if (addr != slot_addr || (entry[3] & 1u) != phase) {
    snprintf(why, (size_t)why_len, "CQ %d entry at 0x%llx phase %u, expected slot 0x%llx phase %u",
             cqn, (unsigned long long)addr, entry[3] & 1u, (unsigned long long)slot_addr, phase);
    return 0;
  }
  if (!qp) {
    snprintf(why, (size_t)why_len, "CQ %d entry for unknown QP %u", cqn, qpn);
    return 0;
  }

  /* A QP cut by a reset only keeps its order */
  if (qp->lenient) {
    int ok = status == GM_ST_OK || status == GM_ST_FLUSHED || status == GM_ST_RETRY;
    if (!recv) ok = ok && (int)index == ((qp->last_index[0] + 1) & 0xFFFF);
    if (!recv) qp->last_index[0] = index;
    snprintf(why, (size_t)why_len, "QP %u entry index %u status %u after a reset", qpn, index,
             status);
    return ok;
  }

  head = qp->head[recv];
  if (!head) {
    snprintf(why, (size_t)why_len, "QP %u unexpected %s entry index %u status %u", qpn,
             recv ? "responder" : "requester", index, status);
    return 0;
  }
  qp->head[recv] = head->next;
  if (!head->next) qp->tail[recv] = NULL;
  gm_engines[engine].expected--;

  {
    int status_ok = (head->status_mask >> status) & 1u;
    uint8_t opcode = status == GM_ST_OK ? head->opcode : 0xFF;
    int ok = status_ok && head->cqn == cqn &&
             (entry[0] == opcode || (head->opcode_loose && entry[0] == head->opcode)) &&
             imm_valid == (status == GM_ST_OK ? head->imm_valid : imm_valid) &&
             index == head->wqe_index;
    if (ok && status == GM_ST_OK) {
      ok = (uint32_t)gm_get_le(entry + 12, 4) == head->byte_len &&
           (uint32_t)gm_get_le(entry + 16, 4) == head->imm;
    }

    /* Flush the later requester entries of a cut QP once one has an error status */
    if (status != GM_ST_OK && !recv) {
      gm_cqe *later;
      for (later = qp->head[0]; later; later = later->next) {
        if (later->status_mask & (later->status_mask - 1u)) later->status_mask = 1u << GM_ST_FLUSHED;
      }
    }
    snprintf(why, (size_t)why_len,
             "QP %u %s entry: seen cq %d opcode 0x%02x status %u index %u len %u imm 0x%x, "
             "expected cq %u opcode 0x%02x status mask 0x%02x index %u len %u imm 0x%x",
             qpn, recv ? "responder" : "requester", cqn, entry[0], status, index,
             (uint32_t)gm_get_le(entry + 12, 4), (uint32_t)gm_get_le(entry + 16, 4), head->cqn,
             head->opcode, head->status_mask, head->wqe_index, head->byte_len, head->imm);
    free(head);
    return ok;
  }
}

int gm_cqe_outstanding(int engine) { return gm_engines[engine].expected; }

void gm_cqe_report(int engine) {
  uint32_t qpn;
  for (qpn = 0; qpn < GM_QPS; qpn++) {
    gm_qp *qp = gm_engines[engine].qp[qpn];
    int side;
    if (!qp) continue;
    for (side = 0; side < 2; side++) {
      if (qp->head[side]) {
        printf("model: engine %d QP %u %s entry index %u status mask 0x%02x still expected\n",
               engine, qpn, side ? "responder" : "requester", qp->head[side]->wqe_index,
               qp->head[side]->status_mask);
      }
    }
  }
}

uint32_t gm_cq_written(int engine, int cqn) { return gm_engines[engine].cq[cqn].written; }

/* QP access for the READ and atomic model */

int gm_qp_look(int engine, uint32_t qpn, gm_qp_view *view) {
  gm_qp *qp = gm_qp_get(engine, qpn);
  if (!qp) return 0;
  view->state = qp->state;
  view->flags = qp->flags;
  view->mtu = qp->mtu;
  view->pd = qp->pd;
  view->remote_qpn = qp->remote_qpn;
  view->error = qp->error;
  view->rq_base = qp->rq_base;
  view->rq_log = qp->rq_log;
  return 1;
}

void gm_qp_advance(int engine, uint32_t qpn, uint32_t sent, uint32_t received) {
  gm_qp *qp = gm_qp_get(engine, qpn);
  if (!qp) return;
  qp->next_psn = (qp->next_psn + sent) & GM_PSN_MASK;
  qp->epsn = (qp->epsn + received) & GM_PSN_MASK;
}

void gm_qp_fail(int engine, uint32_t qpn) {
  gm_qp *qp = gm_qp_get(engine, qpn);
  if (qp) gm_enter_error(engine, qp, qpn);
}

void gm_qp_track(int engine, uint32_t qpn, int target_engine, uint32_t key, uint64_t va,
                 uint64_t len) {
  gm_qp *qp = gm_qp_get(engine, qpn);
  if (qp) gm_add_range(qp, target_engine, key, va, len);
}

gm_cqe *gm_qp_pending(int engine, uint32_t qpn, int recv) {
  gm_qp *qp = gm_qp_get(engine, qpn);
  return qp ? qp->head[recv] : NULL;
}

gm_cqe *gm_qp_expect(int engine, uint32_t qpn, int recv, uint8_t status) {
  gm_qp *qp = gm_qp_get(engine, qpn);
  return qp ? gm_expect(engine, qp, qpn, recv, status) : NULL;
}

int gm_access(int engine, uint32_t key, uint16_t pd, uint64_t va, uint64_t len, uint8_t right) {
  return gm_region_check(engine, key, pd, va, len, right);
}
