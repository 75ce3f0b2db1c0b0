// RV32IMC reference instruction-set model of the Doric-DCLS core
#include "dor_iss.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define JOURNAL_DEPTH 4096
#define DEV_QUEUE_DEPTH 64
#define AHB_PAGE_BITS 12
#define AHB_PAGES (0x40000000u >> AHB_PAGE_BITS)

#define MISA_VALUE 0x40101104u   // RV32, I, M, C, U

// CSR addresses
enum {
  CSR_MSTATUS = 0x300,
  CSR_MISA = 0x301,
  CSR_MIE = 0x304,
  CSR_MTVEC = 0x305,
  CSR_MCOUNTEREN = 0x306,
  CSR_MSCRATCH = 0x340,
  CSR_MEPC = 0x341,
  CSR_MCAUSE = 0x342,
  CSR_MTVAL = 0x343,
  CSR_PMPCFG0 = 0x3A0,
  CSR_PMPCFG1 = 0x3A1,
  CSR_PMPADDR0 = 0x3B0,
  CSR_PMPADDR7 = 0x3B7,
  CSR_MCYCLE = 0xB00,
  CSR_MINSTRET = 0xB02,
  CSR_MCYCLEH = 0xB80,
  CSR_MINSTRETH = 0xB82,
  CSR_CYCLE = 0xC00,
  CSR_TIME = 0xC01,
  CSR_INSTRET = 0xC02,
  CSR_CYCLEH = 0xC80,
  CSR_TIMEH = 0xC81,
  CSR_INSTRETH = 0xC82,
  CSR_MVENDORID = 0xF11,
  CSR_MHARTID = 0xF14
};

#define MSTATUS_MIE_BIT 3
#define MSTATUS_MPIE_BIT 7
#define MSTATUS_MPP_SHIFT 11
#define MSTATUS_MPRV_BIT 17
#define MIE_MEIE_BIT 11
#define PMP_R 0x01u
#define PMP_W 0x02u
#define PMP_X 0x04u
#define PMP_A_SHIFT 3
#define PMP_L 0x80u
#define PMP_CFG_MASK 0x9Fu

enum { PMP_OFF = 0, PMP_TOR = 1, PMP_NA4 = 2, PMP_NAPOT = 3 };
enum { ACC_LOAD, ACC_STORE, ACC_FETCH };
enum { REG_NONE, REG_ITCM, REG_DTCM, REG_DEV, REG_AHB_MEM, REG_AHB_DEV };

typedef struct {
  uint32_t tag;
  dor_arch_t arch;
  int mem_valid;
  uint32_t mem_addr;   // word address
  uint32_t mem_old;
} journal_entry_t;

struct dor_iss {
  dor_map_t map;
  dor_arch_t arch;
  uint8_t *itcm;
  uint8_t *dtcm;
  uint8_t **ahb_pages;

  dor_dev_read_fn dev_fn;
  void *dev_ctx;
  uint32_t dev_queue[DEV_QUEUE_DEPTH];
  unsigned dev_head;
  unsigned dev_count;
  int irq_pending;
  unsigned irq_id;
  int load_fault;
  int load_fault_armed;  // the design reported a bus error on this step's load

  journal_entry_t *journal;
  unsigned journal_head;
  unsigned journal_count;
};

// Trap raised during a step
typedef struct {
  int raised;
  uint32_t cause;
  uint32_t tval;
} trap_t;

static uint32_t sext(uint32_t value, unsigned bits) {
  uint32_t sign = 1u << (bits - 1);
  value &= (bits == 32) ? 0xFFFFFFFFu : ((1u << bits) - 1);
  return (value ^ sign) - sign;
}

static uint32_t bits(uint32_t value, unsigned hi, unsigned lo) {
  return (value >> lo) & ((hi - lo == 31) ? 0xFFFFFFFFu : ((1u << (hi - lo + 1)) - 1));
}

static void raise(trap_t *trap, uint32_t cause, uint32_t tval) {
  if (!trap->raised) {
    trap->raised = 1;
    trap->cause = cause;
    trap->tval = tval;
  }
}

// Map and memory

void dor_iss_default_map(dor_map_t *map, int small_build) {
  map->itcm_base = DOR_ITCM_BASE;
  map->itcm_size = small_build ? 0x8000u : 0x10000u;
  map->dtcm_base = DOR_DTCM_BASE;
  map->dtcm_size = small_build ? 0x8000u : 0x10000u;
  map->devices = 1;
  map->stop_addr = DOR_MAILBOX_ADDR;
}

static int region_of(const dor_iss_t *iss, uint32_t addr) {
  const dor_map_t *map = &iss->map;
  if (addr - map->itcm_base < map->itcm_size) return REG_ITCM;
  if (addr - map->dtcm_base < map->dtcm_size) return REG_DTCM;
  if ((addr & ~3u) == map->stop_addr) return REG_AHB_DEV;
  if (!map->devices) return REG_NONE;
  if (addr - DOR_DEV_BASE < DOR_DEV_SIZE) return REG_DEV;
  if (addr >= DOR_AHB_MEM_BASE && addr < DOR_AHB_DEV_BASE) return REG_AHB_MEM;
  if (addr >= DOR_AHB_DEV_BASE) return REG_AHB_DEV;
  return REG_NONE;
}

static uint8_t *mem_byte(dor_iss_t *iss, uint32_t addr, int allocate) {
  switch (region_of(iss, addr)) {
    case REG_ITCM:
      return &iss->itcm[addr - iss->map.itcm_base];
    case REG_DTCM:
      return &iss->dtcm[addr - iss->map.dtcm_base];
    case REG_AHB_MEM: {
      uint32_t page = (addr - DOR_AHB_MEM_BASE) >> AHB_PAGE_BITS;
      if (!iss->ahb_pages[page]) {
        if (!allocate) return NULL;
        iss->ahb_pages[page] = calloc(1u << AHB_PAGE_BITS, 1);
      }
      return &iss->ahb_pages[page][addr & ((1u << AHB_PAGE_BITS) - 1)];
    }
    default:
      return NULL;
  }
}

static uint32_t word_get(dor_iss_t *iss, uint32_t addr) {
  uint32_t word = 0;
  for (unsigned i = 0; i < 4; i++) {
    uint8_t *byte = mem_byte(iss, (addr & ~3u) + i, 0);
    word |= (uint32_t)(byte ? *byte : 0) << (8 * i);
  }
  return word;
}

static void word_put(dor_iss_t *iss, uint32_t addr, uint32_t word, unsigned strb) {
  for (unsigned i = 0; i < 4; i++) {
    if (strb & (1u << i)) {
      uint8_t *byte = mem_byte(iss, (addr & ~3u) + i, 1);
      if (byte) *byte = (uint8_t)(word >> (8 * i));
    }
  }
}

int dor_iss_mem_write(dor_iss_t *iss, uint32_t addr, uint32_t word) {
  int region = region_of(iss, addr);
  if (region != REG_ITCM && region != REG_DTCM && region != REG_AHB_MEM) return -1;
  word_put(iss, addr, word, 0xF);
  return 0;
}

int dor_iss_mem_read(dor_iss_t *iss, uint32_t addr, uint32_t *word) {
  int region = region_of(iss, addr);
  if (region != REG_ITCM && region != REG_DTCM && region != REG_AHB_MEM) return -1;
  *word = word_get(iss, addr);
  return 0;
}

// One 32-bit word per line, as written by the software build; @addr lines move the word index
int dor_iss_load_hex(dor_iss_t *iss, const char *path, uint32_t base) {
  FILE *file = fopen(path, "r");
  char line[128];
  uint32_t addr = base;
  if (!file) return -1;
  while (fgets(line, sizeof line, file)) {
    char *text = line;
    while (*text == ' ' || *text == '\t') text++;
    if (*text == '\n' || *text == '\0' || *text == '/') continue;
    if (*text == '@') {
      addr = base + 4u * (uint32_t)strtoul(text + 1, NULL, 16);
      continue;
    }
    if (dor_iss_mem_write(iss, addr, (uint32_t)strtoul(text, NULL, 16)) != 0) {
      fclose(file);
      return -1;
    }
    addr += 4;
  }
  fclose(file);
  return 0;
}

// Life cycle

dor_iss_t *dor_iss_new(const dor_map_t *map) {
  dor_iss_t *iss = calloc(1, sizeof *iss);
  iss->map = *map;
  iss->itcm = calloc(map->itcm_size, 1);
  iss->dtcm = calloc(map->dtcm_size, 1);
  iss->ahb_pages = calloc(AHB_PAGES, sizeof(uint8_t *));
  iss->journal = calloc(JOURNAL_DEPTH, sizeof(journal_entry_t));
  dor_iss_reset(iss);
  return iss;
}

void dor_iss_free(dor_iss_t *iss) {
  if (!iss) return;
  for (unsigned i = 0; i < AHB_PAGES; i++) free(iss->ahb_pages[i]);
  free(iss->ahb_pages);
  free(iss->itcm);
  free(iss->dtcm);
  free(iss->journal);
  free(iss);
}

// Core reset: architectural state only, memories keep their contents
void dor_iss_reset(dor_iss_t *iss) {
  memset(&iss->arch, 0, sizeof iss->arch);
  iss->arch.pc = iss->map.itcm_base;
  iss->arch.priv = DOR_PRIV_M;
  iss->arch.mstatus_mpp = DOR_PRIV_U;
  iss->dev_head = 0;
  iss->dev_count = 0;
  iss->irq_pending = 0;
  iss->load_fault = 0;
  iss->journal_head = 0;
  iss->journal_count = 0;
}

void dor_iss_set_dev_handler(dor_iss_t *iss, dor_dev_read_fn fn, void *ctx) {
  iss->dev_fn = fn;
  iss->dev_ctx = ctx;
}

void dor_iss_push_dev(dor_iss_t *iss, uint32_t value) {
  if (iss->dev_count < DEV_QUEUE_DEPTH) {
    iss->dev_queue[(iss->dev_head + iss->dev_count) % DEV_QUEUE_DEPTH] = value;
    iss->dev_count++;
  }
}

void dor_iss_set_irq(dor_iss_t *iss, unsigned id) {
  iss->irq_pending = 1;
  iss->irq_id = id;
}

void dor_iss_set_load_fault(dor_iss_t *iss) {
  iss->load_fault = 1;
}

const dor_arch_t *dor_iss_arch(const dor_iss_t *iss) {
  return &iss->arch;
}

// PMP

static int pmp_allows(const dor_arch_t *arch, uint32_t addr, unsigned len, int access,
                      unsigned priv) {
  uint64_t first = addr;
  uint64_t last = (uint64_t)addr + len;
  for (int i = 0; i < DOR_NUM_PMP; i++) {
    unsigned cfg = arch->pmpcfg[i];
    unsigned mode = (cfg >> PMP_A_SHIFT) & 3u;
    uint64_t lo;
    uint64_t hi;
    if (mode == PMP_OFF) continue;
    if (mode == PMP_TOR) {
      lo = (i == 0) ? 0 : (uint64_t)arch->pmpaddr[i - 1] << 2;
      hi = (uint64_t)arch->pmpaddr[i] << 2;
    } else if (mode == PMP_NA4) {
      lo = (uint64_t)arch->pmpaddr[i] << 2;
      hi = lo + 4;
    } else {
      uint64_t raw = arch->pmpaddr[i];
      unsigned ones = 0;
      while (ones < 32 && ((raw >> ones) & 1u)) ones++;
      lo = (raw & ~((1ull << ones) - 1)) << 2;
      hi = lo + (1ull << (ones + 3));
    }
    if (last <= lo || first >= hi) continue;
    if (first < lo || last > hi) return 0;
    if (priv == DOR_PRIV_M && !(cfg & PMP_L)) return 1;
    if (access == ACC_LOAD) return (cfg & PMP_R) != 0;
    if (access == ACC_STORE) return (cfg & PMP_W) != 0;
    return (cfg & PMP_X) != 0;
  }
  return priv == DOR_PRIV_M;
}

static int pmp_locked_addr(const dor_arch_t *arch, int index) {
  if (arch->pmpcfg[index] & PMP_L) return 1;
  if (index + 1 < DOR_NUM_PMP && (arch->pmpcfg[index + 1] & PMP_L) &&
      ((arch->pmpcfg[index + 1] >> PMP_A_SHIFT) & 3u) == PMP_TOR) {
    return 1;
  }
  return 0;
}

// Fetch

static int fetch_parcel(dor_iss_t *iss, uint32_t addr, uint32_t *parcel) {
  if (region_of(iss, addr) != REG_ITCM) return 0;
  if (!pmp_allows(&iss->arch, addr, 2, ACC_FETCH, iss->arch.priv)) return 0;
  *parcel = (word_get(iss, addr) >> (8 * (addr & 2u))) & 0xFFFFu;
  return 1;
}

// Compressed expansion into the equivalent 32-bit encoding; 0 is illegal

static uint32_t enc_r(unsigned f7, unsigned rs2, unsigned rs1, unsigned f3, unsigned rd,
                      unsigned op) {
  return (f7 << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | op;
}

static uint32_t enc_i(uint32_t imm, unsigned rs1, unsigned f3, unsigned rd, unsigned op) {
  return ((imm & 0xFFFu) << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | op;
}

static uint32_t enc_s(uint32_t imm, unsigned rs2, unsigned rs1, unsigned f3, unsigned op) {
  return (bits(imm, 11, 5) << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) |
         (bits(imm, 4, 0) << 7) | op;
}

static uint32_t enc_b(uint32_t imm, unsigned rs2, unsigned rs1, unsigned f3) {
  return (bits(imm, 12, 12) << 31) | (bits(imm, 10, 5) << 25) | (rs2 << 20) | (rs1 << 15) |
         (f3 << 12) | (bits(imm, 4, 1) << 8) | (bits(imm, 11, 11) << 7) | 0x63u;
}

static uint32_t enc_j(uint32_t imm, unsigned rd) {
  return (bits(imm, 20, 20) << 31) | (bits(imm, 10, 1) << 21) | (bits(imm, 11, 11) << 20) |
         (bits(imm, 19, 12) << 12) | (rd << 7) | 0x6Fu;
}

static uint32_t expand_rvc(uint32_t c) {
  unsigned quadrant = c & 3u;
  unsigned funct3 = bits(c, 15, 13);
  unsigned rd = bits(c, 11, 7);
  unsigned rs2 = bits(c, 6, 2);
  unsigned rdp = 8 + bits(c, 4, 2);
  unsigned rs1p = 8 + bits(c, 9, 7);
  uint32_t imm6 = sext((bits(c, 12, 12) << 5) | bits(c, 6, 2), 6);
  uint32_t imm;

  if (quadrant == 0) {
    switch (funct3) {
      case 0:
        imm = (bits(c, 10, 7) << 6) | (bits(c, 12, 11) << 4) | (bits(c, 5, 5) << 3) |
              (bits(c, 6, 6) << 2);
        if (imm == 0) return 0;
        return enc_i(imm, 2, 0, rdp, 0x13);
      case 2:
        imm = (bits(c, 5, 5) << 6) | (bits(c, 12, 10) << 3) | (bits(c, 6, 6) << 2);
        return enc_i(imm, rs1p, 2, rdp, 0x03);
      case 6:
        imm = (bits(c, 5, 5) << 6) | (bits(c, 12, 10) << 3) | (bits(c, 6, 6) << 2);
        return enc_s(imm, rdp, rs1p, 2, 0x23);
      default:
        return 0;
    }
  }

  if (quadrant == 1) {
    switch (funct3) {
      case 0:
        return enc_i(imm6, rd, 0, rd, 0x13);
      case 1:
      case 5:
        imm = (bits(c, 12, 12) << 11) | (bits(c, 8, 8) << 10) | (bits(c, 10, 9) << 8) |
              (bits(c, 6, 6) << 7) | (bits(c, 7, 7) << 6) | (bits(c, 2, 2) << 5) |
              (bits(c, 11, 11) << 4) | (bits(c, 5, 3) << 1);
        return enc_j(sext(imm, 12), funct3 == 1 ? 1 : 0);
      case 2:
        return enc_i(imm6, 0, 0, rd, 0x13);
      case 3:
        if (rd == 2) {
          imm = (bits(c, 12, 12) << 9) | (bits(c, 4, 3) << 7) | (bits(c, 5, 5) << 6) |
                (bits(c, 2, 2) << 5) | (bits(c, 6, 6) << 4);
          if (imm == 0) return 0;
          return enc_i(sext(imm, 10), 2, 0, 2, 0x13);
        }
        if (imm6 == 0) return 0;
        return ((imm6 & 0xFFFFFu) << 12) | (rd << 7) | 0x37u;
      case 4: {
        unsigned op = bits(c, 11, 10);
        if (op == 0 || op == 1) {
          if (bits(c, 12, 12)) return 0;
          return enc_r(op == 1 ? 0x20 : 0x00, rs2, rs1p, 5, rs1p, 0x13);
        }
        if (op == 2) return enc_i(imm6, rs1p, 7, rs1p, 0x13);
        if (bits(c, 12, 12)) return 0;
        switch (bits(c, 6, 5)) {
          case 0:
            return enc_r(0x20, rdp, rs1p, 0, rs1p, 0x33);
          case 1:
            return enc_r(0x00, rdp, rs1p, 4, rs1p, 0x33);
          case 2:
            return enc_r(0x00, rdp, rs1p, 6, rs1p, 0x33);
          default:
            return enc_r(0x00, rdp, rs1p, 7, rs1p, 0x33);
        }
      }
      default:
        imm = (bits(c, 12, 12) << 8) | (bits(c, 6, 5) << 6) | (bits(c, 2, 2) << 5) |
              (bits(c, 11, 10) << 3) | (bits(c, 4, 3) << 1);
        return enc_b(sext(imm, 9), 0, rs1p, funct3 == 6 ? 0 : 1);
    }
  }

  switch (funct3) {
    case 0:
      if (bits(c, 12, 12)) return 0;
      return enc_r(0x00, rs2, rd, 1, rd, 0x13);
    case 2:
      if (rd == 0) return 0;
      imm = (bits(c, 3, 2) << 6) | (bits(c, 12, 12) << 5) | (bits(c, 6, 4) << 2);
      return enc_i(imm, 2, 2, rd, 0x03);
    case 4:
      if (!bits(c, 12, 12)) {
        if (rs2 == 0) {
          if (rd == 0) return 0;
          return enc_i(0, rd, 0, 0, 0x67);
        }
        return enc_r(0, rs2, 0, 0, rd, 0x33);
      }
      if (rs2 == 0) {
        if (rd == 0) return 0x00100073u;
        return enc_i(0, rd, 0, 1, 0x67);
      }
      return enc_r(0, rs2, rd, 0, rd, 0x33);
    case 6:
      imm = (bits(c, 8, 7) << 6) | (bits(c, 12, 9) << 2);
      return enc_s(imm, rs2, 2, 2, 0x23);
    default:
      return 0;
  }
}

// Devices

static uint32_t dev_value(dor_iss_t *iss, uint32_t addr, unsigned size, int sign,
                          dor_commit_t *rec) {
  if (iss->dev_count > 0) {
    uint32_t value = iss->dev_queue[iss->dev_head];
    iss->dev_head = (iss->dev_head + 1) % DEV_QUEUE_DEPTH;
    iss->dev_count--;
    return value;
  }
  if (iss->dev_fn) {
    uint32_t word = iss->dev_fn(iss->dev_ctx, addr & ~3u);
    uint32_t value = word >> (8 * (addr & 3u));
    if (size == 0) return sign ? sext(value, 8) : (value & 0xFFu);
    if (size == 1) return sign ? sext(value, 16) : (value & 0xFFFFu);
    return value;
  }
  rec->dev_missing = 1;
  return 0;
}

// Data access checks: misalignment first, then region, then PMP

static int data_check(dor_iss_t *iss, uint32_t addr, unsigned size, int access, trap_t *trap) {
  unsigned len = 1u << size;
  unsigned priv = iss->arch.priv;
  if (addr & (len - 1)) {
    raise(trap, access == ACC_LOAD ? DOR_EXC_LOAD_MISALIGN : DOR_EXC_STORE_MISALIGN, addr);
    return 0;
  }
  if (iss->arch.mstatus_mprv) priv = iss->arch.mstatus_mpp;
  if (region_of(iss, addr) == REG_NONE || !pmp_allows(&iss->arch, addr, len, access, priv)) {
    raise(trap, access == ACC_LOAD ? DOR_EXC_LOAD_FAULT : DOR_EXC_STORE_FAULT, addr);
    return 0;
  }
  return 1;
}

// CSRs

uint32_t dor_iss_csr_mstatus(const dor_iss_t *iss) {
  const dor_arch_t *a = &iss->arch;
  return (a->mstatus_mie << MSTATUS_MIE_BIT) | (a->mstatus_mpie << MSTATUS_MPIE_BIT) |
         (a->mstatus_mpp << MSTATUS_MPP_SHIFT) | (a->mstatus_mprv << MSTATUS_MPRV_BIT);
}

static int csr_exists(unsigned csr) {
  switch (csr) {
    case CSR_MSTATUS:
    case CSR_MISA:
    case CSR_MIE:
    case CSR_MTVEC:
    case CSR_MCOUNTEREN:
    case CSR_MSCRATCH:
    case CSR_MEPC:
    case CSR_MCAUSE:
    case CSR_MTVAL:
    case CSR_PMPCFG0:
    case CSR_PMPCFG1:
    case CSR_MCYCLE:
    case CSR_MINSTRET:
    case CSR_MCYCLEH:
    case CSR_MINSTRETH:
    case CSR_CYCLE:
    case CSR_TIME:
    case CSR_INSTRET:
    case CSR_CYCLEH:
    case CSR_TIMEH:
    case CSR_INSTRETH:
      return 1;
    default:
      return (csr >= CSR_PMPADDR0 && csr <= CSR_PMPADDR7) ||
             (csr >= CSR_MVENDORID && csr <= CSR_MHARTID);
  }
}

// Counter CSRs that are read as logged loads of the timer block
static int csr_timer_offset(unsigned csr) {
  switch (csr) {
    case CSR_MCYCLE:
    case CSR_CYCLE:
      return 0x0;
    case CSR_MCYCLEH:
    case CSR_CYCLEH:
      return 0x4;
    case CSR_TIME:
      return 0x8;
    case CSR_TIMEH:
      return 0xC;
    default:
      return -1;
  }
}

static int csr_user_allowed(const dor_arch_t *arch, unsigned csr) {
  unsigned low = csr & 0x1Fu;
  if ((csr & 0xF60u) != 0xC00u || low > 2) return 1;
  return (arch->mcounteren >> low) & 1u;
}

static uint32_t csr_read(dor_iss_t *iss, unsigned csr, dor_commit_t *rec) {
  dor_arch_t *a = &iss->arch;
  int offset = csr_timer_offset(csr);
  if (offset >= 0) {
    rec->dev_read = 1;
    rec->load_addr = DOR_TIMER_BASE + (uint32_t)offset;
    return dev_value(iss, rec->load_addr, 2, 0, rec);
  }
  switch (csr) {
    case CSR_MSTATUS:
      return dor_iss_csr_mstatus(iss);
    case CSR_MISA:
      return MISA_VALUE;
    case CSR_MIE:
      return a->mie_meie << MIE_MEIE_BIT;
    case CSR_MTVEC:
      return a->mtvec;
    case CSR_MCOUNTEREN:
      return a->mcounteren;
    case CSR_MSCRATCH:
      return a->mscratch;
    case CSR_MEPC:
      return a->mepc;
    case CSR_MCAUSE:
      return a->mcause;
    case CSR_MTVAL:
      return a->mtval;
    case CSR_PMPCFG0:
    case CSR_PMPCFG1: {
      unsigned first = 4 * (csr - CSR_PMPCFG0);
      return (uint32_t)a->pmpcfg[first] | ((uint32_t)a->pmpcfg[first + 1] << 8) |
             ((uint32_t)a->pmpcfg[first + 2] << 16) | ((uint32_t)a->pmpcfg[first + 3] << 24);
    }
    case CSR_MINSTRET:
    case CSR_INSTRET:
      return (uint32_t)a->minstret;
    case CSR_MINSTRETH:
    case CSR_INSTRETH:
      return (uint32_t)(a->minstret >> 32);
    default:
      if (csr >= CSR_PMPADDR0 && csr <= CSR_PMPADDR7) return a->pmpaddr[csr - CSR_PMPADDR0];
      return 0;
  }
}

static void csr_write(dor_iss_t *iss, unsigned csr, uint32_t value) {
  dor_arch_t *a = &iss->arch;
  switch (csr) {
    case CSR_MSTATUS:
      a->mstatus_mie = (value >> MSTATUS_MIE_BIT) & 1u;
      a->mstatus_mpie = (value >> MSTATUS_MPIE_BIT) & 1u;
      // MPP holds only M or U; any other value reads back as U
      a->mstatus_mpp = (((value >> MSTATUS_MPP_SHIFT) & 3u) == DOR_PRIV_M) ? DOR_PRIV_M
                                                                            : DOR_PRIV_U;
      a->mstatus_mprv = (value >> MSTATUS_MPRV_BIT) & 1u;
      break;
    case CSR_MIE:
      a->mie_meie = (value >> MIE_MEIE_BIT) & 1u;
      break;
    case CSR_MTVEC:
      a->mtvec = value & ~2u;
      break;
    case CSR_MCOUNTEREN:
      a->mcounteren = value & 7u;
      break;
    case CSR_MSCRATCH:
      a->mscratch = value;
      break;
    case CSR_MEPC:
      a->mepc = value & ~1u;
      break;
    case CSR_MCAUSE:
      a->mcause = value;
      break;
    case CSR_MTVAL:
      a->mtval = value;
      break;
    case CSR_PMPCFG0:
    case CSR_PMPCFG1:
      for (unsigned i = 0; i < 4; i++) {
        unsigned index = 4 * (csr - CSR_PMPCFG0) + i;
        if (!(a->pmpcfg[index] & PMP_L)) {
          a->pmpcfg[index] = (uint8_t)((value >> (8 * i)) & PMP_CFG_MASK);
        }
      }
      break;
    case CSR_MINSTRET:
      a->minstret = (a->minstret & 0xFFFFFFFF00000000ull) | value;
      break;
    case CSR_MINSTRETH:
      a->minstret = (a->minstret & 0xFFFFFFFFull) | ((uint64_t)value << 32);
      break;
    default:
      if (csr >= CSR_PMPADDR0 && csr <= CSR_PMPADDR7) {
        int index = (int)(csr - CSR_PMPADDR0);
        if (!pmp_locked_addr(a, index)) a->pmpaddr[index] = value;
      }
      break;
  }
}

// Trap and interrupt entry

static void enter_trap(dor_iss_t *iss, uint32_t cause, uint32_t tval, uint32_t epc) {
  dor_arch_t *a = &iss->arch;
  uint32_t base = a->mtvec & ~3u;
  a->mepc = epc;
  a->mcause = cause;
  a->mtval = tval;
  a->mstatus_mpie = a->mstatus_mie;
  a->mstatus_mie = 0;
  a->mstatus_mpp = a->priv;
  a->priv = DOR_PRIV_M;
  if ((cause & 0x80000000u) && (a->mtvec & 1u)) {
    a->pc = base + 4u * (cause & 0x7FFFFFFFu);
  } else {
    a->pc = base;
  }
}

// Execute one 32-bit (or expanded) instruction

static void execute(dor_iss_t *iss, uint32_t insn, unsigned len, dor_commit_t *rec,
                    trap_t *trap, journal_entry_t *entry) {
  dor_arch_t *a = &iss->arch;
  unsigned opcode = insn & 0x7Fu;
  unsigned rd = bits(insn, 11, 7);
  unsigned funct3 = bits(insn, 14, 12);
  unsigned rs1 = bits(insn, 19, 15);
  unsigned rs2 = bits(insn, 24, 20);
  unsigned funct7 = bits(insn, 31, 25);
  uint32_t op1 = a->x[rs1];
  uint32_t op2 = a->x[rs2];
  uint32_t imm_i = sext(insn >> 20, 12);
  uint32_t imm_s = sext((funct7 << 5) | rd, 12);
  uint32_t imm_b = sext((bits(insn, 31, 31) << 12) | (bits(insn, 7, 7) << 11) |
                            (bits(insn, 30, 25) << 5) | (bits(insn, 11, 8) << 1),
                        13);
  uint32_t imm_j = sext((bits(insn, 31, 31) << 20) | (bits(insn, 19, 12) << 12) |
                            (bits(insn, 20, 20) << 11) | (bits(insn, 30, 21) << 1),
                        21);
  uint32_t next = a->pc + len;
  uint32_t result = 0;
  int write_rd = 0;
  int retire_count = 1;

  rec->cls = DOR_CLS_ALU;

  switch (opcode) {
    case 0x37:
      result = insn & 0xFFFFF000u;
      write_rd = 1;
      break;

    case 0x17:
      result = a->pc + (insn & 0xFFFFF000u);
      write_rd = 1;
      break;

    case 0x6F:
      rec->cls = DOR_CLS_JUMP;
      result = next;
      write_rd = 1;
      next = a->pc + imm_j;
      break;

    case 0x67:
      if (funct3 != 0) goto illegal;
      rec->cls = DOR_CLS_JUMP;
      result = next;
      write_rd = 1;
      next = (op1 + imm_i) & ~1u;
      break;

    case 0x63: {
      int taken;
      rec->cls = DOR_CLS_BRANCH;
      switch (funct3) {
        case 0:
          taken = op1 == op2;
          break;
        case 1:
          taken = op1 != op2;
          break;
        case 4:
          taken = (int32_t)op1 < (int32_t)op2;
          break;
        case 5:
          taken = (int32_t)op1 >= (int32_t)op2;
          break;
        case 6:
          taken = op1 < op2;
          break;
        case 7:
          taken = op1 >= op2;
          break;
        default:
          goto illegal;
      }
      if (taken) next = a->pc + imm_b;
      break;
    }

    case 0x03: {
      uint32_t addr = op1 + imm_i;
      unsigned size = funct3 & 3u;
      int sign = !(funct3 & 4u);
      int region;
      if (funct3 == 3 || funct3 > 5) goto illegal;
      rec->cls = DOR_CLS_LOAD;
      if (!data_check(iss, addr, size, ACC_LOAD, trap)) break;
      if (iss->load_fault_armed) {
        raise(trap, DOR_EXC_LOAD_FAULT, addr);
        break;
      }
      rec->load = 1;
      rec->load_addr = addr;
      region = region_of(iss, addr);
      if (region == REG_DEV || region == REG_AHB_DEV) {
        rec->dev_read = 1;
        result = dev_value(iss, addr, size, sign, rec);
      } else {
        uint32_t value = word_get(iss, addr) >> (8 * (addr & 3u));
        if (size == 0) result = sign ? sext(value, 8) : (value & 0xFFu);
        else if (size == 1) result = sign ? sext(value, 16) : (value & 0xFFFFu);
        else result = value;
      }
      write_rd = 1;
      break;
    }

    case 0x23: {
      uint32_t addr = op1 + imm_s;
      unsigned size = funct3;
      unsigned lanes = (size == 0) ? 1u : (size == 1) ? 3u : 0xFu;
      int region;
      if (funct3 > 2) goto illegal;
      rec->cls = DOR_CLS_STORE;
      if (!data_check(iss, addr, size, ACC_STORE, trap)) break;
      rec->store = 1;
      rec->store_addr = addr;
      rec->store_size = size;
      rec->store_strb = lanes << (addr & 3u);
      rec->store_data = (size == 0) ? (op2 & 0xFFu) * 0x01010101u
                        : (size == 1) ? (op2 & 0xFFFFu) * 0x00010001u
                                      : op2;
      region = region_of(iss, addr);
      if (region == REG_ITCM || region == REG_DTCM || region == REG_AHB_MEM) {
        entry->mem_valid = 1;
        entry->mem_addr = addr & ~3u;
        entry->mem_old = word_get(iss, addr);
        word_put(iss, addr, rec->store_data, rec->store_strb);
      }
      break;
    }

    case 0x13: {
      unsigned shamt = rs2;
      write_rd = 1;
      switch (funct3) {
        case 0:
          result = op1 + imm_i;
          break;
        case 2:
          result = (int32_t)op1 < (int32_t)imm_i;
          break;
        case 3:
          result = op1 < imm_i;
          break;
        case 4:
          result = op1 ^ imm_i;
          break;
        case 6:
          result = op1 | imm_i;
          break;
        case 7:
          result = op1 & imm_i;
          break;
        case 1:
          if (funct7 != 0) goto illegal;
          result = op1 << shamt;
          break;
        default:
          if (funct7 == 0) result = op1 >> shamt;
          else if (funct7 == 0x20) result = (uint32_t)((int32_t)op1 >> shamt);
          else goto illegal;
          break;
      }
      break;
    }

    case 0x33:
      write_rd = 1;
      if (funct7 == 0x01) {
        int64_t s1 = (int32_t)op1;
        int64_t s2 = (int32_t)op2;
        uint64_t u1 = op1;
        uint64_t u2 = op2;
        rec->cls = (funct3 < 4) ? DOR_CLS_MUL : DOR_CLS_DIV;
        switch (funct3) {
          case 0:
            result = op1 * op2;
            break;
          case 1:
            result = (uint32_t)((uint64_t)(s1 * s2) >> 32);
            break;
          case 2:
            result = (uint32_t)((uint64_t)(s1 * (int64_t)u2) >> 32);
            break;
          case 3:
            result = (uint32_t)((u1 * u2) >> 32);
            break;
          case 4:
            if (op2 == 0) result = 0xFFFFFFFFu;
            else if (op1 == 0x80000000u && op2 == 0xFFFFFFFFu) result = op1;
            else result = (uint32_t)((int32_t)op1 / (int32_t)op2);
            break;
          case 5:
            result = (op2 == 0) ? 0xFFFFFFFFu : op1 / op2;
            break;
          case 6:
            if (op2 == 0) result = op1;
            else if (op1 == 0x80000000u && op2 == 0xFFFFFFFFu) result = 0;
            else result = (uint32_t)((int32_t)op1 % (int32_t)op2);
            break;
          default:
            result = (op2 == 0) ? op1 : op1 % op2;
            break;
        }
        break;
      }
      if (funct7 != 0 && !(funct7 == 0x20 && (funct3 == 0 || funct3 == 5))) goto illegal;
      switch (funct3) {
        case 0:
          result = funct7 ? op1 - op2 : op1 + op2;
          break;
        case 1:
          result = op1 << (op2 & 31u);
          break;
        case 2:
          result = (int32_t)op1 < (int32_t)op2;
          break;
        case 3:
          result = op1 < op2;
          break;
        case 4:
          result = op1 ^ op2;
          break;
        case 5:
          result = funct7 ? (uint32_t)((int32_t)op1 >> (op2 & 31u)) : op1 >> (op2 & 31u);
          break;
        case 6:
          result = op1 | op2;
          break;
        default:
          result = op1 & op2;
          break;
      }
      break;

    case 0x0F:
      if (funct3 == 0) rec->cls = DOR_CLS_FENCE;
      else if (funct3 == 1) rec->cls = DOR_CLS_FENCEI;
      else goto illegal;
      break;

    case 0x73: {
      unsigned csr = insn >> 20;
      uint32_t operand = (funct3 & 4u) ? rs1 : op1;
      unsigned csr_op = funct3 & 3u;
      int writes;
      uint32_t old;
      if (funct3 == 0) {
        rec->cls = DOR_CLS_SYSTEM;
        if (insn == 0x00000073u) {
          raise(trap, a->priv == DOR_PRIV_M ? DOR_EXC_ECALL_M : DOR_EXC_ECALL_U, 0);
        } else if (insn == 0x00100073u) {
          raise(trap, DOR_EXC_BREAK, a->pc);
        } else if (insn == 0x30200073u && a->priv == DOR_PRIV_M) {
          next = a->mepc;
          a->priv = a->mstatus_mpp;
          a->mstatus_mie = a->mstatus_mpie;
          a->mstatus_mpie = 1;
          a->mstatus_mpp = DOR_PRIV_U;
          if (a->priv != DOR_PRIV_M) a->mstatus_mprv = 0;
        } else if (insn == 0x10500073u && a->priv == DOR_PRIV_M) {
          // wfi retires as a no-op; the testbench feeds the interrupt that follows
        } else {
          goto illegal;
        }
        break;
      }
      if (funct3 == 4) goto illegal;
      rec->cls = DOR_CLS_CSR;
      writes = (csr_op == 1) || (rs1 != 0);
      if (!csr_exists(csr)) goto illegal;
      if (((csr >> 8) & 3u) > a->priv) goto illegal;
      if (a->priv == DOR_PRIV_U && !csr_user_allowed(a, csr)) goto illegal;
      if (writes && (csr >> 10) == 3u) goto illegal;
      old = (csr_op == 1 && rd == 0) ? 0 : csr_read(iss, csr, rec);
      if (writes) {
        uint32_t value = (csr_op == 1) ? operand : (csr_op == 2) ? (old | operand)
                                                                 : (old & ~operand);
        csr_write(iss, csr, value);
        if (csr == CSR_MINSTRET || csr == CSR_MINSTRETH) retire_count = 0;
      }
      result = old;
      write_rd = 1;
      break;
    }

    default:
      goto illegal;
  }

  if (trap->raised) return;
  if (write_rd && rd != 0) {
    a->x[rd] = result;
    rec->rd = rd;
    rec->rd_we = 1;
    rec->rd_value = result;
  }
  a->minstret += (uint64_t)retire_count;
  a->pc = next;
  return;

illegal:
  raise(trap, DOR_EXC_ILLEGAL, len == 2 ? (insn & 0xFFFFu) : insn);
}

static unsigned serializing(unsigned cls) {
  return cls == DOR_CLS_CSR || cls == DOR_CLS_SYSTEM || cls == DOR_CLS_FENCE ||
         cls == DOR_CLS_FENCEI || cls == DOR_CLS_TRAP || cls == DOR_CLS_IRQ;
}

static journal_entry_t *journal_push(dor_iss_t *iss, uint32_t tag) {
  journal_entry_t *entry;
  if (iss->journal_count == JOURNAL_DEPTH) {
    iss->journal_head = (iss->journal_head + 1) % JOURNAL_DEPTH;
    iss->journal_count--;
  }
  entry = &iss->journal[(iss->journal_head + iss->journal_count) % JOURNAL_DEPTH];
  iss->journal_count++;
  entry->tag = tag;
  entry->arch = iss->arch;
  entry->mem_valid = 0;
  return entry;
}

void dor_iss_step(dor_iss_t *iss, uint32_t tag, dor_commit_t *rec) {
  dor_arch_t *a = &iss->arch;
  journal_entry_t *entry = journal_push(iss, tag);
  trap_t trap = {0, 0, 0};
  uint32_t parcel = 0;
  uint32_t insn;
  unsigned len = 4;

  memset(rec, 0, sizeof *rec);
  rec->pc = a->pc;

  // A reported bus error applies to this step only, also when the model finds a fault itself
  iss->load_fault_armed = iss->load_fault;
  iss->load_fault = 0;

  // Interrupt entry as taken by the design
  if (iss->irq_pending) {
    int enabled = a->mie_meie && (a->priv == DOR_PRIV_U || a->mstatus_mie);
    iss->irq_pending = 0;
    rec->irq = 1;
    rec->irq_id = iss->irq_id;
    rec->irq_masked = !enabled;
    rec->cls = DOR_CLS_IRQ;
    rec->cause = 0x80000000u | (DOR_IRQ_CAUSE_BASE + iss->irq_id);
    enter_trap(iss, rec->cause, 0, a->pc);
    rec->npc = a->pc;
    rec->serial = 1;
    rec->priv = a->priv;
    return;
  }

  // Fetch, one or two parcels
  if (!fetch_parcel(iss, a->pc, &parcel)) {
    raise(&trap, DOR_EXC_FETCH_FAULT, a->pc);
    insn = 0;
  } else if ((parcel & 3u) != 3u) {
    len = 2;
    rec->insn = parcel;
    insn = expand_rvc(parcel);
    if (insn == 0) raise(&trap, DOR_EXC_ILLEGAL, parcel);
  } else {
    uint32_t upper = 0;
    if (!fetch_parcel(iss, a->pc + 2, &upper)) {
      raise(&trap, DOR_EXC_FETCH_FAULT, a->pc + 2);
      insn = 0;
    } else {
      insn = parcel | (upper << 16);
      rec->insn = insn;
    }
  }
  rec->insn_len = len;

  if (!trap.raised) execute(iss, insn, len, rec, &trap, entry);

  if (trap.raised) {
    rec->trap = 1;
    rec->cls = DOR_CLS_TRAP;
    rec->cause = trap.cause;
    rec->tval = trap.tval;
    rec->rd_we = 0;
    rec->rd = 0;
    rec->rd_value = 0;
    rec->store = 0;
    rec->load = 0;
    rec->dev_read = 0;
    enter_trap(iss, trap.cause, trap.tval, rec->pc);
  }
  rec->npc = a->pc;
  rec->serial = serializing(rec->cls);
  rec->priv = a->priv;
}

void dor_iss_pack(const dor_commit_t *rec, uint32_t *words) {
  uint32_t flags = DOR_REC_VALID;
  memset(words, 0, DOR_REC_WORDS * sizeof(uint32_t));
  if (rec->rd_we) flags |= DOR_REC_RD_WE;
  if (rec->store) flags |= DOR_REC_STORE;
  if (rec->load) flags |= DOR_REC_LOAD;
  if (rec->dev_read) flags |= DOR_REC_DEV_READ;
  if (rec->trap) flags |= DOR_REC_TRAP;
  if (rec->irq) flags |= DOR_REC_IRQ;
  if (rec->serial) flags |= DOR_REC_SERIAL;
  if (rec->dev_missing) flags |= DOR_REC_DEV_MISSING;
  if (rec->irq_masked) flags |= DOR_REC_IRQ_MASKED;
  flags |= (rec->cls & 0xFu) << DOR_REC_CLS_SHIFT;
  flags |= (rec->rd & 0x1Fu) << DOR_REC_RD_SHIFT;
  flags |= (rec->store_size & 3u) << DOR_REC_SIZE_SHIFT;
  flags |= (rec->priv & 3u) << DOR_REC_PRIV_SHIFT;
  flags |= (rec->irq_id & 0x1Fu) << DOR_REC_IRQ_SHIFT;
  words[DOR_REC_FLAGS] = flags;
  words[DOR_REC_PC] = rec->pc;
  words[DOR_REC_NPC] = rec->npc;
  words[DOR_REC_INSN] = rec->insn;
  words[DOR_REC_RD_VALUE] = rec->rd_value;
  words[DOR_REC_STORE_ADDR] = rec->store_addr;
  words[DOR_REC_STORE_DATA] = rec->store_data;
  words[DOR_REC_STORE_STRB] = rec->store_strb;
  words[DOR_REC_LOAD_ADDR] = rec->load_addr;
  words[DOR_REC_CAUSE] = rec->cause;
  words[DOR_REC_TVAL] = rec->tval;
}

// Journal

int dor_iss_commit(dor_iss_t *iss, uint32_t tag) {
  for (unsigned i = 0; i < iss->journal_count; i++) {
    if (iss->journal[(iss->journal_head + i) % JOURNAL_DEPTH].tag == tag) {
      iss->journal_head = (iss->journal_head + i + 1) % JOURNAL_DEPTH;
      iss->journal_count -= i + 1;
      return (int)(i + 1);
    }
  }
  return -1;
}

int dor_iss_rollback(dor_iss_t *iss) {
  int undone = (int)iss->journal_count;
  while (iss->journal_count > 0) {
    journal_entry_t *entry;
    iss->journal_count--;
    entry = &iss->journal[(iss->journal_head + iss->journal_count) % JOURNAL_DEPTH];
    iss->arch = entry->arch;
    if (entry->mem_valid) word_put(iss, entry->mem_addr, entry->mem_old, 0xF);
  }
  iss->dev_head = 0;
  iss->dev_count = 0;
  iss->irq_pending = 0;
  iss->load_fault = 0;
  return undone;
}

int dor_iss_pending(const dor_iss_t *iss) {
  return (int)iss->journal_count;
}
