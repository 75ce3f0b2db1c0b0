// RV32IMC reference instruction-set model of the Doric-DCLS core
#ifndef DOR_ISS_H
#define DOR_ISS_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Memory map
#define DOR_ITCM_BASE     0x00000000u
#define DOR_DTCM_BASE     0x10000000u
#define DOR_DEV_BASE      0x20000000u
#define DOR_DEV_SIZE      0x00010000u
#define DOR_AHB_MEM_BASE  0x40000000u
#define DOR_AHB_DEV_BASE  0x80000000u
#define DOR_TIMER_BASE    0x20003000u
#define DOR_MAILBOX_ADDR  0x80000000u

// Instruction classes, as in the retire bundle
enum dor_cls {
  DOR_CLS_ALU = 0,
  DOR_CLS_MUL = 1,
  DOR_CLS_DIV = 2,
  DOR_CLS_LOAD = 3,
  DOR_CLS_STORE = 4,
  DOR_CLS_BRANCH = 5,
  DOR_CLS_JUMP = 6,
  DOR_CLS_CSR = 7,
  DOR_CLS_SYSTEM = 8,
  DOR_CLS_FENCE = 9,
  DOR_CLS_FENCEI = 10,
  DOR_CLS_TRAP = 11,
  DOR_CLS_IRQ = 12
};

// Exception causes
enum dor_cause {
  DOR_EXC_FETCH_FAULT = 1,
  DOR_EXC_ILLEGAL = 2,
  DOR_EXC_BREAK = 3,
  DOR_EXC_LOAD_MISALIGN = 4,
  DOR_EXC_LOAD_FAULT = 5,
  DOR_EXC_STORE_MISALIGN = 6,
  DOR_EXC_STORE_FAULT = 7,
  DOR_EXC_ECALL_U = 8,
  DOR_EXC_ECALL_M = 11
};

#define DOR_PRIV_U 0u
#define DOR_PRIV_M 3u
#define DOR_NUM_PMP 8
#define DOR_IRQ_CAUSE_BASE 16u

// Commit record flags (word 0 of the packed record)
#define DOR_REC_VALID       (1u << 0)
#define DOR_REC_RD_WE       (1u << 1)
#define DOR_REC_STORE       (1u << 2)
#define DOR_REC_LOAD        (1u << 3)
#define DOR_REC_DEV_READ    (1u << 4)
#define DOR_REC_TRAP        (1u << 5)
#define DOR_REC_IRQ         (1u << 6)
#define DOR_REC_SERIAL      (1u << 7)
#define DOR_REC_DEV_MISSING (1u << 8)
#define DOR_REC_IRQ_MASKED  (1u << 9)
#define DOR_REC_CLS_SHIFT   12
#define DOR_REC_RD_SHIFT    16
#define DOR_REC_SIZE_SHIFT  21
#define DOR_REC_PRIV_SHIFT  24
#define DOR_REC_IRQ_SHIFT   27

// Word indices of the packed record
enum dor_rec_word {
  DOR_REC_FLAGS = 0,
  DOR_REC_PC = 1,
  DOR_REC_NPC = 2,
  DOR_REC_INSN = 3,
  DOR_REC_RD_VALUE = 4,
  DOR_REC_STORE_ADDR = 5,
  DOR_REC_STORE_DATA = 6,
  DOR_REC_STORE_STRB = 7,
  DOR_REC_LOAD_ADDR = 8,
  DOR_REC_CAUSE = 9,
  DOR_REC_TVAL = 10,
  DOR_REC_WORDS = 16
};

typedef struct {
  uint32_t pc;
  uint32_t npc;
  uint32_t insn;
  unsigned insn_len;
  unsigned cls;
  unsigned rd;
  int rd_we;
  uint32_t rd_value;
  int store;
  uint32_t store_addr;   // byte address
  uint32_t store_data;   // in its byte lanes
  unsigned store_strb;
  unsigned store_size;   // 0 byte, 1 half, 2 word
  int load;
  uint32_t load_addr;
  int dev_read;
  int dev_missing;
  int trap;
  int irq;
  int irq_masked;
  unsigned irq_id;
  uint32_t cause;
  uint32_t tval;
  int serial;
  unsigned priv;         // privilege after the step
} dor_commit_t;

// Architectural state; the journal keeps one copy per step for rollback
typedef struct {
  uint32_t x[32];
  uint32_t pc;
  unsigned priv;
  unsigned mstatus_mie;
  unsigned mstatus_mpie;
  unsigned mstatus_mpp;
  unsigned mstatus_mprv;
  unsigned mie_meie;
  uint32_t mtvec;
  uint32_t mscratch;
  uint32_t mepc;
  uint32_t mcause;
  uint32_t mtval;
  unsigned mcounteren;
  uint8_t pmpcfg[DOR_NUM_PMP];
  uint32_t pmpaddr[DOR_NUM_PMP];
  uint64_t minstret;
} dor_arch_t;

typedef struct {
  uint32_t itcm_base;
  uint32_t itcm_size;
  uint32_t dtcm_base;
  uint32_t dtcm_size;
  int devices;            // device and AHB regions present
  uint32_t stop_addr;     // a store here ends a standalone run
} dor_map_t;

typedef struct dor_iss dor_iss_t;

// Device load handler for standalone runs: returns the bus word at the word address
typedef uint32_t (*dor_dev_read_fn)(void *ctx, uint32_t addr);

dor_iss_t *dor_iss_new(const dor_map_t *map);
void dor_iss_free(dor_iss_t *iss);
void dor_iss_default_map(dor_map_t *map, int small_build);
void dor_iss_reset(dor_iss_t *iss);
void dor_iss_set_dev_handler(dor_iss_t *iss, dor_dev_read_fn fn, void *ctx);

int dor_iss_mem_write(dor_iss_t *iss, uint32_t addr, uint32_t word);
int dor_iss_mem_read(dor_iss_t *iss, uint32_t addr, uint32_t *word);
int dor_iss_load_hex(dor_iss_t *iss, const char *path, uint32_t base);

// Values the design saw, fed in before the step that uses them
void dor_iss_push_dev(dor_iss_t *iss, uint32_t value);
void dor_iss_set_irq(dor_iss_t *iss, unsigned id);
void dor_iss_set_load_fault(dor_iss_t *iss);

void dor_iss_step(dor_iss_t *iss, uint32_t tag, dor_commit_t *rec);
void dor_iss_pack(const dor_commit_t *rec, uint32_t *words);

// Journal: commit makes steps final, rollback undoes every step since the last commit
int dor_iss_commit(dor_iss_t *iss, uint32_t tag);
int dor_iss_rollback(dor_iss_t *iss);
int dor_iss_pending(const dor_iss_t *iss);

const dor_arch_t *dor_iss_arch(const dor_iss_t *iss);
uint32_t dor_iss_csr_mstatus(const dor_iss_t *iss);

#ifdef __cplusplus
}
#endif

#endif
