/* ============================================================================
 * lbvset.S
 * Replayed loops followed by a vsetvl and vector loads
 * ============================================================================ */

#include "common.h"

  /* One copy of the loop at 0x80000440 + 0x100 * index. Its head is at
     parcel 7 of the window at 0x6e, with a 32-bit instruction in parcels
     14 and 15 and the loop branch alone at parcel 0 of the next window,
     taken six times and then not. The path after the loop holds a vsetvl
     and vector loads. */
  .macro loop_copy index, next
  .org  0x440 + 0x100 * \index
copy_\index:
  li    s1, 7
  j     head_\index

  .org  0x46e + 0x100 * \index
head_\index:
  .option rvc
  c.swsp a1, 8(sp)
  c.addi a1, 1
  .option norvc
  xor   a4, a1, a0
  add   a5, a4, a1
  .option rvc
  c.mv  a6, a5
  .option norvc
  addi  s1, s1, -1
branch_\index:
  bnez  s1, head_\index

vset_\index:
  vsetvl t1, a0, a2
  vle32.v v1, (a3)
  vle32.v v2, (a3)
  vadd.vv v3, v1, v2
  vle32.v v4, (a3)
  j     \next
  .endm

  program_start

  li    s0, 8
  li    a0, 8
  li    a2, 0xd0
  la    a3, vector_data
  j     copy_0

  .option push
  loop_copy 0, copy_1
  loop_copy 1, copy_2
  loop_copy 2, copy_3
  loop_copy 3, copy_4
  loop_copy 4, copy_5
  loop_copy 5, copy_6
  loop_copy 6, copy_7
  loop_copy 7, copy_8
  loop_copy 8, copy_9
  loop_copy 9, copy_10
  loop_copy 10, copy_11
  loop_copy 11, copy_12
  loop_copy 12, copy_13
  loop_copy 13, copy_14
  loop_copy 14, copy_15
  loop_copy 15, chain_end

chain_end:
  addi  s0, s0, -1
  beqz  s0, chain_done
  j     copy_0
  .option pop

chain_done:
  program_exit

  /* The reference simulator never enters the handler. The back end jumps
     here as an interrupt would. */
  .balign 4
  .globl irq_vector
irq_vector:
  nop
  nop
  mret

  skip_handler
  program_data

  .data
  .balign 64
vector_data:
  .word 1, 2, 3, 4, 5, 6, 7, 8

  .globl loop_head
  .set  loop_head, head_0
  .globl loop_branch
  .set  loop_branch, branch_0
  .globl vector_load
  .set  vector_load, vset_0 + 4
