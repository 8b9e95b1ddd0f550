/* Top-level testbench host side */

#ifndef TB_HOST_H
#define TB_HOST_H

#include <stdint.h>

#include "../../model/gdr_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Kinds of engine writes the bench allows, kept in the tag bytes of its memory */
#define TB_ALLOW_CTX 0x01u
#define TB_ALLOW_CQ 0x02u
#define TB_ALLOW_MSI 0x04u

#define TB_PSN_MASK 0xFFFFFFu

typedef struct {
  uint64_t mac;
  uint32_t ipv4;
  uint8_t ipv6[16];
} tb_address;

extern gm_mem tb_memory[GM_ENGINES];
extern tb_address tb_addresses[GM_ENGINES];

uint32_t tb_random(void);
void tb_fail_text(const char *text);
void tb_pass_count(void);
const char *tb_work_dir(void);
void tb_setup(int engine, uint64_t addr, const uint8_t *bytes, int count);

/* Link and invariant hooks the host side calls */
void tb_inv_qp(int engine, uint32_t qpn, uint32_t send_psn, uint32_t recv_psn);

/* READ and atomic hooks (tb_read.c) */
int tb_read_sent(int engine, uint32_t qpn, uint8_t opcode, uint32_t psn, const uint8_t *ext,
                 unsigned long long idle, int acknowledged, int resent, long long cycle);
void tb_read_delivered(int engine, uint32_t qpn, uint8_t opcode, uint32_t psn, const uint8_t *ext,
                       unsigned long long idle);
void tb_read_bad_copy(int engine, uint32_t qpn, uint8_t opcode, uint32_t psn, const uint8_t *ext,
                      int pay_len);
void tb_read_reset(int engine);
int tb_read_answered(int engine, uint32_t qpn, uint32_t psn);

/* Transmit order hooks (tb_send.c) */
void tb_order_qp(int engine, uint32_t qpn, uint32_t send_psn);
void tb_order_sent(int engine, uint32_t qpn, uint8_t opcode, uint32_t psn, long long cycle);
void tb_order_ack(int engine, uint32_t qpn, const uint8_t *ext, int ignored, int bitmap);
void tb_order_answer(int engine, uint32_t qpn, uint32_t psn);
int tb_order_answered_ack(int engine, uint32_t qpn, uint32_t psn);
void tb_order_reset(int engine);
void tb_order_read_timeout(int engine, uint32_t qpn, uint32_t psn, uint32_t range, long long cycle);

/* SEND hooks (tb_send.c) */
void tb_send_bad_copy(int engine, uint32_t qpn, const uint8_t *ext, int pay_len);
void tb_link_inject_request(int d, long long cycle, const uint8_t *transport, int len);

#ifdef __cplusplus
}
#endif

#endif
