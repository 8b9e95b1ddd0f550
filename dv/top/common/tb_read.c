/* Top-level testbench READ and atomic checks */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "tb_host.h"

#ifdef __cplusplus
extern "C" {
#endif

#define TB_READ_BUCKETS 1024u
#define TB_READ_CONFIRM_IDLE 64
#define TB_READ_RESPONSES 256
#define TB_OP_READ_REQ 0x0Cu
#define TB_OP_READ_RESP 0x0Du
#define TB_OP_CMP_SWAP 0x0Eu
#define TB_OP_FETCH_ADD 0x0Fu
#define TB_OP_ATOMIC_RESP 0x10u

/* Responses seen by one requester for one READ request or atomic */
typedef struct tb_answer {
  uint32_t qpn;
  uint32_t psn;
  uint32_t expected;
  uint32_t received;
  uint8_t seen[TB_READ_RESPONSES / 8];
  unsigned long long seen_at[TB_READ_RESPONSES];
  int complete;
  unsigned long long complete_at;
  struct tb_answer *next;
} tb_answer;

static tb_answer *tb_answers[GM_ENGINES][TB_READ_BUCKETS];
static long long tb_read_counts[GM_ENGINES][4];

static uint32_t tb_read_be(const uint8_t *bytes, int count) {
  uint32_t value = 0;
  int i;
  for (i = 0; i < count; i++) value = (value << 8) | bytes[i];
  return value;
}

static tb_answer *tb_answer_find(int engine, uint32_t qpn, uint32_t psn, int create) {
  uint32_t bucket = (qpn * 40503u ^ psn) & (TB_READ_BUCKETS - 1u);
  tb_answer *answer;
  uint32_t key;
  uint64_t laddr;
  uint32_t len;
  int mtu;
  for (answer = tb_answers[engine][bucket]; answer; answer = answer->next) {
    if (answer->qpn == qpn && answer->psn == psn) return answer;
  }
  if (!create || !gm_read_lookup(engine, qpn, psn, &key, &laddr, &len)) return NULL;
  mtu = gm_qp_mtu(engine, qpn);
  answer = (tb_answer *)calloc(1, sizeof(tb_answer));
  answer->qpn = qpn;
  answer->psn = psn;
  answer->expected = mtu > 0 ? (len + (uint32_t)mtu - 1u) / (uint32_t)mtu : 1u;
  answer->next = tb_answers[engine][bucket];
  tb_answers[engine][bucket] = answer;
  return answer;
}

void tb_read_reset(int engine) {
  uint32_t bucket;
  for (bucket = 0; bucket < TB_READ_BUCKETS; bucket++) {
    while (tb_answers[engine][bucket]) {
      tb_answer *next = tb_answers[engine][bucket]->next;
      free(tb_answers[engine][bucket]);
      tb_answers[engine][bucket] = next;
    }
  }
  memset(tb_read_counts[engine], 0, sizeof(tb_read_counts[engine]));
  tb_order_reset(engine);
}

/* Requests and responses the requester counted: 0 READ requests, 1 atomics, 2 READ responses, 3 atomic responses */
long long tb_read_count(int engine, int which) { return tb_read_counts[engine][which & 3]; }

/* A READ request or atomic leaving its requester: never one already answered, and after an ACK
   covered it only as a re-request drawn by its last response or in a timeout's round */
int tb_read_sent(int engine, uint32_t qpn, uint8_t opcode, uint32_t psn, const uint8_t *ext,
                 unsigned long long idle, int acknowledged, int resent, long long cycle) {
  tb_answer *answer;
  char text[256];
  int covered = acknowledged;
  int mtu;
  uint32_t range = 0;
  if (opcode != TB_OP_READ_REQ && opcode != TB_OP_CMP_SWAP && opcode != TB_OP_FETCH_ADD) return 0;
  tb_read_counts[engine][opcode == TB_OP_READ_REQ ? 0 : 1]++;
  answer = tb_answer_find(engine, qpn, psn, 1);
  if (!answer) {
    snprintf(text, sizeof(text), "engine %d QP %u sent %s PSN 0x%06x that no WQE asked for", engine,
             qpn, opcode == TB_OP_READ_REQ ? "READ" : "atomic", psn);
    tb_fail_text(text);
    return 1;
  }
  /* A response acknowledges its request while the QP holds no bitmap, and an ACK always does */
  acknowledged = acknowledged || tb_order_answered_ack(engine, qpn, psn);
  if (answer->complete && answer->complete_at + TB_READ_CONFIRM_IDLE <= idle && acknowledged) {
    snprintf(text, sizeof(text), "engine %d QP %u sent %s PSN 0x%06x again after its response was complete",
             engine, qpn, opcode == TB_OP_READ_REQ ? "READ" : "atomic", psn);
    tb_fail_text(text);
    return 1;
  }

  /* Hand a covered resend of an incomplete request that its last response did not draw to the
     count of timeout rounds */
  mtu = gm_qp_mtu(engine, qpn);
  if (opcode == TB_OP_READ_REQ && mtu > 0) range = tb_read_be(ext + 20, 4) / (uint32_t)mtu;
  if (resent && covered && !answer->complete) {
    uint32_t last = answer->expected > 0 ? answer->expected - 1u : 0u;
    int drawn = opcode == TB_OP_READ_REQ && last < TB_READ_RESPONSES &&
                ((answer->seen[last >> 3] >> (last & 7)) & 1u);
    if (!drawn) tb_order_read_timeout(engine, qpn, psn, range, cycle);
  }

  /* A re-request asks only for responses still missing. A complete READ that is not acknowledged
     is sent again whole by a round. */
  if (opcode == TB_OP_READ_REQ && !(answer->complete && !acknowledged)) {
    uint32_t offset = tb_read_be(ext + 20, 4);
    uint32_t index = range;
    if (mtu > 0 && offset % (uint32_t)mtu != 0) {
      snprintf(text, sizeof(text), "engine %d QP %u READ PSN 0x%06x re-requested at offset %u, not a response boundary",
               engine, qpn, psn, offset);
      tb_fail_text(text);
      return 1;
    }
    if (index < TB_READ_RESPONSES && ((answer->seen[index >> 3] >> (index & 7)) & 1u) &&
        answer->seen_at[index] + TB_READ_CONFIRM_IDLE <= idle) {
      snprintf(text, sizeof(text), "engine %d QP %u READ PSN 0x%06x re-requested response %u it already had",
               engine, qpn, psn, index);
      tb_fail_text(text);
      return 1;
    }
  }
  tb_pass_count();
  return 1;
}

/* A READ or atomic response delivered intact to its requester */
void tb_read_delivered(int engine, uint32_t qpn, uint8_t opcode, uint32_t psn, const uint8_t *ext,
                       unsigned long long idle) {
  tb_answer *answer;
  if (opcode != TB_OP_READ_RESP && opcode != TB_OP_ATOMIC_RESP) return;
  tb_read_counts[engine][opcode == TB_OP_READ_RESP ? 2 : 3]++;
  tb_order_answer(engine, qpn, psn);
  answer = tb_answer_find(engine, qpn, psn, 1);
  if (!answer || answer->complete) return;
  if (opcode == TB_OP_READ_RESP) {
    int mtu = gm_qp_mtu(engine, qpn);
    uint32_t index = mtu > 0 ? tb_read_be(ext + 4, 4) / (uint32_t)mtu : 0;
    if (index >= TB_READ_RESPONSES || ((answer->seen[index >> 3] >> (index & 7)) & 1u)) return;
    answer->seen[index >> 3] |= (uint8_t)(1u << (index & 7));
    answer->seen_at[index] = idle;
    answer->received++;
    if (answer->received < answer->expected) return;
  }
  answer->complete = 1;
  answer->complete_at = idle;
}

/* Whether any response of a READ request has reached its requester */
int tb_read_answered(int engine, uint32_t qpn, uint32_t psn) {
  tb_answer *answer = tb_answer_find(engine, qpn, psn, 0);
  return answer && (answer->received > 0 || answer->complete);
}

/* A corrupted READ response may be placed before its CRC fails, and its retransmission writes again */
void tb_read_bad_copy(int engine, uint32_t qpn, uint8_t opcode, uint32_t psn, const uint8_t *ext,
                      int pay_len) {
  uint32_t key;
  uint64_t laddr;
  uint32_t len;
  uint32_t offset;
  int i;
  if (opcode != TB_OP_READ_RESP || !gm_read_lookup(engine, qpn, psn, &key, &laddr, &len)) return;
  offset = tb_read_be(ext + 4, 4);
  for (i = 0; i < pay_len; i++) {
    uint64_t pa;
    if (gm_translate(engine, key, laddr + offset + (uint64_t)i, &pa)) {
      gm_page *page = gm_mem_page(&tb_memory[engine], pa, 1);
      if (page->allow[pa & (GM_PAGE - 1)] < 255) page->allow[pa & (GM_PAGE - 1)]++;
    }
  }
}

/* Test controls */

void tb_read_cut(int engine, int qpn, int status, int may_complete) {
  gm_read_cut(engine, (uint32_t)qpn, (uint8_t)status, may_complete);
}

/* Leave bytes out of the final comparison; the test checks them itself */
void tb_read_loosen(int engine, int key, long long va, long long len) {
  long long i;
  for (i = 0; i < len; i++) {
    uint64_t pa;
    if (gm_translate(engine, (uint32_t)key, (uint64_t)(va + i), &pa)) {
      gm_mem_page(gm_image(engine), pa, 1)->tag[pa & (GM_PAGE - 1)] |= GM_TAG_ANY;
    }
  }
}

/* One byte of host memory as the engine left it, or -1 when unmapped */
int tb_mem_byte(int engine, int key, long long va) {
  uint64_t pa;
  if (!gm_translate(engine, (uint32_t)key, (uint64_t)va, &pa)) return -1;
  return gm_mem_get(&tb_memory[engine], pa);
}

/* One byte of the model image, or -1 when unmapped */
int tb_model_byte(int engine, int key, long long va) {
  uint64_t pa;
  if (!gm_translate(engine, (uint32_t)key, (uint64_t)va, &pa)) return -1;
  return gm_mem_get(gm_image(engine), pa);
}

/* Eight bytes of the model image, little endian */
long long tb_model_value(int engine, int key, long long va) {
  uint64_t value = 0;
  int i;
  for (i = 7; i >= 0; i--) value = (value << 8) | (uint8_t)tb_model_byte(engine, key, va + i);
  return (long long)value;
}

#ifdef __cplusplus
}
#endif
