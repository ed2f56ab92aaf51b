/* ============================================================================
 * link.ld : probe program layout at the RAM base
 * ============================================================================ */

OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text   : { *(.text.init) *(.text .text.*) }
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) }
  .data   : { *(.data .data.* .sdata .sdata.*) }
  .tohost : ALIGN(64) { *(.tohost) }
  .bss    : { *(.bss .bss.* .sbss .sbss.* COMMON) }

  . = ALIGN(16);
  . += 0x4000;
  stack_top = .;

  /* Must match the code page of spike_gen */
  . = 0x80700000;
  .probe_page : { *(.probe_page) }

  /* Results, dumped by the simulator at exit */
  . = 0x80800000;
  .signature : { begin_signature = .; *(.signature) end_signature = .; }

  /* Must match the table base of spike_gen */
  . = 0x81000000;
  .pagetables : { *(.pagetables) }
}
