/* Tioga-OBT registers, as byte offsets from the block's APB base. */
#ifndef TIO_REGS_H
#define TIO_REGS_H

/* Sizes */
#define TIO_NUM_CORES 8u
#define TIO_NUM_SLOTS 512u
#define TIO_NUM_KSETS 8u
#define TIO_NUM_TAPS 5u
#define TIO_J_MAX 4u
#define TIO_PRIO_MAX 3u
#define TIO_CREDIT_MAX 0xFFFFu

/* Global registers */
#define TIO_ID 0x0000u
#define TIO_STATUS 0x0004u
#define TIO_ERROR 0x0008u
#define TIO_UNMAPPED 0x0010u
#define TIO_SPLITS 0x0014u
#define TIO_MAP_CMD 0x0020u
#define TIO_KW01 0x0040u
#define TIO_KW23 0x0044u
#define TIO_KW4 0x0048u
#define TIO_KCMD 0x004Cu

#define TIO_ID_VALUE 0x54494F01u

/* Kernel set readback, k = 0 to 7 */
#define TIO_KSET_BASE 0x0100u
#define TIO_KSET_STRIDE 0x10u
#define TIO_KSET_W01(k) (TIO_KSET_BASE + TIO_KSET_STRIDE * (unsigned)(k) + 0x0u)
#define TIO_KSET_W23(k) (TIO_KSET_BASE + TIO_KSET_STRIDE * (unsigned)(k) + 0x4u)
#define TIO_KSET_W4(k) (TIO_KSET_BASE + TIO_KSET_STRIDE * (unsigned)(k) + 0x8u)

/* Per-core registers, c = 0 to 7 */
#define TIO_CORE_BASE 0x0200u
#define TIO_CORE_STRIDE 0x20u
#define TIO_CORE_REG(c, offset) (TIO_CORE_BASE + TIO_CORE_STRIDE * (unsigned)(c) + (offset))
#define TIO_INTEREST(c) TIO_CORE_REG(c, 0x00u)
#define TIO_CFG(c) TIO_CORE_REG(c, 0x04u)
#define TIO_THRESHOLD(c) TIO_CORE_REG(c, 0x08u)
#define TIO_CREDIT(c) TIO_CORE_REG(c, 0x0Cu)
#define TIO_DROPS(c) TIO_CORE_REG(c, 0x10u)
#define TIO_CONFLATIONS(c) TIO_CORE_REG(c, 0x14u)

/* Per-slot windows, s = 0 to 511 */
#define TIO_SUB_BASE 0x0800u
#define TIO_RMAP_BASE 0x1000u
#define TIO_SUB(s) (TIO_SUB_BASE + 4u * (unsigned)(s))
#define TIO_RMAP(s) (TIO_RMAP_BASE + 4u * (unsigned)(s))

/* Field helpers */
#define TIO_FIELD_SET(field, value) (((unsigned)(value) << field##_SHIFT) & field##_MASK)
#define TIO_FIELD_GET(field, word) (((unsigned)(word) & field##_MASK) >> field##_SHIFT)

/* STATUS */
#define TIO_STATUS_INIT_SHIFT 0u
#define TIO_STATUS_INIT_MASK 0x00000001u
#define TIO_STATUS_MAP_BUSY_SHIFT 1u
#define TIO_STATUS_MAP_BUSY_MASK 0x00000002u

/* ERROR, write 1 to clear */
#define TIO_ERROR_CREDIT_OVF_SHIFT 0u
#define TIO_ERROR_CREDIT_OVF_MASK 0x000000FFu

/* MAP_CMD */
#define TIO_MAP_CMD_INSTR_SHIFT 0u
#define TIO_MAP_CMD_INSTR_MASK 0x00000FFFu
#define TIO_MAP_CMD_SLOT_SHIFT 16u
#define TIO_MAP_CMD_SLOT_MASK 0x01FF0000u
#define TIO_MAP_CMD_KSET_SHIFT 28u
#define TIO_MAP_CMD_KSET_MASK 0x70000000u
#define TIO_MAP_CMD_MAP_SHIFT 31u
#define TIO_MAP_CMD_MAP_MASK 0x80000000u

/* KW01, KW23, KW4 and the KSET readback words, 12-bit two's complement */
#define TIO_KW01_W0_SHIFT 0u
#define TIO_KW01_W0_MASK 0x00000FFFu
#define TIO_KW01_W1_SHIFT 16u
#define TIO_KW01_W1_MASK 0x0FFF0000u
#define TIO_KW23_W2_SHIFT 0u
#define TIO_KW23_W2_MASK 0x00000FFFu
#define TIO_KW23_W3_SHIFT 16u
#define TIO_KW23_W3_MASK 0x0FFF0000u
#define TIO_KW4_W4_SHIFT 0u
#define TIO_KW4_W4_MASK 0x00000FFFu

/* KCMD */
#define TIO_KCMD_KSET_SHIFT 0u
#define TIO_KCMD_KSET_MASK 0x00000007u

/* CFG */
#define TIO_CFG_J_SHIFT 0u
#define TIO_CFG_J_MASK 0x00000007u
#define TIO_CFG_PRIO_SHIFT 4u
#define TIO_CFG_PRIO_MASK 0x00000030u

/* CREDIT */
#define TIO_CREDIT_N_SHIFT 0u
#define TIO_CREDIT_N_MASK 0x0000FFFFu

/* SUB */
#define TIO_SUB_CORES_SHIFT 0u
#define TIO_SUB_CORES_MASK 0x000000FFu

/* RMAP */
#define TIO_RMAP_INSTR_SHIFT 0u
#define TIO_RMAP_INSTR_MASK 0x00000FFFu
#define TIO_RMAP_KSET_SHIFT 16u
#define TIO_RMAP_KSET_MASK 0x00070000u
#define TIO_RMAP_VALID_SHIFT 31u
#define TIO_RMAP_VALID_MASK 0x80000000u

#endif /* TIO_REGS_H */
