/* ==========================================================================
 * nk_model.h : Nootka-MC cluster reference model interface
 * ========================================================================== */
#ifndef NK_MODEL_H
#define NK_MODEL_H

#include <stdint.h>
#include <stdio.h>

/* ------------------------------------------------------------- geometry */
#define NK_HARTS          16
#define NK_PARTS          4
#define NK_WINDOWS        8
#define NK_BARRIERS       8
#define NK_PMP_ENTRIES    8
#define NK_PADDR_BITS     40

#define NK_CTRL_BASE      0x0002000000ull
#define NK_CTRL_SIZE      0x10000ull
#define NK_SMEM_BASE      0x0010000000ull
#define NK_SMEM_SIZE      0x200000ull
#define NK_TILE_MEM_SIZE  0x20000ull
#define NK_TILE_BANKS     8
#define NK_BANKS          (NK_HARTS * NK_TILE_BANKS)
#define NK_DRAM_BASE      0x0080000000ull
#define NK_PADDR_LIMIT    (1ull << NK_PADDR_BITS)

#define NK_VLEN           512
#define NK_VLENB          64
#define NK_ELEN           64

/* hart-visible register offsets in the control region */
#define NK_HR_MSIP        0x0000u
#define NK_HR_MTIMECMP    0x4000u
#define NK_HR_MTIME       0xbff8u
#define NK_HR_ARRIVE      0xc000u
#define NK_HR_SAFE_CAUSE  0xd000u
#define NK_HR_SAFE_CLEAR  0xd004u
#define NK_HR_HIST_RDPTR  0xd008u
#define NK_HR_HIST_WRPTR  0xd00cu

/* ------------------------------------------------------------- trap causes */
#define NK_CAUSE_FETCH_MISALIGNED  0
#define NK_CAUSE_FETCH_ACCESS      1
#define NK_CAUSE_ILLEGAL           2
#define NK_CAUSE_BREAKPOINT        3
#define NK_CAUSE_LOAD_MISALIGNED   4
#define NK_CAUSE_LOAD_ACCESS       5
#define NK_CAUSE_STORE_MISALIGNED  6
#define NK_CAUSE_STORE_ACCESS      7
#define NK_CAUSE_ECALL_U           8
#define NK_CAUSE_ECALL_M           11
#define NK_CAUSE_INTERRUPT         (1ull << 63)

#define NK_IRQ_MSI        3
#define NK_IRQ_MTI        7
#define NK_IRQ_MEI        11
#define NK_IRQ_BARRIER    16

/* ------------------------------------------------------------- access kinds */
enum nk_access {
  NK_ACC_FETCH = 0,
  NK_ACC_LOAD  = 1,
  NK_ACC_STORE = 2,
  NK_ACC_AMO   = 3
};

/* memory operation classes, same numbering as the packet op field */
enum nk_memop {
  NK_MOP_READ    = 0,
  NK_MOP_FETCH   = 1,
  NK_MOP_WRITE   = 2,
  NK_MOP_LR      = 3,
  NK_MOP_SC      = 4,
  NK_MOP_AMOSWAP = 5,
  NK_MOP_AMOADD  = 6,
  NK_MOP_AMOXOR  = 7,
  NK_MOP_AMOAND  = 8,
  NK_MOP_AMOOR   = 9,
  NK_MOP_AMOMIN  = 10,
  NK_MOP_AMOMAX  = 11,
  NK_MOP_AMOMINU = 12,
  NK_MOP_AMOMAXU = 13
};

/* ------------------------------------------------------------- commit record */
typedef struct {
  int      hart;
  uint64_t pc;
  uint32_t insn;
  int      priv;          /* privilege the instruction ran in */
  int      trap;          /* 1 when the instruction or an interrupt trapped */
  uint64_t cause;
  uint64_t tval;
  int      rd_valid;      /* scalar destination written */
  int      rd;
  uint64_t rd_value;
  int      rd_pending;    /* value not known until the home performs the load */
  int      vd_valid;      /* vector destination group written */
  int      vd;
  int      vd_count;
  int      nondet;        /* value read from a counter or mtime, taken from the design */
  int      mem_valid;     /* data access for the log */
  uint64_t mem_addr;
  int      mem_store;
  uint64_t mem_wdata;
} nk_commit_t;

/* ------------------------------------------------------------- accesses awaiting the home */
#define NK_MOP_QUEUE  32
#define NK_VEXP_QUEUE 512
#define NK_VRANGES    16
#define NK_VREAD      1024
#define NK_VLOAD_READS 1024
#define NK_VLOAD_WORDS 640

/* One scalar access stepped before its bank performed it, or one bank
 * access performed before the model stepped its instruction. */
typedef struct {
  int      used;
  int      op;
  uint64_t word;          /* byte address of the 8-byte word */
  int      offset;
  int      size;
  uint64_t wdata;         /* model's store data or AMO operand */
  int      rd;
  int      sign;
  uint64_t before;        /* bank word before the access (events) */
  uint64_t after;         /* bank word after the access (events) */
  uint8_t  mask;          /* bytes written (events) */
  uint64_t seq;
  int      handed;        /* given to the bank emulator of the standalone run */
  int      applied;       /* store applied before its bank event (vector order) */
  uint8_t  known;         /* bytes of before that the model knew when applied */
  int      passed;        /* a younger vector store was applied before its bank event */
  uint64_t passed_word;   /* the word as it was before that store */
  uint64_t model_word;    /* the model's word when the bank performed a read (events) */
} nk_mop_t;

/* A word that a vector instruction of the hart touches at its home. */
typedef struct {
  int      used;
  int      write;
  uint64_t word;
  uint64_t inst;          /* vector memory instruction that wrote the word */
  uint64_t seq;           /* program order against the hart's scalar accesses */
  int      matched;       /* its bank access came before the step */
  int      handed;
  uint64_t epoch;         /* vector memory retirements of the hart before the request */
  int      discard;       /* read of a word that a stepped load did not need */
} nk_vexp_t;

/* A vector read performed at a bank, with the word as the model holds it
 * at that point of the bank order and as the bank trace reports it. */
typedef struct {
  int      used;
  uint64_t word;
  uint64_t value;
  uint64_t before;
  uint64_t epoch;
  uint64_t order;
  uint8_t  own_new;       /* bytes from the hart's own store not yet stepped */
} nk_vload_read_t;

/* A tile memory word as it was before a vector store of a hart applied to
 * it, kept until that store's bank write is seen. */
#define NK_VOLD 1024

typedef struct {
  int      used;
  int      written;       /* the store's bank write is seen; no longer a candidate */
  int      hart;
  uint64_t inst;
  uint64_t word;
  uint64_t value;
  uint8_t  mask;          /* bytes the store writes */
  uint64_t stamp;
  int      multiple;      /* may write the word again (element accesses) */
} nk_vold_t;

/* ------------------------------------------------------------- hart state */
typedef struct {
  uint64_t x[32];
  uint64_t pc;
  int      priv;
  int      enabled;       /* fetch enable from nk_part */
  int      wfi;           /* stopped in WFI until an interrupt is pending */
  int      halted;        /* finished in the standalone simulator */

  uint64_t mstatus;
  uint64_t mie;
  uint64_t mip_soft;      /* software-visible sticky bits (barrier event) */
  uint64_t mtvec;
  uint64_t mepc;
  uint64_t mcause;
  uint64_t mtval;
  uint64_t mscratch;
  uint64_t mcounteren;
  uint64_t mcycle;
  uint64_t minstret;
  uint8_t  pmpcfg[NK_PMP_ENTRIES];
  uint64_t pmpaddr[NK_PMP_ENTRIES];

  int      lr_valid;      /* core-side copy of the last LR address */
  uint64_t lr_addr;
  int      sc_either;     /* the core may fail the next SC at that address itself */
  int      sc_hint;       /* how the design ended a repeated SC: 1 sent, 0 in the core, -1 unknown */
  int      sc_open;       /* a repeated SC taken as failed in the core may still reach its bank */
  uint64_t sc_open_word;

  uint8_t  vreg[32][NK_VLENB];
  uint64_t vl;
  uint64_t vtype;
  uint64_t vstart;
  uint32_t vxrm;
  uint32_t vxsat;

  uint32_t pending_rd;    /* scalar registers waiting for a home */
  uint32_t nondet_rd;     /* late writes whose value the design decides */
  nk_mop_t ops[NK_MOP_QUEUE];     /* stepped, not yet performed */
  nk_mop_t early[NK_MOP_QUEUE];   /* performed, not yet stepped */
  nk_vexp_t vexp[NK_VEXP_QUEUE];  /* vector store words not yet performed */
  uint64_t vrange_lo[NK_VRANGES];  /* 64-byte blocks that vector loads may read */
  uint64_t vrange_hi[NK_VRANGES];
  int      vranges;
  uint64_t vinst;         /* vector memory instructions stepped */
  uint64_t vm_retired;    /* vector memory retirements the testbench reported */
  uint32_t vscalar_rd;    /* late writes from vmv.x.s, vcpop.m, vfirst.m */
  uint64_t rd_pc[32];     /* last instruction that wrote each register */
  uint64_t seq;

  /* vector reads performed at the banks, not yet given to a load */
  nk_vload_read_t vload_read[NK_VLOAD_READS];
  uint64_t vload_order;

  /* words of the vector load being stepped, as its bank reads found them */
  int      vtake_count;
  uint64_t vtake_word[NK_VLOAD_WORDS];
  uint64_t vtake_value[NK_VLOAD_WORDS];
  uint64_t vtake_before[NK_VLOAD_WORDS];
  uint8_t  vtake_checked[NK_VLOAD_WORDS];

  /* bytes that the active elements of recent vector loads read, per word */
  uint64_t vread_word[NK_VREAD];
  uint64_t vread_inst[NK_VREAD];
  uint64_t vread_seq[NK_VREAD];   /* program order against the scalar accesses */
  uint8_t  vread_bytes[NK_VREAD];
  int      vread_next;
  int      vread_count;
} nk_hart_t;

/* ------------------------------------------------------------- partition table */
typedef struct {
  uint64_t base;          /* page numbers, limit inclusive */
  uint64_t limit;
  uint32_t perm;          /* bit 0 read, bit 1 write, bit 2 execute */
} nk_window_t;

typedef struct {
  nk_window_t win[NK_WINDOWS];
} nk_part_t;

/* ------------------------------------------------------------- sparse memory */
#define NK_PAGE_BITS   12
#define NK_PAGE_BYTES  (1u << NK_PAGE_BITS)
#define NK_PAGE_SLOTS  65536

typedef struct {
  uint64_t number;
  uint8_t *bytes;
} nk_page_t;

/* ------------------------------------------------------------- options */
typedef struct {
  int      ordered;         /* tile memory data accesses wait for the home */
  int      fractional_lmul; /* 0: fractional LMUL sets vill */
  int      illegal_tval;    /* mtval holds the instruction on illegal */
  int      vreq_observed;   /* nk_vlsu requests arrive from the testbench */
  int      commit_at_copy;  /* a commit takes effect when the testbench sees the copy */
  int      sc_repeat;       /* what the core does with a repeated SC (nk_sc_repeat) */
} nk_options_t;

/* An SC at the address of the last LR after an SC without a new LR may be
   failed in the core or sent to its bank. */
enum nk_sc_repeat {
  NK_SC_REPEAT_CORE   = 0,
  NK_SC_REPEAT_SEND   = 1,
  NK_SC_REPEAT_RANDOM = 2,
  NK_SC_REPEAT_DESIGN = 3
};

#define NK_BUS_ERRORS 16

/* ------------------------------------------------------------- whole model */
typedef struct {
  nk_options_t opt;
  nk_hart_t    hart[NK_HARTS];

  nk_page_t    pages[NK_PAGE_SLOTS];
  uint8_t     *smem;
  uint8_t     *smem_written;  /* per 8-byte word, the bytes the model wrote */

  nk_vold_t    vold[NK_VOLD];
  int          vold_next;

  /* words as a hart's vector store left them at a bank before the model
     stepped the store, kept until the next write of the word */
  nk_vold_t    vnew[NK_VOLD];
  int          vnew_next;
  uint64_t     vold_stamp;

  /* home reservations, one per hart in every bank, on 8-byte words */
  uint8_t      resv_valid[NK_HARTS][NK_BANKS];
  uint64_t     resv_word[NK_HARTS][NK_BANKS];
  uint32_t     random_state;

  /* nk_part state */
  uint64_t     mtime;
  uint32_t     prescale;
  uint32_t     prescale_count;
  uint64_t     mtimecmp[NK_HARTS];
  uint32_t     msip;
  uint32_t     meip;
  uint32_t     barrier_mask[NK_BARRIERS];
  uint32_t     barrier_arrived[NK_BARRIERS];
  uint64_t     boot_addr[NK_HARTS];
  uint32_t     fetch_en;
  uint8_t      tile_part[NK_HARTS];
  nk_part_t    part[NK_PARTS];
  uint32_t     err_count;       /* entries in the error log, at most 8 */
  uint32_t     err_dropped;
  uint32_t     err_hart_reg;
  uint32_t     safe_enable;
  uint32_t     irq_sticky;      /* IRQ_STATUS bits 5:1, set by nk_lhm */
  uint32_t     hist_rdptr;
  uint32_t     irq_enable;
  uint8_t      safety_part;

  /* 64-byte DRAM blocks answered with SLVERR or DECERR */
  uint64_t     bus_error_block[NK_BUS_ERRORS];
  int          bus_errors;

  /* end of program */
  uint64_t     tohost_addr;
  int          tohost_valid;
  uint64_t     tohost_value;
  int          tohost_written;

  uint64_t     mismatches;
  FILE        *log;

  /* called for every tile memory access the model performs itself */
  void        (*bank_hook)(void *context, int hart, int op, uint64_t word, uint64_t before,
                           unsigned mask, uint64_t after);
  void        *hook_context;
} nk_model_t;

extern nk_model_t *nk_m;

/* ------------------------------------------------------------- model setup */
nk_model_t *nk_model_create(void);
void        nk_model_destroy(nk_model_t *m);
void        nk_model_reset(nk_model_t *m);

/* ------------------------------------------------------------- memory image */
void     nk_mem_write_bytes(nk_model_t *m, uint64_t addr, const uint8_t *src, uint64_t len);
void     nk_mem_read_bytes(nk_model_t *m, uint64_t addr, uint8_t *dst, uint64_t len);
uint64_t nk_mem_peek(nk_model_t *m, uint64_t addr, int size);
void     nk_mem_poke(nk_model_t *m, uint64_t addr, int size, uint64_t value);
int      nk_mem_is_backed(uint64_t addr, uint64_t len);
int      nk_mem_is_smem(uint64_t addr);
int      nk_mem_is_dram(uint64_t addr);
int      nk_mem_is_ctrl(uint64_t addr);
int      nk_mem_has_page(nk_model_t *m, uint64_t addr);
int      nk_mem_page_next(nk_model_t *m, uint64_t *cursor, uint64_t *page_addr, const uint8_t **bytes);

/* ------------------------------------------------------------- access checks */
int nk_window_allows(nk_model_t *m, int hart, uint64_t addr, uint64_t len, int access);
int nk_pmp_allows(nk_hart_t *h, uint64_t addr, uint64_t len, int access, int priv);

/* ------------------------------------------------------------- nk_part */
uint64_t nk_ctrl_read(nk_model_t *m, int hart, uint64_t offset, int size);
void     nk_ctrl_write(nk_model_t *m, int hart, uint64_t offset, int size, uint64_t value);
void     nk_cfg_write(nk_model_t *m, uint32_t offset, uint32_t value);
uint32_t nk_cfg_read(nk_model_t *m, uint32_t offset);
void     nk_model_tick(nk_model_t *m, uint64_t cycles);
int      nk_commit_apply(nk_model_t *m);
uint64_t nk_irq_pending(nk_model_t *m, int hart);

/* ------------------------------------------------------------- home operations */
uint64_t nk_amo_compute(int op, int size, uint64_t old, uint64_t operand);
uint64_t nk_home_perform(nk_model_t *m, int hart, int op, uint64_t addr, int size,
                         uint64_t wdata, int *sc_fail);

/* ------------------------------------------------------------- reservations */
int  nk_bank_index(uint64_t addr);
void nk_resv_set(nk_model_t *m, int hart, uint64_t addr);
void nk_resv_drop(nk_model_t *m, int hart, uint64_t addr);
int  nk_resv_held(const nk_model_t *m, int hart, uint64_t addr);
int  nk_resv_take(nk_model_t *m, int hart, uint64_t addr);
void nk_resv_clear_word(nk_model_t *m, uint64_t addr);
uint32_t nk_model_random(nk_model_t *m);

/* ------------------------------------------------------------- harts */
void nk_hart_reset(nk_model_t *m, int hart, uint64_t boot);
int  nk_hart_step(nk_model_t *m, int hart, nk_commit_t *c);
int  nk_hart_interrupt(nk_model_t *m, int hart, uint64_t cause, nk_commit_t *c);
int  nk_hart_take_pending_interrupt(nk_model_t *m, int hart, nk_commit_t *c);
void nk_hart_trap(nk_model_t *m, nk_hart_t *h, uint64_t cause, uint64_t tval);
void nk_commit_print(FILE *f, const nk_commit_t *c);

/* ------------------------------------------------------------- vector unit */
int  nk_vec_execute(nk_model_t *m, int hart, uint32_t insn, nk_commit_t *c);
int  nk_vec_csr(nk_hart_t *h, int csr, uint64_t *value, int write, uint64_t wvalue);
void nk_vec_reset(nk_hart_t *h);

/* ------------------------------------------------------------- data access from a hart */
int nk_hart_data_access(nk_model_t *m, int hart, uint64_t addr, int size, int access,
                        uint64_t *value);

/* ------------------------------------------------------------- ordered mode */
/* requester source of a bank access, as the bank trace reports it */
#define NK_BANK_SRC_CORE   0
#define NK_BANK_SRC_REFILL 1
#define NK_BANK_SRC_VLSU   2
#define NK_BANK_SRC_REMOTE 3

void nk_order_apply_stores(nk_model_t *m, int hart);
int  nk_model_bank_event(nk_model_t *m, int hart, int is_hart, int src, int op, uint64_t word,
                         uint64_t before, unsigned mask, uint64_t after);
int  nk_model_late_write(nk_model_t *m, int hart, int rd, uint64_t value);
void nk_vec_expect_word(nk_model_t *m, int hart, uint64_t word, int write);
void nk_vec_expect_range(nk_model_t *m, int hart, uint64_t first, uint64_t last);
void nk_model_vector_request(nk_model_t *m, int hart, uint64_t addr, uint64_t bytes, int write);
void nk_vec_note_read(nk_model_t *m, int hart, uint64_t addr);
void nk_vec_store_old(nk_model_t *m, int hart, uint64_t addr, int size);
int  nk_vload_ready(nk_model_t *m, int hart, uint64_t number);
void nk_vload_take(nk_model_t *m, int hart, uint64_t number, int trapped);
void nk_vload_value(nk_model_t *m, int hart, uint64_t addr, int size, uint64_t *value);
void nk_vload_done(nk_model_t *m, int hart);
int  nk_bus_error(nk_model_t *m, uint64_t addr);
void nk_bus_error_from_elf(nk_model_t *m, const char *path);
void nk_model_report(nk_model_t *m, const char *fmt, ...);

int      nk_order_access(nk_model_t *m, int hart, int op, uint64_t addr, int size,
                         uint64_t wdata, int rd, int sign, uint64_t *value);
int      nk_order_early_sc(nk_model_t *m, int hart, uint64_t addr);
void     nk_order_local_sc(nk_model_t *m, int hart, uint64_t addr);
uint64_t nk_extend(uint64_t v, int size, int sign);

/* ------------------------------------------------------------- corner-case coverage */
void nk_cover_clear(void);
void nk_cover_bank(nk_model_t *m, int hart, int is_hart, int op, uint64_t word, unsigned mask);
void nk_cover_retire(nk_model_t *m, int hart, uint64_t pc, uint32_t insn, int trap,
                     uint64_t cycle);

/* ------------------------------------------------------------- ELF loading */
int nk_elf_load(nk_model_t *m, const char *path, uint64_t *entry);
int nk_elf_symbol(const char *path, const char *name, uint64_t *value);
int nk_elf_config(nk_model_t *m, const char *path);

#endif
