/* ============================================================================
 * strfence.S
 * Straddling branch target beside a full I-cache set
 * ============================================================================ */

#include "common.h"

#define PASSES 200

  .option norelax

  program_start

  li    x5, 1
  li    x6, 0
  li    x9, 0
  li    x10, PASSES
  li    s4, 0x2545f491
  j     fence_site

  skip_handler

  .org 0x100
done:
  program_exit

  .option push
  .option norvc

  /* Alternate passes through the seven lines take the fence.i and the
     branch to the straddling jal, which is taken at random. Its
     fall-through leads into a ninth line of set 0 and back. */
  .org 0x1f00
  .globl pass_tail
pass_tail:
  addi  x9, x9, 1
  bne   x5, x6, fence_site
  .globl branch_site
branch_site:
  bne   x7, x0, straddle_target
  addi  x11, x11, 1
  addi  x12, x12, 1
  addi  x13, x13, 1
  addi  x14, x14, 1
  addi  x15, x15, 1
  addi  x16, x16, 1
  addi  x17, x17, 1
  addi  x18, x18, 1
  addi  x19, x19, 1
  jal   x0, far_line

  /* The jal straddles into line 0x80002000, of set 0 */
  .org 0x1ffa
  .globl fence_site
fence_site:
  fence.i
  .globl straddle_target
straddle_target:
  jal   x0, set_line_0

  /* Seven more lines of set 0 */
  .org 0x3000
set_line_0:
  xori  x5, x5, 1
  addi  x21, x21, 1
  addi  x22, x22, 1
  addi  x23, x23, 1
  jal   x0, set_line_1
  .org 0x4000
set_line_1:
  slli  t3, s4, 13
  xor   s4, s4, t3
  srli  t3, s4, 7
  xor   s4, s4, t3
  jal   x0, set_line_2
  .org 0x5000
set_line_2:
  slli  t3, s4, 17
  xor   s4, s4, t3
  andi  x7, s4, 1
  addi  x24, x24, 1
  jal   x0, set_line_3
  .org 0x6000
set_line_3:
  addi  x21, x21, 1
  addi  x22, x22, 1
  addi  x23, x23, 1
  addi  x24, x24, 1
  jal   x0, set_line_4
  .org 0x7000
set_line_4:
  addi  x21, x21, 1
  addi  x22, x22, 1
  addi  x23, x23, 1
  addi  x24, x24, 1
  jal   x0, set_line_5
  .org 0x8000
set_line_5:
  addi  x21, x21, 1
  addi  x22, x22, 1
  addi  x23, x23, 1
  addi  x24, x24, 1
  jal   x0, set_line_6
  .org 0x9000
set_line_6:
  bgeu  x9, x10, 1f
  addi  x21, x21, 1
  addi  x22, x22, 1
  addi  x23, x23, 1
  jal   x0, pass_tail
1:
  jal   x0, done

  .org 0xb000
  .globl far_line
far_line:
  addi  x20, x20, 1
  slli  t3, s4, 13
  xor   s4, s4, t3
  srli  t3, s4, 7
  xor   s4, s4, t3
  slli  t3, s4, 17
  xor   s4, s4, t3
  andi  x7, s4, 1
  jal   x0, pass_tail

  .option pop

  program_data
