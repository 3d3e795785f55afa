/* ============================================================================
 * illegal.S
 * Illegal encodings of 16, 32 and reserved longer lengths
 * ============================================================================ */

#include "common.h"

  program_start

  /* 16 bits: zero, c.addi4spn with zero immediate, reserved quadrant 0,
     c.addiw x0, c.lwsp x0, c.jr x0, c.subw/addw reserved forms */
  .2byte 0x0000
  .2byte 0x0004
  .2byte 0x8000
  .2byte 0x2001
  .2byte 0x4002
  .2byte 0x8002
  .2byte 0x9c41
  .2byte 0x6001
  nop

  /* 32 bits: custom opcodes, bad funct fields, reserved widths */
  .4byte 0x0000000b
  .4byte 0x0000702b
  .4byte 0x00007003
  .4byte 0x00004023
  .4byte 0x04000033
  .4byte 0x40001033
  .4byte 0x0000a063
  .4byte 0x00001067
  .4byte 0x00004073
  .4byte 0x00001007
  .4byte 0x0000200f
  .4byte 0xffffffff
  addi  a0, a0, 1

  /* 48 and 64-bit reserved lengths, taken as 32 bits */
  .4byte 0x0000001f
  .4byte 0x0000003f
  .4byte 0x0000007f
  addi  a0, a0, 2

  program_exit
  skip_handler
  program_data
