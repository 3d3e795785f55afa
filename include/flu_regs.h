/* ============================================================================
 * flu_regs.h
 * Fluela-IFU configuration register map
 * ============================================================================
 */

#ifndef FLU_REGS_H
#define FLU_REGS_H

/* ----------------------------------------------------------------------------
 * Addresses
 * ----------------------------------------------------------------------------
 */

#define FLU_CFG_DISABLE                 0x000u
#define FLU_CFG_FUSE_DISABLE            0x004u
#define FLU_CFG_STATUS                  0x008u
#define FLU_CFG_ID                      0x00Cu

/* ----------------------------------------------------------------------------
 * FLU_CFG_DISABLE (read-write, reset 0x00000000)
 * ----------------------------------------------------------------------------
 */

#define FLU_DISABLE_L0_BTB              (1u << 0)
#define FLU_DISABLE_TAGE                (1u << 1)
#define FLU_DISABLE_IND                 (1u << 2)
#define FLU_DISABLE_RAS                 (1u << 3)
#define FLU_DISABLE_UOP_CACHE           (1u << 4)
#define FLU_DISABLE_LOOP_BUFFER         (1u << 5)
#define FLU_DISABLE_FUSION              (1u << 6)
#define FLU_DISABLE_SP_TRACKER          (1u << 7)
#define FLU_DISABLE_PREFETCH            (1u << 8)
#define FLU_DISABLE_MASK                0x000001FFu

/* ----------------------------------------------------------------------------
 * FLU_CFG_FUSE_DISABLE (read-write, reset 0x00000000)
 * ----------------------------------------------------------------------------
 */

#define FLU_FUSE_DISABLE_LUI_ADDI       (1u << 0)
#define FLU_FUSE_DISABLE_AUIPC_ADDI     (1u << 1)
#define FLU_FUSE_DISABLE_AUIPC_JALR     (1u << 2)
#define FLU_FUSE_DISABLE_AUIPC_LD       (1u << 3)
#define FLU_FUSE_DISABLE_SLLI_SRLI      (1u << 4)
#define FLU_FUSE_DISABLE_SLLI_ADD       (1u << 5)
#define FLU_FUSE_DISABLE_ADD_LD         (1u << 6)
#define FLU_FUSE_DISABLE_MASK           0x0000007Fu

/* ----------------------------------------------------------------------------
 * FLU_CFG_STATUS (read-only)
 * ----------------------------------------------------------------------------
 */

#define FLU_STATUS_STARTED              (1u << 0)
#define FLU_STATUS_BP_READY             (1u << 1)

/* ----------------------------------------------------------------------------
 * FLU_CFG_ID (read-only)
 * ----------------------------------------------------------------------------
 */

#define FLU_ID_VALUE                    0x464C5501u

#endif
