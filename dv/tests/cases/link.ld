/* ============================================================================
 * link.ld
 * Memory layout of the test programs
 * ============================================================================ */

OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text.init : { *(.text.init) }
  .text      : { *(.text) }

  . = ALIGN(0x1000);
  .tohost    : { *(.tohost) }
  .data      : { *(.data) *(.sdata) *(.bss) }

  /* Code whose address differs from .text.aliasb in bits 15 and 24 */
  . = 0x80004000;
  .text.aliasa : { *(.text.aliasa) }

  /* Nine lines of one I-cache set, 4 KiB apart */
  . = 0x80005000;
  .text.sets : { *(.text.sets) }

  /* Code run under translation, placed by physical address */
  . = 0x80010000;
  .text.page0 : { *(.text.page0) }
  . = 0x80011000;
  .text.page1 : { *(.text.page1) }
  . = 0x80012000;
  .text.page2 : { *(.text.page2) }

  /* Page tables, 4 KiB each */
  . = 0x80020000;
  .pagetable : { *(.pagetable) }

  . = 0x80030000;
  .stack     : { *(.stack) }

  . = 0x8100C000;
  .text.aliasb : { *(.text.aliasb) }

  /* Code between two lines that the testbench answers with SLVERR */
  . = 0x40000000;
  .text.edge : { *(.text.edge) }

  /* Code that ends at the top of the 48-bit physical space */
  . = 0xFFFFFFFFFFC0;
  .text.top : { *(.text.top) }
}
