/* ============================================================================
 * spcsr.S
 * CSR write of sp at the head of a jump target
 * ============================================================================ */

#include "common.h"

  /* Every instruction is 32 bits wide, as at the addresses below */
  .option norvc

  /* The first two instructions sit at the reset address, so the stack delta
     is -32 when the jump target's csrw reads sp */
  .section .text.init, "ax", @progbits
  .globl _start
_start:
  addi  sp, sp, -32
  j     csr_site

  .balign 64
  .globl csr_site
csr_site:
  csrw  mscratch, sp
  addi  sp, sp, 32

  /* A hundred passes, enough for the uop cache to serve the first window */
  addi  s0, s0, 1
  li    t0, 100
  bgeu  s0, t0, finish
  j     _start

finish:
  program_exit

  program_data
