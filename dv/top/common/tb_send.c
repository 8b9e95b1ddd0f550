/* Top-level testbench SEND set-up and checks */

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

#ifdef __cplusplus
}
#endif
