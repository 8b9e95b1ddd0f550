/* READ and atomic reference model */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gdr_model.h"

#define GM_RA_PSN_MASK 0xFFFFFFu
#define GM_READ_SPAN 256u
#define GM_ATOMIC_BYTES 8u
#define GM_READ_BUCKETS 1024u
#define GM_ALTERNATIVES 8

/* CFG flags and region rights of READ and atomics */
#define GM_CFG_REMOTE_READ 0x08u
#define GM_CFG_REMOTE_ATOMIC 0x10u
#define GM_RIGHT_LOCAL_WRITE 0x02u
#define GM_RIGHT_REMOTE_READ 0x08u
#define GM_RIGHT_REMOTE_ATOMIC 0x10u

/* One READ request or atomic as the requester sends it */
typedef struct gm_read_record {
  uint32_t qpn;
  uint32_t psn;
  uint32_t key;
  uint64_t laddr;
  uint32_t len;
  struct gm_read_record *next;
} gm_read_record;

static gm_read_record *gm_reads[GM_ENGINES][GM_READ_BUCKETS];

/* Source bytes of a READ as contiguous physical runs */
typedef struct {
  uint64_t pa;
  uint64_t offset;
  uint64_t len;
} gm_run;

/* A READ that a later unfenced WRITE or atomic of its QP may still reach */
typedef struct gm_open_read {
  uint32_t qpn;
  uint32_t target_key;
  uint64_t target_va;
  gm_run *runs;
  int run_count;
  struct gm_open_read *next;
} gm_open_read;

/* Values a READ target byte may hold besides the one the model expects */
typedef struct gm_alternative {
  uint64_t pa;
  uint8_t count;
  uint8_t values[GM_ALTERNATIVES];
  struct gm_alternative *next;
} gm_alternative;

static gm_open_read *gm_open_reads[GM_ENGINES][GM_READ_BUCKETS];
static gm_alternative *gm_alternatives[GM_ENGINES][GM_READ_BUCKETS];

static void gm_ra_fault(const char *text, int engine, uint32_t qpn) {
  gm_errors++;
  printf("model: error: %s (engine %d, QP %u)\n", text, engine, qpn);
}

static uint32_t gm_read_bucket(uint32_t qpn, uint32_t psn) {
  return (qpn * 40503u ^ psn) & (GM_READ_BUCKETS - 1u);
}

static void gm_read_remember(int engine, uint32_t qpn, uint32_t psn, uint32_t key, uint64_t laddr,
                             uint32_t len) {
  gm_read_record *record = (gm_read_record *)calloc(1, sizeof(gm_read_record));
  uint32_t bucket = gm_read_bucket(qpn, psn);
  record->qpn = qpn;
  record->psn = psn;
  record->key = key;
  record->laddr = laddr;
  record->len = len;
  record->next = gm_reads[engine][bucket];
  gm_reads[engine][bucket] = record;
}

int gm_read_lookup(int engine, uint32_t qpn, uint32_t psn, uint32_t *key, uint64_t *laddr,
                   uint32_t *len) {
  gm_read_record *record;
  for (record = gm_reads[engine][gm_read_bucket(qpn, psn)]; record; record = record->next) {
    if (record->qpn == qpn && record->psn == psn) {
      *key = record->key;
      *laddr = record->laddr;
      *len = record->len;
      return 1;
    }
  }
  return 0;
}

void gm_read_atomic_reset(int engine) {
  uint32_t bucket;
  for (bucket = 0; bucket < GM_READ_BUCKETS; bucket++) {
    while (gm_reads[engine][bucket]) {
      gm_read_record *next = gm_reads[engine][bucket]->next;
      free(gm_reads[engine][bucket]);
      gm_reads[engine][bucket] = next;
    }
    while (gm_alternatives[engine][bucket]) {
      gm_alternative *next = gm_alternatives[engine][bucket]->next;
      free(gm_alternatives[engine][bucket]);
      gm_alternatives[engine][bucket] = next;
    }
    while (gm_open_reads[engine][bucket]) {
      gm_open_read *next = gm_open_reads[engine][bucket]->next;
      free(gm_open_reads[engine][bucket]->runs);
      free(gm_open_reads[engine][bucket]);
      gm_open_reads[engine][bucket] = next;
    }
  }
}

/* Split a range into physical runs. Returns the count, or -1 when a page is not mapped */
static int gm_ra_runs(int engine, uint32_t key, uint64_t va, uint64_t len, gm_run **runs) {
  int count = 0;
  int room = 0;
  uint64_t offset = 0;
  *runs = NULL;
  while (offset < len) {
    uint64_t pa;
    uint64_t size;
    if (!gm_translate(engine, key, va + offset, &pa)) {
      free(*runs);
      *runs = NULL;
      return -1;
    }
    size = GM_PAGE - (pa & (GM_PAGE - 1));
    if (size > len - offset) size = len - offset;
    if (count > 0 && (*runs)[count - 1].pa + (*runs)[count - 1].len == pa) {
      (*runs)[count - 1].len += size;
    } else {
      if (count == room) {
        room = room ? 2 * room : 8;
        *runs = (gm_run *)realloc(*runs, sizeof(gm_run) * (size_t)room);
      }
      (*runs)[count].pa = pa;
      (*runs)[count].offset = offset;
      (*runs)[count].len = size;
      count++;
    }
    offset += size;
  }
  return count;
}

static uint32_t gm_alternative_bucket(uint64_t pa) {
  return (uint32_t)(pa ^ (pa >> 12) ^ (pa >> 24)) & (GM_READ_BUCKETS - 1u);
}

/* Let a READ target byte also hold a value; past the limit it may hold any */
static void gm_ra_allow(int engine, uint64_t pa, uint8_t value) {
  gm_alternative **bucket = &gm_alternatives[engine][gm_alternative_bucket(pa)];
  gm_alternative *entry;
  int i;
  for (entry = *bucket; entry && entry->pa != pa; entry = entry->next) {
  }
  if (!entry) {
    entry = (gm_alternative *)calloc(1, sizeof(gm_alternative));
    entry->pa = pa;
    entry->next = *bucket;
    *bucket = entry;
  }
  for (i = 0; i < entry->count; i++) {
    if (entry->values[i] == value) return;
  }
  if (entry->count < GM_ALTERNATIVES) {
    entry->values[entry->count++] = value;
  } else {
    gm_mem_page(gm_image(engine), pa, 1)->tag[pa & (GM_PAGE - 1)] |= GM_TAG_ANY;
  }
}

void gm_allow_value(int engine, uint64_t pa, uint8_t value) { gm_ra_allow(engine, pa, value); }

int gm_read_alternative(int engine, uint64_t pa, uint8_t value) {
  gm_alternative *entry;
  int i;
  for (entry = gm_alternatives[engine][gm_alternative_bucket(pa)]; entry; entry = entry->next) {
    if (entry->pa != pa) continue;
    for (i = 0; i < entry->count; i++) {
      if (entry->values[i] == value) return 1;
    }
  }
  return 0;
}

/* Keep a READ that later unfenced work of its QP may reach */
static void gm_read_open(int engine, uint32_t qpn, int source, uint32_t source_key,
                         uint64_t source_va, uint32_t target_key, uint64_t target_va,
                         uint64_t len) {
  gm_open_read *read = (gm_open_read *)calloc(1, sizeof(gm_open_read));
  gm_open_read **bucket = &gm_open_reads[engine][qpn & (GM_READ_BUCKETS - 1u)];
  read->qpn = qpn;
  read->target_key = target_key;
  read->target_va = target_va;
  read->run_count = gm_ra_runs(source, source_key, source_va, len, &read->runs);
  read->next = *bucket;
  *bucket = read;
}

/* A fenced WQE starts only after every earlier READ of its QP is complete */
void gm_read_fence(int engine, uint32_t qpn) {
  gm_open_read **link = &gm_open_reads[engine][qpn & (GM_READ_BUCKETS - 1u)];
  while (*link) {
    gm_open_read *read = *link;
    if (read->qpn != qpn) {
      link = &read->next;
      continue;
    }
    *link = read->next;
    free(read->runs);
    free(read);
  }
}

/* Bytes a WRITE or atomic of a QP just changed at its peer: every open READ of the QP that
   covers them may return the new values */
void gm_read_observe(int engine, uint32_t qpn, uint32_t key, uint64_t va, uint64_t len) {
  int peer = gm_peer(engine);
  gm_open_read *first = gm_open_reads[engine][qpn & (GM_READ_BUCKETS - 1u)];
  gm_open_read *read;
  gm_run *runs;
  int count;
  for (read = first; read && read->qpn != qpn; read = read->next) {
  }
  if (!read) return;
  count = gm_ra_runs(peer, key, va, len, &runs);
  for (read = first; read; read = read->next) {
    int r;
    if (read->qpn != qpn) continue;
    for (r = 0; r < read->run_count; r++) {
      const gm_run *source = &read->runs[r];
      int w;
      for (w = 0; w < count; w++) {
        uint64_t low = source->pa > runs[w].pa ? source->pa : runs[w].pa;
        uint64_t high = source->pa + source->len < runs[w].pa + runs[w].len
                            ? source->pa + source->len
                            : runs[w].pa + runs[w].len;
        uint64_t pa;
        for (pa = low; pa < high; pa++) {
          uint64_t target;
          if (gm_translate(engine, read->target_key,
                           read->target_va + source->offset + (pa - source->pa), &target)) {
            gm_ra_allow(engine, target, gm_mem_get(gm_image(peer), pa));
          }
        }
      }
    }
  }
  free(runs);
}

/* Mark one byte the engine writes. A byte written before may be written once more */
static void gm_ra_mark(int engine, uint64_t pa, uint8_t tag) {
  gm_page *page = gm_mem_page(gm_image(engine), pa, 1);
  uint32_t offset = (uint32_t)(pa & (GM_PAGE - 1));
  if ((page->tag[offset] & (GM_TAG_TARGET | GM_TAG_OPTIONAL)) && page->allow[offset] < 255) {
    page->allow[offset]++;
  }
  page->tag[offset] |= (uint8_t)(tag | GM_TAG_TRACK);
}

/* Copy bytes from the responder's image into the requester's */
static int gm_ra_copy(int source, uint32_t source_key, uint64_t source_va, int target,
                      uint32_t target_key, uint64_t target_va, uint64_t len, uint8_t tag) {
  uint64_t i;
  for (i = 0; i < len; i++) {
    uint64_t from;
    uint64_t to;
    uint8_t value;
    if (!gm_translate(source, source_key, source_va + i, &from) ||
        !gm_translate(target, target_key, target_va + i, &to)) {
      return 0;
    }
    value = gm_mem_get(gm_image(source), from);
    gm_mem_put(gm_image(target), to, value);
    gm_ra_mark(target, to, tag);
  }
  return 1;
}

/* Copy the bytes whose target page is mapped, as bytes that may or may not be written */
static void gm_ra_copy_mapped(int source, uint32_t source_key, uint64_t source_va, int target,
                              uint32_t target_key, uint64_t target_va, uint64_t len) {
  uint64_t i;
  for (i = 0; i < len; i++) {
    if (gm_mapped(target, target_key, target_va + i, 1)) {
      gm_ra_copy(source, source_key, source_va + i, target, target_key, target_va + i, 1,
                 GM_TAG_ANY);
    }
  }
}

/* Responder state that stops a request before it runs: the requester sees a status */
static int gm_ra_refused(int engine, uint32_t qpn, gm_qp_view *peer, int peer_engine,
                         uint32_t peer_qpn, uint8_t right_flag, gm_cqe *cqe) {
  if (peer->error || peer->state != 1) {
    cqe->status_mask = 1u << GM_ST_RETRY;
    gm_qp_fail(engine, qpn);
    return 1;
  }
  if (!(peer->flags & right_flag)) {
    cqe->status_mask = 1u << GM_ST_REMOTE_INVALID;
    gm_qp_fail(engine, qpn);
    gm_qp_fail(peer_engine, peer_qpn);
    gm_qp_refused(engine, qpn);
    return 1;
  }
  return 0;
}

/* One READ, as requests of up to 256 MTUs */
static void gm_read(int engine, uint32_t qpn, const gm_qp_view *qp, const uint8_t *wqe) {
  int peer_engine = gm_peer(engine);
  gm_qp_view peer;
  uint16_t index = (uint16_t)gm_get_le(wqe + 2, 2);
  uint32_t len = (uint32_t)gm_get_le(wqe + 4, 4);
  uint64_t laddr = gm_get_le(wqe + 8, 8);
  uint64_t raddr = gm_get_le(wqe + 16, 8);
  uint32_t rkey = (uint32_t)gm_get_le(wqe + 24, 4);
  uint32_t lkey = (uint32_t)gm_get_le(wqe + 28, 4);
  uint64_t span = (uint64_t)GM_READ_SPAN * qp->mtu;
  uint32_t requests = (uint32_t)((len + span - 1) / span);
  uint32_t first_psn = gm_qp_next_psn(engine, qpn);
  gm_cqe *cqe = gm_qp_expect(engine, qpn, 0, GM_ST_OK);
  uint32_t j;
  int local_ok;
  cqe->wqe_index = index;
  cqe->opcode = GM_WQE_READ;

  if (len == 0) {
    gm_ra_fault("READ of 0 bytes", engine, qpn);
    return;
  }
  local_ok = gm_access(engine, lkey, qp->pd, laddr, len, GM_RIGHT_LOCAL_WRITE);
  gm_qp_advance(engine, qpn, requests, 0);
  for (j = 0; j < requests; j++) {
    uint64_t offset = (uint64_t)j * span;
    uint32_t size = (uint32_t)(j + 1 < requests ? span : len - offset);
    gm_read_remember(engine, qpn, (first_psn + j) & GM_RA_PSN_MASK, lkey, laddr + offset, size);
  }
  if (!gm_qp_look(peer_engine, qp->remote_qpn, &peer)) {
    gm_ra_fault("READ from a QP the model does not know", peer_engine, qp->remote_qpn);
    return;
  }
  if (gm_ra_refused(engine, qpn, &peer, peer_engine, qp->remote_qpn, GM_CFG_REMOTE_READ, cqe)) {
    return;
  }

  /* Run the requests in PSN order; a refused one ends the READ */
  for (j = 0; j < requests; j++) {
    uint64_t offset = (uint64_t)j * span;
    uint64_t size = j + 1 < requests ? span : len - offset;
    if (!gm_access(peer_engine, rkey, peer.pd, raddr + offset, size, GM_RIGHT_REMOTE_READ) ||
        !gm_mapped(peer_engine, rkey, raddr + offset, size)) {
      cqe->status_mask = 1u << GM_ST_REMOTE_ACCESS;
      gm_qp_fail(engine, qpn);
      gm_qp_fail(peer_engine, qp->remote_qpn);
      gm_qp_refused(engine, qpn);
      break;
    }
    gm_qp_advance(peer_engine, qp->remote_qpn, 0, 1);
  }

  /* A result that fails its translation completes the READ with a local access error. Nothing
     lands outside the lkey's rights, and the bytes of valid pages may or may not be placed */
  if (j == requests && !(local_ok && gm_mapped(engine, lkey, laddr, len))) {
    cqe->status_mask = 1u << GM_ST_LOCAL_ACCESS;
    gm_qp_fail(engine, qpn);
    if (local_ok) gm_ra_copy_mapped(peer_engine, rkey, raddr, engine, lkey, laddr, len);
    gm_read_open(engine, qpn, peer_engine, rkey, raddr, lkey, laddr, len);
    gm_qp_track(engine, qpn, engine, lkey, laddr, len);
    return;
  }

  /* Responses of a READ that ended in error may or may not be placed */
  if (!gm_ra_copy(peer_engine, rkey, raddr, engine, lkey, laddr,
                  (uint64_t)(j < requests ? (uint64_t)j * span : len),
                  j < requests ? GM_TAG_ANY : GM_TAG_TARGET)) {
    gm_ra_fault("READ source or target page not mapped", engine, qpn);
  }
  gm_read_open(engine, qpn, peer_engine, rkey, raddr, lkey, laddr, len);
  gm_qp_track(engine, qpn, engine, lkey, laddr, len);
}

/* One compare-and-swap or fetch-and-add */
static void gm_atomic(int engine, uint32_t qpn, const gm_qp_view *qp, const uint8_t *wqe) {
  int peer_engine = gm_peer(engine);
  gm_qp_view peer;
  uint8_t opcode = wqe[0];
  uint16_t index = (uint16_t)gm_get_le(wqe + 2, 2);
  uint64_t laddr = gm_get_le(wqe + 8, 8);
  uint64_t raddr = gm_get_le(wqe + 16, 8);
  uint32_t rkey = (uint32_t)gm_get_le(wqe + 24, 4);
  uint32_t lkey = (uint32_t)gm_get_le(wqe + 28, 4);
  uint64_t compare = gm_get_le(wqe + 48, 8);
  uint64_t swap_add = gm_get_le(wqe + 56, 8);
  uint32_t psn = gm_qp_next_psn(engine, qpn);
  gm_cqe *cqe = gm_qp_expect(engine, qpn, 0, GM_ST_OK);
  uint64_t target;
  uint64_t result;
  uint64_t original;
  uint8_t bytes[GM_ATOMIC_BYTES];
  int hit;
  int i;
  int local_ok;
  cqe->wqe_index = index;
  cqe->opcode = opcode;

  if ((laddr & 7u) != 0) {
    gm_ra_fault("atomic result not 8-byte aligned", engine, qpn);
    return;
  }
  local_ok = gm_access(engine, lkey, qp->pd, laddr, GM_ATOMIC_BYTES, GM_RIGHT_LOCAL_WRITE) &&
             gm_mapped(engine, lkey, laddr, GM_ATOMIC_BYTES);
  gm_qp_advance(engine, qpn, 1, 0);
  gm_read_remember(engine, qpn, psn, lkey, laddr, GM_ATOMIC_BYTES);
  if (!gm_qp_look(peer_engine, qp->remote_qpn, &peer)) {
    gm_ra_fault("atomic to a QP the model does not know", peer_engine, qp->remote_qpn);
    return;
  }
  if (gm_ra_refused(engine, qpn, &peer, peer_engine, qp->remote_qpn, GM_CFG_REMOTE_ATOMIC, cqe)) {
    return;
  }
  if ((raddr & 7u) != 0 ||
      !gm_access(peer_engine, rkey, peer.pd, raddr, GM_ATOMIC_BYTES, GM_RIGHT_REMOTE_ATOMIC) ||
      !gm_translate(peer_engine, rkey, raddr, &target)) {
    cqe->status_mask = 1u << GM_ST_REMOTE_ACCESS;
    gm_qp_fail(engine, qpn);
    gm_qp_fail(peer_engine, qp->remote_qpn);
    gm_qp_refused(engine, qpn);
    return;
  }

  /* Execute once at the responder */
  for (i = 0; i < (int)GM_ATOMIC_BYTES; i++) bytes[i] = gm_mem_get(gm_image(peer_engine), target + i);
  original = gm_get_le(bytes, GM_ATOMIC_BYTES);
  hit = opcode == GM_WQE_FETCH_ADD || original == compare;
  result = opcode == GM_WQE_FETCH_ADD ? original + swap_add : (hit ? swap_add : original);
  gm_put_le(bytes, result, GM_ATOMIC_BYTES);
  for (i = 0; i < (int)GM_ATOMIC_BYTES; i++) {
    gm_mem_put(gm_image(peer_engine), target + i, bytes[i]);
    gm_ra_mark(peer_engine, target + i, hit ? GM_TAG_TARGET : GM_TAG_OPTIONAL);
  }
  gm_qp_advance(peer_engine, qp->remote_qpn, 0, 1);
  gm_read_observe(engine, qpn, rkey, raddr, GM_ATOMIC_BYTES);

  /* A result that fails its translation is not written and fails the WQE locally */
  if (!local_ok) {
    cqe->status_mask = 1u << GM_ST_LOCAL_ACCESS;
    gm_qp_fail(engine, qpn);
    gm_qp_track(engine, qpn, peer_engine, rkey, raddr, GM_ATOMIC_BYTES);
    return;
  }

  /* Return the original value to the requester */
  gm_put_le(bytes, original, GM_ATOMIC_BYTES);
  for (i = 0; i < (int)GM_ATOMIC_BYTES; i++) {
    uint64_t pa;
    if (!gm_translate(engine, lkey, laddr + i, &pa)) {
      gm_ra_fault("atomic result page not mapped", engine, qpn);
      return;
    }
    gm_mem_put(gm_image(engine), pa, bytes[i]);
    gm_ra_mark(engine, pa, GM_TAG_TARGET);
  }
  gm_qp_track(engine, qpn, engine, lkey, laddr, GM_ATOMIC_BYTES);
  gm_qp_track(engine, qpn, peer_engine, rkey, raddr, GM_ATOMIC_BYTES);
}

void gm_read_atomic(int engine, uint32_t qpn, const uint8_t *wqe) {
  gm_qp_view qp;
  if (!gm_qp_look(engine, qpn, &qp)) {
    gm_ra_fault("READ or atomic on a QP the model does not know", engine, qpn);
    return;
  }
  if (wqe[0] == GM_WQE_READ) {
    gm_read(engine, qpn, &qp, wqe);
  } else {
    gm_atomic(engine, qpn, &qp, wqe);
  }
}

/* A QP cut by an error while its messages run: open WQEs may still complete OK up to the first
   that takes the status, the entry check flushes every later one, and every target of the QP may
   hold any part of its data */
void gm_read_cut(int engine, uint32_t qpn, uint8_t first_status, int may_complete) {
  gm_cqe *cqe = gm_qp_pending(engine, qpn, 0);
  uint8_t status = first_status;
  for (; cqe; cqe = cqe->next) {
    cqe->status_mask = (uint8_t)((may_complete ? cqe->status_mask : 0u) | (1u << status));
    if (!may_complete) status = GM_ST_FLUSHED;
  }
  gm_qp_loosen(engine, qpn);
  gm_qp_fail(engine, qpn);
}
