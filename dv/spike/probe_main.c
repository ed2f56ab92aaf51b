/* =============================================================================
 * probe_main.c : runs the generated probe list
 * ============================================================================= */

#include <stdint.h>

#define KIND_FETCH   0
#define KIND_LOAD    1
#define KIND_STORE   2
#define ECALL        0x00000073u
#define ECALL_FROM_U 8
#define ECALL_FROM_S 9
#define ECALL_FROM_VS 10
#define CAUSE_INST_GUEST 20
#define MENVCFG_ADUE (1ull << 61)
#define VSSTATUS_FIELDS 0xC0000ull     /* SUM, MXR */
#define RECORD_WORDS 7

struct probe {
  uint64_t kind;
  uint64_t va;
  uint64_t mstatus;
  uint64_t entry;
  uint64_t pa;
  uint64_t token;
  uint64_t pte_addr;
  uint64_t vsstatus;
  uint64_t vs_pte_addr;
};

extern const struct probe probe_list[];
extern const uint64_t probe_count;
extern const uint64_t satp_value;
extern const uint64_t vsatp_value;
extern const uint64_t hgatp_value;
extern const uint64_t two_stage;
extern const uint64_t table_base;
extern const uint64_t code_page;
extern const uint64_t adue_enable;
extern uint64_t probe_results[];
extern char page_tables[];
extern char probe_page[];
extern volatile uint64_t trap_record[6];

uint64_t probe_run(uint64_t kind, uint64_t va, uint64_t mstatus, uint64_t token, uint64_t entry);

static uint64_t read64(uint64_t addr) { return *(volatile uint64_t *)addr; }
static void write64(uint64_t addr, uint64_t value) { *(volatile uint64_t *)addr = value; }
static void write32(uint64_t addr, uint32_t value) { *(volatile uint32_t *)addr = value; }

/* ============================================================================
 * Targets
 * ============================================================================ */

/* The target holds the token or the ecall only while its own probe runs, so
 * a walk that lands on another target page finds zero. */
static void place_target(const struct probe *probe, int on)
{
  if (!probe->pa)
    return;
  if (probe->kind == KIND_FETCH) {
    write32(probe->pa, on ? ECALL : 0);
    __asm__ volatile("fence.i" ::: "memory");
  } else if (probe->kind == KIND_LOAD) {
    write64(probe->pa, on ? probe->token : 0);
  } else {
    write64(probe->pa, 0);
  }
}

/* ============================================================================
 * Main
 * ============================================================================ */

int main(void)
{
  uint64_t value;

  if ((uint64_t)page_tables != table_base || (uint64_t)probe_page != code_page)
    return 3;

  if (adue_enable) {
    __asm__ volatile("csrs menvcfg, %0" ::"r"(MENVCFG_ADUE));
    __asm__ volatile("csrr %0, menvcfg" : "=r"(value));
    if (!(value & MENVCFG_ADUE))
      return 4;
    if (two_stage) {
      __asm__ volatile("csrs henvcfg, %0" ::"r"(MENVCFG_ADUE));
      __asm__ volatile("csrr %0, henvcfg" : "=r"(value));
      if (!(value & MENVCFG_ADUE))
        return 4;
    }
  }

  if (two_stage) {
    __asm__ volatile("csrw hgatp, %0\n\thfence.gvma" ::"r"(hgatp_value) : "memory");
    __asm__ volatile("csrr %0, hgatp" : "=r"(value));
    if (value != hgatp_value)
      return 6;
    __asm__ volatile("csrw vsatp, %0\n\thfence.vvma" ::"r"(vsatp_value) : "memory");
    __asm__ volatile("csrr %0, vsatp" : "=r"(value));
    if (value != vsatp_value)
      return 6;
  } else {
    __asm__ volatile("csrw satp, %0\n\tsfence.vma" ::"r"(satp_value) : "memory");
    __asm__ volatile("csrr %0, satp" : "=r"(value));
    if (value != satp_value)
      return 5;
  }

  for (uint64_t i = 0; i < probe_count; ++i) {
    const struct probe *probe = &probe_list[i];
    uint64_t *record = &probe_results[RECORD_WORDS * i];

    if (two_stage) {
      __asm__ volatile("csrc vsstatus, %0" ::"r"(VSSTATUS_FIELDS));
      __asm__ volatile("csrs vsstatus, %0" ::"r"(probe->vsstatus));
    }
    trap_record[4] = 0;
    trap_record[5] = 0;
    place_target(probe, 1);
    value = probe_run(probe->kind, probe->va, probe->mstatus, probe->token, probe->entry);

    /* A load or store that completes reaches the ecall of its code page */
    const uint64_t cause = trap_record[0];
    const int completed = probe->kind != KIND_FETCH &&
                          (cause == ECALL_FROM_U || cause == ECALL_FROM_S || cause == ECALL_FROM_VS) &&
                          (trap_record[2] & ~0xFFFull) == probe->entry;

    record[0] = completed ? ~0ull : cause;
    record[1] = completed ? 0 : trap_record[1];
    if (probe->kind == KIND_FETCH)
      record[2] = trap_record[2];
    else if (probe->kind == KIND_LOAD)
      record[2] = completed ? value : 0;
    else
      record[2] = probe->pa ? read64(probe->pa) : 0;
    record[3] = probe->pte_addr ? read64(probe->pte_addr) : 0;

    /* A pseudo-instruction in mtinst (bit 0 clear) marks an implicit access */
    const uint64_t tinst = trap_record[5];
    record[4] = completed ? 0 : trap_record[4];
    record[5] = !completed && cause >= CAUSE_INST_GUEST && tinst != 0 && !(tinst & 1);
    record[6] = probe->vs_pte_addr ? read64(probe->vs_pte_addr) : 0;

    place_target(probe, 0);
  }
  return 0;
}
