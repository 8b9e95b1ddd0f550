/* Geldrop-RDMA transport reference model */

#ifndef GDR_MODEL_H
#define GDR_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define GM_ENGINES 2
#define GM_QPS 65536
#define GM_REGIONS 1024
#define GM_CQS 256
#define GM_VECTORS 256
#define GM_PAGE 4096u
#define GM_BUCKETS 4096u

/* Context line stride and the bytes the engine writes back (RSP, REQ and REC) */
#define GM_LINE_BYTES 512u
#define GM_LINE_WRITTEN_FIRST 64u
#define GM_LINE_WRITTEN_END (GM_LINE_BYTES < 320u ? GM_LINE_BYTES : 320u)

/* Byte tags of the model image */
#define GM_TAG_TRACK 0x01u  /* compared with host memory at the end */
#define GM_TAG_TARGET 0x02u /* a message places this byte */
#define GM_TAG_ANY 0x04u    /* the byte may or may not be written */
#define GM_TAG_OPTIONAL 0x08u /* the byte may be written with its value */

/* Completion status codes */
enum {
  GM_ST_OK = 0,
  GM_ST_FLUSHED = 1,
  GM_ST_LOCAL_ACCESS = 2,
  GM_ST_REMOTE_ACCESS = 3,
  GM_ST_RETRY = 4,
  GM_ST_REMOTE_INVALID = 5,
  GM_ST_DMA = 6,
  GM_ST_RNR = 7
};

/* Send WQE opcodes */
enum {
  GM_WQE_WRITE = 0,
  GM_WQE_WRITE_IMM = 1,
  GM_WQE_SEND = 2,
  GM_WQE_SEND_IMM = 3,
  GM_WQE_READ = 4,
  GM_WQE_CMP_SWAP = 5,
  GM_WQE_FETCH_ADD = 6
};

/* Sparse host memory, shared by the model image and the bench's memory */
typedef struct gm_page {
  uint64_t base;
  struct gm_page *next;
  uint8_t data[GM_PAGE];
  uint8_t tag[GM_PAGE];
  uint8_t count[GM_PAGE];
  uint8_t allow[GM_PAGE];
} gm_page;

typedef struct {
  gm_page *bucket[GM_BUCKETS];
} gm_mem;

gm_page *gm_mem_page(gm_mem *mem, uint64_t addr, int create);
uint8_t gm_mem_get(gm_mem *mem, uint64_t addr);
void gm_mem_put(gm_mem *mem, uint64_t addr, uint8_t value);
void gm_mem_clear(gm_mem *mem);
uint64_t gm_get_le(const uint8_t *bytes, int count);
void gm_put_le(uint8_t *bytes, uint64_t value, int count);

/* Expected completion entry */
typedef struct gm_cqe {
  uint8_t opcode;
  uint8_t status_mask; /* bit s allows status s */
  uint8_t imm_valid;
  uint8_t recv;
  uint32_t qpn;
  uint16_t wqe_index;
  uint32_t byte_len;
  uint32_t imm;
  uint8_t cqn;
  uint8_t opcode_loose; /* an error entry may carry the opcode instead of 0xFF */
  struct gm_cqe *next;
} gm_cqe;

/* Model state of one engine */
gm_mem *gm_image(int engine);
void gm_set_loopback(int engine, int on);
int gm_peer(int engine);
void gm_reset_engine(int engine);
void gm_set_qpc_base(int engine, uint64_t base);
void gm_region_set(int engine, int index, const uint32_t words[8]);
void gm_cq_set(int engine, int index, const uint32_t words[3]);
void gm_msi_set(int engine, int index, const uint32_t words[4]);
int gm_msi_lookup(int engine, uint64_t addr, uint32_t *data);
int gm_cq_lookup(int engine, uint64_t addr);
uint32_t gm_cq_written(int engine, int cqn);

/* Connections and work */
void gm_qp_load(int engine, uint32_t qpn);
void gm_qp_forget(int engine, uint32_t qpn);
int gm_post_send(int engine, uint32_t qpn, uint16_t producer);
int gm_post_recv(int engine, uint32_t qpn, uint16_t producer);
void gm_set_lenient(int engine, uint32_t qpn);
void gm_qp_loosen(int engine, uint32_t qpn);
int gm_translate(int engine, uint32_t key, uint64_t va, uint64_t *pa);
uint64_t gm_pte_addr(int engine, uint32_t key, uint64_t va);
int gm_mapped(int engine, uint32_t key, uint64_t va, uint64_t len);
uint32_t gm_qp_next_psn(int engine, uint32_t qpn);
uint32_t gm_qp_epsn(int engine, uint32_t qpn);
int gm_qp_error(int engine, uint32_t qpn);
uint32_t gm_qp_remote(int engine, uint32_t qpn);
int gm_qp_mtu(int engine, uint32_t qpn);

/* Completion scoreboard */
int gm_cqe_check(int engine, int cqn, uint64_t addr, const uint8_t *entry, char *why, int why_len);
int gm_cqe_outstanding(int engine);
void gm_cqe_report(int engine);

/* QP state the READ and atomic model reads and moves */
typedef struct {
  uint8_t state;
  uint8_t flags;
  uint32_t mtu;
  uint16_t pd;
  uint32_t remote_qpn;
  int error;
  uint64_t rq_base;
  uint8_t rq_log;
} gm_qp_view;

int gm_qp_look(int engine, uint32_t qpn, gm_qp_view *view);
void gm_qp_advance(int engine, uint32_t qpn, uint32_t sent, uint32_t received);
void gm_qp_fail(int engine, uint32_t qpn);
void gm_qp_refused(int engine, uint32_t qpn);
void gm_qp_track(int engine, uint32_t qpn, int target_engine, uint32_t key, uint64_t va,
                 uint64_t len);
gm_cqe *gm_qp_expect(int engine, uint32_t qpn, int recv, uint8_t status);
gm_cqe *gm_qp_pending(int engine, uint32_t qpn, int recv);
int gm_access(int engine, uint32_t key, uint16_t pd, uint64_t va, uint64_t len, uint8_t right);

/* READ and atomic part (gdr_model_ra.c) */
void gm_read_atomic(int engine, uint32_t qpn, const uint8_t *wqe);
int gm_read_lookup(int engine, uint32_t qpn, uint32_t psn, uint32_t *key, uint64_t *laddr,
                   uint32_t *len);
void gm_read_atomic_reset(int engine);
void gm_read_cut(int engine, uint32_t qpn, uint8_t first_status, int may_complete);
void gm_read_fence(int engine, uint32_t qpn);
void gm_read_observe(int engine, uint32_t qpn, uint32_t key, uint64_t va, uint64_t len);
int gm_read_alternative(int engine, uint64_t pa, uint8_t value);
void gm_allow_value(int engine, uint64_t pa, uint8_t value);

/* SEND part (gdr_model_send.c) and the hooks it uses */
void gm_post_one(int engine, uint32_t qpn, const uint8_t *wqe);
int gm_qp_recv_take(int engine, uint32_t qpn);
int gm_qp_rq_posted(int engine, uint32_t qpn, uint16_t index);
void gm_send(int engine, uint32_t qpn, const uint8_t *wqe);
int gm_send_holds(int engine, uint32_t qpn);
void gm_send_hold(int engine, uint32_t qpn, const uint8_t *wqe);
void gm_send_recv_posted(int engine, uint32_t qpn);
void gm_send_give_up(int engine, uint32_t qpn);
void gm_send_injected(int engine, uint32_t qpn, const uint8_t *wqe);
void gm_send_forget(int engine, uint32_t qpn);
void gm_send_reset(int engine);
int gm_send_target_of(int engine, uint32_t qpn, uint32_t ssn, uint32_t *key, uint64_t *addr,
                      uint32_t *len);

/* Faults the model found in its own inputs */
extern int gm_errors;

#ifdef __cplusplus
}
#endif

#endif
