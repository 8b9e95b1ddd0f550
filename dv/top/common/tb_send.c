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

#ifdef __cplusplus
}
#endif
