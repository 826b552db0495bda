#ifndef WBL_REGS_H
#define WBL_REGS_H

/* Warbler-L2 register map (APB4, 32-bit registers, 4 KB window) */

#define WBL_ID_VALUE                  0x57424C32u
#define WBL_VERSION_VALUE             0x00010000u
#define WBL_NUM_SM                    16u
#define WBL_NUM_SLICE                 8u
#define WBL_NUM_TENANT                8u
#define WBL_FAULT_QUEUE_DEPTH         32u

/* global registers */
#define WBL_ID                        0x000u
#define WBL_VERSION                   0x004u
#define WBL_PARAMS                    0x008u
#define WBL_TAG_BASE_LO               0x010u
#define WBL_TAG_BASE_HI               0x014u
#define WBL_ERR_STATUS                0x020u
#define WBL_ERR_ADDR_LO               0x024u
#define WBL_ERR_ADDR_HI               0x028u
#define WBL_FAULT_PENDING             0x030u
#define WBL_APPLY                     0x040u
#define WBL_APPLY_DONE                0x044u
#define WBL_MAINT_CMD                 0x100u
#define WBL_MAINT_BASE_LO             0x104u
#define WBL_MAINT_BASE_HI             0x108u
#define WBL_MAINT_LIMIT_LO            0x10Cu
#define WBL_MAINT_LIMIT_HI            0x110u
#define WBL_MAINT_START               0x114u
#define WBL_MAINT_DONE                0x118u

/* PARAMS */
#define WBL_PARAMS_SMS_SHIFT          0u
#define WBL_PARAMS_SMS_MASK           0x000000FFu
#define WBL_PARAMS_SLICES_SHIFT       8u
#define WBL_PARAMS_SLICES_MASK        0x0000FF00u
#define WBL_PARAMS_TENANTS_SHIFT      16u
#define WBL_PARAMS_TENANTS_MASK       0x00FF0000u
#define WBL_PARAMS_FQ_DEPTH_SHIFT     24u
#define WBL_PARAMS_FQ_DEPTH_MASK      0xFF000000u

/* TAG_BASE: 37-bit channel-local byte address, 64-byte aligned */
#define WBL_TAG_BASE_LO_MASK          0xFFFFFFC0u
#define WBL_TAG_BASE_HI_MASK          0x0000001Fu

/* ERR_STATUS */
#define WBL_ERR_STATUS_VALID          0x00000001u /* write 1 to clear */
#define WBL_ERR_STATUS_MULTIPLE       0x00000002u /* write 1 to clear */
#define WBL_ERR_STATUS_SLICE_SHIFT    4u
#define WBL_ERR_STATUS_SLICE_MASK     0x00000070u
#define WBL_ERR_ADDR_HI_MASK          0x0000001Fu

/* FAULT_PENDING: bit t set while the fault queue of tenant t is not empty */
#define WBL_FAULT_PENDING_MASK        0x000000FFu

/* APPLY: write 1 to bit t to apply tenant t's shadows, reads 1 while that apply runs */
#define WBL_APPLY_MASK                0x000000FFu
#define WBL_APPLY_BIT(t)              (1u << (t))
/* APPLY_DONE: bit t set when tenant t's apply has completed, write 1 to clear */
#define WBL_APPLY_DONE_MASK           0x000000FFu

/* MAINT_CMD */
#define WBL_MAINT_CMD_OP_SHIFT        0u
#define WBL_MAINT_CMD_OP_MASK         0x00000001u
#define WBL_MAINT_OP_FLUSH            0u
#define WBL_MAINT_OP_INVALIDATE       1u
#define WBL_MAINT_CMD_SELECT_SHIFT    4u
#define WBL_MAINT_CMD_SELECT_MASK     0x00000030u
#define WBL_MAINT_SELECT_ALL          0u
#define WBL_MAINT_SELECT_TENANT       1u
#define WBL_MAINT_SELECT_RANGE        2u
#define WBL_MAINT_CMD_TENANT_SHIFT    8u
#define WBL_MAINT_CMD_TENANT_MASK     0x00000700u
#define WBL_MAINT_CMD_WEIGHT_SHIFT    16u
#define WBL_MAINT_CMD_WEIGHT_MASK     0x00FF0000u
#define WBL_MAINT_CMD_RESET           0x00100000u
/* MAINT_BASE and MAINT_LIMIT: line addresses, byte address bits 39:7 */
#define WBL_MAINT_LINE_LO_MASK        0xFFFFFF80u
#define WBL_MAINT_LINE_HI_MASK        0x000000FFu
/* MAINT_START: write 1 to start, reads 1 while the command runs */
#define WBL_MAINT_START_BUSY          0x00000001u
/* MAINT_DONE: set when the command has completed, write 1 to clear */
#define WBL_MAINT_DONE_BIT            0x00000001u

/* per-tenant block */
#define WBL_TENANT_BASE               0x400u
#define WBL_TENANT_STRIDE             0x080u
#define WBL_TENANT_REG(t, off)        (WBL_TENANT_BASE + (t) * WBL_TENANT_STRIDE + (off))

#define WBL_T_CHECK_MODE              0x00u
#define WBL_T_SYS_BASE_LO             0x08u
#define WBL_T_SYS_BASE_HI             0x0Cu
#define WBL_T_SYS_LIMIT_LO            0x10u
#define WBL_T_SYS_LIMIT_HI            0x14u
#define WBL_T_WAY_MASK                0x20u
#define WBL_T_WEIGHT                  0x24u
#define WBL_T_QUOTA                   0x28u
#define WBL_T_HIT_LO                  0x30u
#define WBL_T_HIT_HI                  0x34u
#define WBL_T_MISS_LO                 0x38u
#define WBL_T_MISS_HI                 0x3Cu
#define WBL_T_FAULT_LO                0x40u
#define WBL_T_FAULT_HI                0x44u
#define WBL_T_FQ_STATUS               0x50u
#define WBL_T_FQ_OVERFLOW             0x54u
#define WBL_T_FQ_HEAD_ADDR_LO         0x58u
#define WBL_T_FQ_HEAD_ADDR_HI         0x5Cu
#define WBL_T_FQ_HEAD_INFO            0x60u
#define WBL_T_FQ_POP                  0x64u
#define WBL_T_SHADOW_WAY_MASK         0x70u
#define WBL_T_SHADOW_WEIGHT           0x74u
#define WBL_T_SHADOW_QUOTA            0x78u

/* CHECK_MODE (value 3 is reserved; writing it leaves the mode unchanged) */
#define WBL_CHECK_MODE_MASK           0x00000003u
#define WBL_CHECK_MODE_OFF            0u
#define WBL_CHECK_MODE_SYNC           1u
#define WBL_CHECK_MODE_ASYNC          2u

/* SYS_BASE / SYS_LIMIT: 40-bit byte address held as a 128-byte line address, inclusive */
#define WBL_SYS_LO_MASK               0xFFFFFF80u
#define WBL_SYS_HI_MASK               0x000000FFu

/* WAY_MASK, WEIGHT, QUOTA (read-only active values) and their shadows */
#define WBL_WAY_MASK_MASK             0x0000FFFFu
#define WBL_WEIGHT_MASK               0x000000FFu /* 0 is stored as 1 */
#define WBL_QUOTA_MASK                0x0000007Fu /* clamped to 4..68 */
#define WBL_QUOTA_MIN                 4u
#define WBL_QUOTA_MAX                 68u

/* FQ_STATUS, FQ_OVERFLOW */
#define WBL_FQ_STATUS_COUNT_MASK      0x0000003Fu
#define WBL_FQ_OVERFLOW_MASK          0x0000FFFFu /* saturating; any write clears */

/* FQ_HEAD_ADDR_HI: byte address bits 39:32 */
#define WBL_FQ_HEAD_ADDR_HI_MASK      0x000000FFu

/* FQ_HEAD_INFO */
#define WBL_FQ_INFO_SM_SHIFT          0u
#define WBL_FQ_INFO_SM_MASK           0x0000000Fu
#define WBL_FQ_INFO_VALID             0x00000080u
#define WBL_FQ_INFO_WARP_SHIFT        8u
#define WBL_FQ_INFO_WARP_MASK         0x00003F00u
#define WBL_FQ_INFO_SCOPE_SHIFT       16u
#define WBL_FQ_INFO_SCOPE_MASK        0x00030000u
#define WBL_FQ_INFO_PTAG_SHIFT        20u
#define WBL_FQ_INFO_PTAG_MASK         0x00F00000u
#define WBL_FQ_INFO_ATAG_SHIFT        24u
#define WBL_FQ_INFO_ATAG_MASK         0x0F000000u
#define WBL_FQ_INFO_OP_SHIFT          28u
#define WBL_FQ_INFO_OP_MASK           0x70000000u
#define WBL_FQ_INFO_ASYNC             0x80000000u

/* scope and op encodings in fault records */
#define WBL_SCOPE_CTA                 0u
#define WBL_SCOPE_GPU                 1u
#define WBL_SCOPE_SYS                 2u
#define WBL_OP_LOAD                   0u
#define WBL_OP_STORE                  1u
#define WBL_OP_ATOMIC                 2u
#define WBL_OP_TAG_STORE              3u

#endif
