# =============================================================================
# start.S : machine-mode start, probe entry and trap return
# =============================================================================

#define PROBE_FIELDS 0x80000C1800     /* MPV, MPP, SUM, MXR */

  .section .text.init, "ax", @progbits
  .globl _start
_start:
  la    sp, stack_top
  la    t0, trap_entry
  csrw  mtvec, t0

  # Whole address space open to S and U
  li    t0, -1
  csrw  pmpaddr0, t0
  li    t0, 0x1F
  csrw  pmpcfg0, t0

  # Every trap comes to machine mode
  csrw  medeleg, zero
  csrw  mideleg, zero
  csrw  mie, zero

  call  main

# Exit code through HTIF
exit:
  slli  a0, a0, 1
  ori   a0, a0, 1
  la    t0, tohost
  sd    a0, 0(t0)
1:
  j     1b

# =============================================================================
# Probe
# =============================================================================
# uint64_t probe_run(kind, va, mstatus, token, entry)
# Returns to entry in the privilege of MPP, and comes back only through the
# trap. A fetch enters at its own address and meets a fault or the ecall
# placed at its target. A load or store enters the code page below, which
# ends in an ecall with the loaded value in a0.
  .text
  .globl probe_run
probe_run:
  addi  sp, sp, -112
  sd    ra, 0(sp)
  sd    s0, 8(sp)
  sd    s1, 16(sp)
  sd    s2, 24(sp)
  sd    s3, 32(sp)
  sd    s4, 40(sp)
  sd    s5, 48(sp)
  sd    s6, 56(sp)
  sd    s7, 64(sp)
  sd    s8, 72(sp)
  sd    s9, 80(sp)
  sd    s10, 88(sp)
  sd    s11, 96(sp)
  la    t0, probe_sp
  sd    sp, 0(t0)

  li    t1, PROBE_FIELDS
  csrc  mstatus, t1
  csrs  mstatus, a2
  csrw  mepc, a4
  mret

probe_done:
  la    t0, probe_sp
  sd    zero, 0(t0)
  ld    ra, 0(sp)
  ld    s0, 8(sp)
  ld    s1, 16(sp)
  ld    s2, 24(sp)
  ld    s3, 32(sp)
  ld    s4, 40(sp)
  ld    s5, 48(sp)
  ld    s6, 56(sp)
  ld    s7, 64(sp)
  ld    s8, 72(sp)
  ld    s9, 80(sp)
  ld    s10, 88(sp)
  ld    s11, 96(sp)
  addi  sp, sp, 112
  ret

# =============================================================================
# Trap
# =============================================================================
# The probe's a0 is kept as the return value. A trap outside a probe ends the
# run with exit code 7.
  .balign 4
trap_entry:
  li    t1, PROBE_FIELDS
  csrc  mstatus, t1

  la    t0, trap_record
  csrr  t1, mcause
  sd    t1, 0(t0)
  csrr  t1, mtval
  sd    t1, 8(t0)
  csrr  t1, mepc
  sd    t1, 16(t0)
  sd    a0, 24(t0)

  # Guest address and instruction of two-stage programs only, as the
  # registers trap without the hypervisor extension
  la    t1, two_stage
  ld    t1, 0(t1)
  beqz  t1, 2f
  csrr  t1, mtval2
  sd    t1, 32(t0)
  csrr  t1, mtinst
  sd    t1, 40(t0)
2:

  la    t0, probe_sp
  ld    sp, 0(t0)
  bnez  sp, 1f
  li    a0, 7
  j     exit
1:
  j     probe_done

# =============================================================================
# Code page
# =============================================================================
# Mapped at one address for S and another for U, and run translated
  .section .probe_page, "ax", @progbits
  .balign 4096
  .globl probe_page
probe_page:
  li    t2, 1
  beq   a0, t2, 1f
  sd    a3, 0(a1)
  li    a0, 0
  ecall
1:
  ld    a0, 0(a1)
  ecall

# =============================================================================
# Shared words
# =============================================================================
  .bss
  .balign 8
  .globl probe_sp
probe_sp:
  .zero 8
  .globl trap_record
trap_record:
  .zero 48

  .section .tohost, "aw", @progbits
  .balign 64
  .globl tohost
tohost:
  .dword 0
  .balign 64
  .globl fromhost
fromhost:
  .dword 0
