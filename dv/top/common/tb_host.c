/* Top-level testbench host memory and set-up */

#include "tb_host.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <unistd.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define TB_QPC_BASE 0x0000000010000000ull
#define TB_RING_BASE 0x0000000020000000ull
#define TB_PT_BASE 0x0000000030000000ull
#define TB_DATA_BASE 0x0000000100000000ull
#define TB_ERROR_RANGES 16
#define TB_RNR_RETRY_LIMIT 7
#define TB_RNR_DELAY 16
#define TB_REPORT_LIMIT 20

gm_mem tb_memory[GM_ENGINES];
tb_address tb_addresses[GM_ENGINES];

static uint64_t tb_rng = 0x9E3779B97F4A7C15ull;
static uint64_t tb_next_ring[GM_ENGINES];
static uint64_t tb_next_pt[GM_ENGINES];
static uint64_t tb_next_data[GM_ENGINES];
static uint64_t tb_error_base[GM_ENGINES][TB_ERROR_RANGES];
static uint64_t tb_error_len[GM_ENGINES][TB_ERROR_RANGES];
static uint64_t tb_error_once_base[GM_ENGINES];
static uint64_t tb_error_once_len[GM_ENGINES];
static int tb_passed;
static int tb_failed;
static int tb_msi_count[GM_ENGINES][GM_VECTORS];
static char tb_dir[1024];

/* Checks and reporting */

uint32_t tb_random(void) {
  tb_rng ^= tb_rng << 13;
  tb_rng ^= tb_rng >> 7;
  tb_rng ^= tb_rng << 17;
  return (uint32_t)(tb_rng >> 16);
}

void tb_fail_text(const char *text) {
  tb_failed++;
  if (tb_failed <= 200) printf("ERROR: %s\n", text);
}

void tb_pass_count(void) { tb_passed++; }

int tb_checks_passed(void) { return tb_passed; }

int tb_checks_failed(void) { return tb_failed + gm_errors; }

/* Output folder: the bench's build folder, one above the executable */
const char *tb_work_dir(void) {
  const char *env = getenv("BENCH_BUILD");
  if (tb_dir[0]) return tb_dir;
  if (env && env[0]) {
    snprintf(tb_dir, sizeof(tb_dir), "%s", env);
  } else {
    ssize_t len = readlink("/proc/self/exe", tb_dir, sizeof(tb_dir) - 1);
    int cut;
    tb_dir[len > 0 ? len : 0] = 0;
    for (cut = 0; cut < 2; cut++) {
      char *slash = strrchr(tb_dir, '/');
      if (slash) *slash = 0;
    }
    if (!tb_dir[0]) snprintf(tb_dir, sizeof(tb_dir), ".");
  }
  return tb_dir;
}

void tb_init(int seed) {
  int engine;
  tb_rng ^= (uint64_t)(uint32_t)seed * 0x2545F4914F6CDD1Dull;
  for (engine = 0; engine < GM_ENGINES; engine++) {
    tb_next_ring[engine] = TB_RING_BASE;
    tb_next_pt[engine] = TB_PT_BASE;
    tb_next_data[engine] = TB_DATA_BASE;
    gm_set_qpc_base(engine, TB_QPC_BASE);
    tb_addresses[engine].mac = 0x020000000001ull + (uint64_t)engine;
    tb_addresses[engine].ipv4 = 0x0A000001u + (uint32_t)engine;
    memset(tb_addresses[engine].ipv6, 0, 16);
    tb_addresses[engine].ipv6[0] = 0xFD;
    tb_addresses[engine].ipv6[15] = (uint8_t)(1 + engine);
  }
}

/* Register values of an engine's own addresses: 0 MAC_LO, 1 MAC_HI, 2 IPV4, 3 to 6 IPV6_0 to IPV6_3 */
int tb_address_word(int engine, int word) {
  tb_address *address = &tb_addresses[engine];
  if (word == 0) return (int)(uint32_t)address->mac;
  if (word == 1) return (int)(uint32_t)(address->mac >> 32);
  if (word == 2) return (int)address->ipv4;
  {
    int base = 4 * (6 - word);
    return (int)(((uint32_t)address->ipv6[base] << 24) | ((uint32_t)address->ipv6[base + 1] << 16) |
                 ((uint32_t)address->ipv6[base + 2] << 8) | address->ipv6[base + 3]);
  }
}

long long tb_qpc_base(void) { return (long long)TB_QPC_BASE; }

/* Set-up writes go to host memory and to the model's image */
static void tb_setup_byte(int engine, uint64_t addr, uint8_t value, uint8_t tag) {
  gm_page *page = gm_mem_page(gm_image(engine), addr, 1);
  page->data[addr & (GM_PAGE - 1)] = value;
  page->tag[addr & (GM_PAGE - 1)] = tag;
  gm_mem_put(&tb_memory[engine], addr, value);
}

void tb_setup(int engine, uint64_t addr, const uint8_t *bytes, int count) {
  int i;
  for (i = 0; i < count; i++) tb_setup_byte(engine, addr + (uint64_t)i, bytes[i], 0);
}

static void tb_allow(int engine, uint64_t addr, uint64_t len, uint8_t kind) {
  uint64_t i;
  for (i = 0; i < len; i++) {
    gm_mem_page(&tb_memory[engine], addr + i, 1)->tag[(addr + i) & (GM_PAGE - 1)] |= kind;
  }
}

static uint64_t tb_alloc_ring(int engine, uint64_t size) {
  uint64_t addr = tb_next_ring[engine];
  tb_next_ring[engine] += (size + 4095) & ~4095ull;
  return addr;
}

void tb_engine_reset(int engine) {
  gm_reset_engine(engine);
  tb_read_reset(engine);
  memset(tb_msi_count[engine], 0, sizeof(tb_msi_count[engine]));
}

/* SLVERR ranges of the memory model */
void tb_mem_error_range(int engine, long long addr, long long len) {
  int i;
  for (i = 0; i < TB_ERROR_RANGES; i++) {
    if (tb_error_len[engine][i] == 0) {
      tb_error_base[engine][i] = (uint64_t)addr;
      tb_error_len[engine][i] = (uint64_t)len;
      return;
    }
  }
}

int tb_mem_error(int engine, long long addr) {
  int i;
  for (i = 0; i < TB_ERROR_RANGES; i++) {
    if ((uint64_t)addr - tb_error_base[engine][i] < tb_error_len[engine][i]) return 1;
  }
  return 0;
}

/* One read burst that starts in the range answers SLVERR, then the range is gone */
void tb_mem_error_once(int engine, long long addr, long long len) {
  tb_error_once_base[engine] = (uint64_t)addr;
  tb_error_once_len[engine] = (uint64_t)len;
}

int tb_mem_read_error(int engine, long long addr) {
  if ((uint64_t)addr - tb_error_once_base[engine] < tb_error_once_len[engine]) {
    tb_error_once_len[engine] = 0;
    return 1;
  }
  return tb_mem_error(engine, addr);
}

/* AXI beat access */
void tb_mem_read(int engine, long long addr, svBitVecVal *data) {
  uint8_t bytes[64];
  uint32_t offset = (uint32_t)((uint64_t)addr & (GM_PAGE - 1));
  int i;

  /* Look the page up once when the beat stays inside it */
  if (offset + 64 <= GM_PAGE) {
    gm_page *page = gm_mem_page(&tb_memory[engine], (uint64_t)addr, 0);
    if (page) {
      memcpy(bytes, page->data + offset, 64);
    } else {
      memset(bytes, 0, 64);
    }
  } else {
    for (i = 0; i < 64; i++) bytes[i] = gm_mem_get(&tb_memory[engine], (uint64_t)addr + (uint64_t)i);
  }
  for (i = 0; i < 16; i++) data[i] = (svBitVecVal)gm_get_le(bytes + 4 * i, 4);
}

int tb_mem_write(int engine, long long addr, const svBitVecVal *data, const svBitVecVal *strobe) {
  uint8_t bytes[64];
  int first = -1;
  int count = 0;
  int i;
  char text[512];
  for (i = 0; i < 64; i++) {
    bytes[i] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
    if ((strobe[i / 32] >> (i % 32)) & 1u) {
      if (first < 0) first = i;
      count++;
    }
  }
  if (count == 0) return 0;

  /* Completion entries */
  {
    int cqn = gm_cq_lookup(engine, (uint64_t)addr + (uint64_t)first);
    if (cqn >= 0) {
      if (count != 64) {
        snprintf(text, sizeof(text), "engine %d completion entry at 0x%llx with %d strobes", engine,
                 addr, count);
        tb_fail_text(text);
      } else if (!gm_cqe_check(engine, cqn, (uint64_t)addr, bytes, text, sizeof(text))) {
        char full[640];
        snprintf(full, sizeof(full), "engine %d %s", engine, text);
        tb_fail_text(full);
      } else {
        tb_pass_count();
      }
    }
  }

  /* MSI writes */
  {
    uint32_t value;
    int vector = gm_msi_lookup(engine, (uint64_t)addr + (uint64_t)first, &value);
    if (vector >= 0) {
      uint32_t seen = (uint32_t)gm_get_le(bytes + first, 4);
      if (count != 4 || (first & 3) != 0 || seen != value) {
        snprintf(text, sizeof(text), "engine %d MSI vector %d: %d strobes, data 0x%08x, expected 0x%08x",
                 engine, vector, count, seen, value);
        tb_fail_text(text);
      } else {
        tb_pass_count();
      }
      tb_msi_count[engine][vector]++;
    }
  }

  /* Every other byte must belong to a message target */
  {
    gm_page *page = NULL;
    gm_page *image = NULL;
    uint64_t page_base = 1;
    for (i = 0; i < 64; i++) {
      uint64_t byte_addr = (uint64_t)addr + (uint64_t)i;
      uint32_t offset = (uint32_t)(byte_addr & (GM_PAGE - 1));
      if (!((strobe[i / 32] >> (i % 32)) & 1u)) continue;

      /* Look both pages up again only when the beat crosses into another page */
      if ((byte_addr & ~(uint64_t)(GM_PAGE - 1)) != page_base) {
        page_base = byte_addr & ~(uint64_t)(GM_PAGE - 1);
        page = gm_mem_page(&tb_memory[engine], byte_addr, 1);
        image = gm_mem_page(gm_image(engine), byte_addr, 0);
      }
      page->data[offset] = bytes[i];
      if (page->tag[offset] & (TB_ALLOW_CTX | TB_ALLOW_CQ | TB_ALLOW_MSI)) continue;

      /* Write-backs carry RSP, REQ and REC of any line, never CFG */
      if (byte_addr - TB_QPC_BASE < (uint64_t)GM_QPS * GM_LINE_BYTES &&
          (byte_addr - TB_QPC_BASE) % GM_LINE_BYTES >= GM_LINE_WRITTEN_FIRST &&
          (byte_addr - TB_QPC_BASE) % GM_LINE_BYTES < GM_LINE_WRITTEN_END) {
        continue;
      }
      if (image && (image->tag[offset] & (GM_TAG_TARGET | GM_TAG_ANY | GM_TAG_OPTIONAL))) {
        if (page->count[offset] < 255) page->count[offset]++;
        continue;
      }
      snprintf(text, sizeof(text), "engine %d wrote 0x%llx, which no message, context or queue owns",
               engine, (unsigned long long)byte_addr);
      tb_fail_text(text);
      break;
    }
  }
  return 0;
}

int tb_msi_seen(int engine, int vector) { return tb_msi_count[engine][vector]; }

/* End-of-test memory comparison against the model image */
int tb_mem_compare(int engine) {
  gm_mem *image = gm_image(engine);
  int mismatches = 0;
  long long compared = 0;
  uint32_t bucket;
  for (bucket = 0; bucket < GM_BUCKETS; bucket++) {
    gm_page *page;
    for (page = image->bucket[bucket]; page; page = page->next) {
      gm_page *actual = gm_mem_page(&tb_memory[engine], page->base, 1);
      uint32_t i;
      for (i = 0; i < GM_PAGE; i++) {
        uint8_t tag = page->tag[i];
        const char *what = NULL;
        if (!(tag & GM_TAG_TRACK) || (tag & GM_TAG_ANY)) continue;
        compared++;
        if (actual->data[i] != page->data[i] &&
            !gm_read_alternative(engine, page->base + i, actual->data[i])) {
          what = "data differs";
        } else if ((tag & GM_TAG_TARGET) && actual->count[i] == 0) {
          what = "never written";
        } else if ((tag & (GM_TAG_TARGET | GM_TAG_OPTIONAL)) &&
                   actual->count[i] > 1 + actual->allow[i] + page->allow[i]) {
          what = "written more often than the bad copies delivered allow";
        }
        if (what) {
          if (mismatches < TB_REPORT_LIMIT) {
            printf("ERROR: engine %d memory 0x%llx: %s (seen 0x%02x, expected 0x%02x, writes %u, "
                   "bad copies %u)\n",
                   engine, (unsigned long long)(page->base + i), what, actual->data[i],
                   page->data[i], actual->count[i], actual->allow[i]);
          }
          mismatches++;
        }
      }
    }
  }
  printf("tb: engine %d memory: %lld bytes compared, %d mismatches\n", engine, compared, mismatches);
  if (mismatches) {
    tb_failed++;
  } else {
    tb_passed++;
  }
  return mismatches;
}

/* Region with its page table and random contents. Returns the key */
int tb_region(int engine, int index, int pd, int rights, long long va, long long length,
              int page_2m, svBitVecVal *words) {
  uint64_t page_size = page_2m ? (1ull << 21) : 4096ull;
  uint64_t first = (uint64_t)va & ~(page_size - 1);
  uint64_t pages = ((uint64_t)va + (uint64_t)length - first + page_size - 1) / page_size;
  uint64_t pt = tb_next_pt[engine];
  uint32_t tag = (uint32_t)(index * 7 + 3 + engine) & 0x3FFFFFu;
  uint64_t phys_base;
  uint64_t page;
  uint32_t table[8];
  int i;

  /* Map pages in reverse order so a missing translation shows */
  tb_next_pt[engine] += (pages * 8 + 4095) & ~4095ull;
  tb_next_data[engine] = (tb_next_data[engine] + page_size - 1) & ~(page_size - 1);
  phys_base = tb_next_data[engine];
  tb_next_data[engine] += pages * page_size;
  for (page = 0; page < pages; page++) {
    uint8_t entry[8];
    uint64_t phys = phys_base + (pages - 1 - page) * page_size;
    gm_put_le(entry, phys | 1u, 8);
    tb_setup(engine, pt + 8 * page, entry, 8);
  }
  table[0] = 1u | ((uint32_t)rights & 0x1Eu) | (page_2m ? 0x20u : 0u) | ((uint32_t)pd << 16);
  table[1] = tag << 10;
  table[2] = (uint32_t)va;
  table[3] = (uint32_t)((uint64_t)va >> 32);
  table[4] = (uint32_t)length;
  table[5] = (uint32_t)((uint64_t)length >> 32);
  table[6] = (uint32_t)pt;
  table[7] = (uint32_t)(pt >> 32);
  gm_region_set(engine, index, table);

  /* Fill the region with random bytes the model tracks */
  for (i = 0; i < (int)length; i++) {
    uint64_t pa;
    if (gm_translate(engine, (tag << 10) | (uint32_t)index, (uint64_t)va + (uint64_t)i, &pa)) {
      tb_setup_byte(engine, pa, (uint8_t)tb_random(), GM_TAG_TRACK);
    }
  }
  for (i = 0; i < 8; i++) words[i] = table[i];
  return (int)((tag << 10) | (uint32_t)index);
}

/* Clear the valid bit of the page-table entry that maps va, in host memory and the model */
void tb_page_invalid(int engine, int key, long long va) {
  uint64_t addr = gm_pte_addr(engine, (uint32_t)key, (uint64_t)va);
  uint8_t entry[8];
  int i;
  for (i = 0; i < 8; i++) entry[i] = gm_mem_get(gm_image(engine), addr + (uint64_t)i);
  entry[0] &= 0xFEu;
  tb_setup(engine, addr, entry, 8);
}

/* Completion queue with a zeroed ring */
void tb_cq(int engine, int cqn, int log_size, int vector, svBitVecVal *words) {
  uint64_t size = 64ull << log_size;
  uint64_t base = tb_alloc_ring(engine, size);
  uint32_t table[3];
  uint64_t i;
  for (i = 0; i < size; i++) tb_setup_byte(engine, base + i, 0, 0);
  tb_allow(engine, base, size, TB_ALLOW_CQ);
  table[0] = 1u | ((uint32_t)log_size << 8) | ((uint32_t)vector << 16);
  table[1] = (uint32_t)base;
  table[2] = (uint32_t)(base >> 32);
  gm_cq_set(engine, cqn, table);
  words[0] = table[0];
  words[1] = table[1];
  words[2] = table[2];
}

/* MSI vector aimed at its own line */
void tb_msi(int engine, int vector, svBitVecVal *words) {
  uint64_t addr = tb_alloc_ring(engine, 64) + 4u * (uint64_t)(vector & 7);
  uint32_t table[4];
  tb_allow(engine, addr, 4, TB_ALLOW_MSI);
  table[0] = (uint32_t)addr;
  table[1] = (uint32_t)(addr >> 32);
  table[2] = 0x5A000000u | ((uint32_t)engine << 16) | (uint32_t)vector;
  table[3] = 0;
  gm_msi_set(engine, vector, table);
  words[0] = table[0];
  words[1] = table[1];
  words[2] = table[2];
  words[3] = table[3];
}

/* Context line of one QP, connected to QP remote_qpn of the other engine */
void tb_qp(int engine, int qpn, int remote_qpn, int flags, int mtu_code, int retry_limit,
           int timeout_ticks, int pd, int sq_cqn, int rq_cqn, int sq_log, int rq_log,
           int send_psn, int recv_psn, int state) {
  uint8_t line[GM_LINE_BYTES];
  tb_address *peer = &tb_addresses[gm_peer(engine)];
  uint64_t addr = TB_QPC_BASE + (uint64_t)qpn * GM_LINE_BYTES;
  uint64_t sq_base = tb_alloc_ring(engine, 64ull << sq_log);
  uint64_t rq_base = tb_alloc_ring(engine, 64ull << rq_log);
  int i;
  memset(line, 0, sizeof(line));
  line[0] = (uint8_t)state;
  line[1] = (uint8_t)flags;
  line[2] = (uint8_t)mtu_code;
  line[3] = (uint8_t)retry_limit;
  gm_put_le(line + 4, (uint64_t)timeout_ticks, 2);
  gm_put_le(line + 6, 0x6005u + (uint64_t)qpn, 2);
  gm_put_le(line + 8, (uint64_t)remote_qpn, 4);
  gm_put_le(line + 12, 0xC000u + ((uint64_t)qpn & 0x3FFFu), 2);
  gm_put_le(line + 14, (uint64_t)pd, 2);
  line[16] = (uint8_t)sq_cqn;
  line[17] = (uint8_t)rq_cqn;
  line[18] = (uint8_t)sq_log;
  line[19] = (uint8_t)rq_log;
  line[20] = 0x1A;
  line[21] = 64;
  line[22] = TB_RNR_RETRY_LIMIT;
  gm_put_le(line + 24, peer->mac, 6);
  gm_put_le(line + 30, TB_RNR_DELAY, 2);
  if (flags & 1) {
    for (i = 0; i < 16; i++) line[32 + i] = peer->ipv6[15 - i];
  } else {
    gm_put_le(line + 32, peer->ipv4, 4);
  }
  gm_put_le(line + 48, sq_base, 8);
  gm_put_le(line + 56, rq_base, 8);
  gm_put_le(line + 64, (uint64_t)recv_psn, 3);
  gm_put_le(line + 128, (uint64_t)send_psn, 3);
  gm_put_le(line + 132, (uint64_t)send_psn, 3);
  gm_put_le(line + 136, (uint64_t)send_psn, 3);
  gm_put_le(line + 140, (uint64_t)send_psn, 3);
  tb_setup(engine, addr, line, GM_LINE_BYTES);
  tb_allow(engine, addr + GM_LINE_WRITTEN_FIRST, GM_LINE_WRITTEN_END - GM_LINE_WRITTEN_FIRST,
           TB_ALLOW_CTX);
  gm_qp_load(engine, (uint32_t)qpn);
  tb_inv_qp(engine, (uint32_t)qpn, (uint32_t)send_psn, (uint32_t)recv_psn);
}

/* Rewrite only the state byte of a line, as software does before MODIFY or after a reset */
void tb_qp_state(int engine, int qpn, int state) {
  uint8_t value = (uint8_t)state;
  tb_setup(engine, TB_QPC_BASE + (uint64_t)qpn * GM_LINE_BYTES, &value, 1);
}

/* Read a context line field from host memory, as written back */
long long tb_qp_field(int engine, int qpn, int offset, int count) {
  uint8_t bytes[8];
  int i;
  for (i = 0; i < count; i++) {
    bytes[i] = gm_mem_get(&tb_memory[engine], TB_QPC_BASE + (uint64_t)qpn * GM_LINE_BYTES + (uint64_t)offset +
                                                  (uint64_t)i);
  }
  return (long long)gm_get_le(bytes, count);
}

/* Address of a send WQE's ring slot, from the QP's CFG */
static uint64_t tb_wqe_slot(int engine, int qpn, int index) {
  uint8_t line[64];
  int i;
  for (i = 0; i < 64; i++) line[i] = gm_mem_get(gm_image(engine), TB_QPC_BASE + (uint64_t)qpn * GM_LINE_BYTES + (uint64_t)i);
  return gm_get_le(line + 48, 8) + 64ull * ((uint64_t)index & ((1ull << line[18]) - 1));
}

/* Send WQE in its ring slot; the record comes back for an inline doorbell */
int tb_wqe(int engine, int qpn, int index, int opcode, int flags, int len, long long laddr,
           long long raddr, int rkey, int lkey, int imm, svBitVecVal *record) {
  uint8_t wqe[64];
  int i;
  memset(wqe, 0, sizeof(wqe));
  wqe[0] = (uint8_t)opcode;
  wqe[1] = (uint8_t)flags;
  gm_put_le(wqe + 2, (uint64_t)index, 2);
  gm_put_le(wqe + 4, (uint64_t)(uint32_t)len, 4);
  gm_put_le(wqe + 16, (uint64_t)raddr, 8);
  gm_put_le(wqe + 24, (uint64_t)(uint32_t)rkey, 4);
  if (flags & 1) {
    for (i = 0; i < 32; i++) wqe[32 + i] = i < len ? (uint8_t)tb_random() : 0;
  } else {
    gm_put_le(wqe + 8, (uint64_t)laddr, 8);
    gm_put_le(wqe + 28, (uint64_t)(uint32_t)lkey, 4);
    gm_put_le(wqe + 32, (uint64_t)(uint32_t)imm, 4);
  }
  tb_setup(engine, tb_wqe_slot(engine, qpn, index), wqe, 64);
  for (i = 0; i < 16; i++) record[i] = (svBitVecVal)gm_get_le(wqe + 4 * i, 4);
  return index;
}

/* Operands of an atomic WQE already in its slot, bytes 48 to 63 */
void tb_wqe_operands(int engine, int qpn, int index, long long compare, long long swap_add) {
  uint8_t operands[16];
  gm_put_le(operands, (uint64_t)compare, 8);
  gm_put_le(operands + 8, (uint64_t)swap_add, 8);
  tb_setup(engine, tb_wqe_slot(engine, qpn, index) + 48, operands, 16);
}

int tb_ring_sq(int engine, int qpn, int producer) {
  return gm_post_send(engine, (uint32_t)qpn, (uint16_t)producer);
}

int tb_ring_rq(int engine, int qpn, int producer) {
  return gm_post_recv(engine, (uint32_t)qpn, (uint16_t)producer);
}

int tb_cq_written(int engine, int cqn) { return (int)gm_cq_written(engine, cqn); }

int tb_outstanding(int engine) { return gm_cqe_outstanding(engine); }

void tb_outstanding_report(int engine) { gm_cqe_report(engine); }

int tb_model_next_psn(int engine, int qpn) { return (int)gm_qp_next_psn(engine, (uint32_t)qpn); }

int tb_model_epsn(int engine, int qpn) { return (int)gm_qp_epsn(engine, (uint32_t)qpn); }

int tb_model_error(int engine, int qpn) { return gm_qp_error(engine, (uint32_t)qpn); }

/* Completion entries the model still expects of one QP, as requester (0) or responder (1) */
int tb_qp_outstanding(int engine, int qpn, int recv) {
  int count = 0;
  gm_cqe *entry;
  for (entry = gm_qp_pending(engine, (uint32_t)qpn, recv); entry; entry = entry->next) count++;
  return count;
}

void tb_lenient(int engine, int qpn) { gm_set_lenient(engine, (uint32_t)qpn); }

/* Let every receive completion a QP still owes also be FLUSHED, for a QP cut by an error */
void tb_recv_cut(int engine, int qpn) {
  gm_cqe *entry;
  for (entry = gm_qp_pending(engine, (uint32_t)qpn, 1); entry; entry = entry->next) {
    entry->status_mask |= (uint8_t)(1u << GM_ST_FLUSHED);
  }
}

#ifdef __cplusplus
}
#endif
