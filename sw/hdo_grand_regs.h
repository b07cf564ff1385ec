/* =============================================================================
 * hdo_grand_regs.h : ORBGRAND block register map for software
 * =============================================================================
 */

#ifndef HDO_GRAND_REGS_H
#define HDO_GRAND_REGS_H

/* -----------------------------------------------------------------------------
 * Register offsets (bytes)
 * -----------------------------------------------------------------------------
 */
#define HDG_ID_OFFSET                 0x000u
#define HDG_CONTROL_OFFSET            0x004u
#define HDG_STATUS_OFFSET             0x008u
#define HDG_CONFIG_OFFSET             0x00Cu
#define HDG_SLOT0_CTRL_OFFSET         0x010u
#define HDG_SLOT0_GEOM_OFFSET         0x014u
#define HDG_SLOT1_CTRL_OFFSET         0x020u
#define HDG_SLOT1_GEOM_OFFSET         0x024u
#define HDG_MEM_ADDR_OFFSET           0x030u
#define HDG_MEM_CMD_OFFSET            0x034u
#define HDG_MEM_STATUS_OFFSET         0x038u
#define HDG_MEM_DATA_OFFSET           0x040u
#define HDG_ECC_LOG_OFFSET            0x050u
#define HDG_ECC_CORRECTED_OFFSET      0x054u
#define HDG_ECC_UNCORRECTABLE_OFFSET  0x058u
#define HDG_JOBS_ADMITTED_OFFSET      0x060u
#define HDG_RESULTS_OFFSET            0x064u
#define HDG_ERRORS_OFFSET             0x068u
#define HDG_BEATS_DISCARDED_OFFSET    0x06Cu
#define HDG_IRQ_STATUS_OFFSET         0x070u
#define HDG_IRQ_ENABLE_OFFSET         0x074u

/* Slot registers by slot number (0 or 1) */
#define HDG_SLOT_CTRL_OFFSET(slot)    (0x010u + 0x010u * (slot))
#define HDG_SLOT_GEOM_OFFSET(slot)    (0x014u + 0x010u * (slot))

/* -----------------------------------------------------------------------------
 * Reset values
 * -----------------------------------------------------------------------------
 */
#define HDG_ID_RESET                  0x48444710u
#define HDG_CONFIG_RESET              0x0001FF00u

/* -----------------------------------------------------------------------------
 * Fields
 * -----------------------------------------------------------------------------
 */
/* CONTROL */
#define HDG_CONTROL_ABORT_SHIFT               0u
#define HDG_CONTROL_ABORT_MASK                0x00000001u

/* STATUS */
#define HDG_STATUS_JOBS_SHIFT                 0u
#define HDG_STATUS_JOBS_MASK                  0x00000003u
#define HDG_STATUS_ABORT_PENDING_SHIFT        2u
#define HDG_STATUS_ABORT_PENDING_MASK         0x00000004u
#define HDG_STATUS_SLOT0_GATHER_SHIFT         3u
#define HDG_STATUS_SLOT0_GATHER_MASK          0x00000008u
#define HDG_STATUS_SLOT1_GATHER_SHIFT         4u
#define HDG_STATUS_SLOT1_GATHER_MASK          0x00000010u

/* CONFIG */
#define HDG_CONFIG_SAT_LIMIT_SHIFT            8u
#define HDG_CONFIG_SAT_LIMIT_MASK             0x0001FF00u

/* SLOTx_CTRL */
#define HDG_SLOT_CTRL_ENABLE_SHIFT            0u
#define HDG_SLOT_CTRL_ENABLE_MASK             0x00000001u

/* SLOTx_GEOM (written only while the slot is disabled) */
#define HDG_SLOT_GEOM_N_SHIFT                 0u
#define HDG_SLOT_GEOM_N_MASK                  0x000001FFu
#define HDG_SLOT_GEOM_R_SHIFT                 16u
#define HDG_SLOT_GEOM_R_MASK                  0x003F0000u

/* MEM_ADDR */
#define HDG_MEM_ADDR_COLUMN_SHIFT             0u
#define HDG_MEM_ADDR_COLUMN_MASK              0x000000FFu
#define HDG_MEM_ADDR_SLOT_SHIFT               16u
#define HDG_MEM_ADDR_SLOT_MASK                0x00010000u

/* MEM_CMD (exactly one of WRITE and READ) */
#define HDG_MEM_CMD_WRITE_SHIFT               0u
#define HDG_MEM_CMD_WRITE_MASK                0x00000001u
#define HDG_MEM_CMD_READ_SHIFT                1u
#define HDG_MEM_CMD_READ_MASK                 0x00000002u

/* MEM_STATUS */
#define HDG_MEM_STATUS_CORRECTED_SHIFT        0u
#define HDG_MEM_STATUS_CORRECTED_MASK         0x00000001u
#define HDG_MEM_STATUS_UNCORRECTABLE_SHIFT    1u
#define HDG_MEM_STATUS_UNCORRECTABLE_MASK     0x00000002u

/* ECC_LOG (VALID is write 1 to clear) */
#define HDG_ECC_LOG_SYNDROME_SHIFT            0u
#define HDG_ECC_LOG_SYNDROME_MASK             0x0000007Fu
#define HDG_ECC_LOG_COLUMN_SHIFT              8u
#define HDG_ECC_LOG_COLUMN_MASK               0x0000FF00u
#define HDG_ECC_LOG_SLOT_SHIFT                16u
#define HDG_ECC_LOG_SLOT_MASK                 0x00010000u
#define HDG_ECC_LOG_UNCORRECTABLE_SHIFT       22u
#define HDG_ECC_LOG_UNCORRECTABLE_MASK        0x00400000u
#define HDG_ECC_LOG_VALID_SHIFT               31u
#define HDG_ECC_LOG_VALID_MASK                0x80000000u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define HDG_IRQ_RESULT_SHIFT                  0u
#define HDG_IRQ_RESULT_MASK                   0x00000001u
#define HDG_IRQ_ECC_CORRECTED_SHIFT           1u
#define HDG_IRQ_ECC_CORRECTED_MASK            0x00000002u
#define HDG_IRQ_ECC_UNCORRECTABLE_SHIFT       2u
#define HDG_IRQ_ECC_UNCORRECTABLE_MASK        0x00000004u
#define HDG_IRQ_JOB_ERROR_SHIFT               3u
#define HDG_IRQ_JOB_ERROR_MASK                0x00000008u
#define HDG_IRQ_ABORT_DONE_SHIFT              4u
#define HDG_IRQ_ABORT_DONE_MASK               0x00000010u

/* -----------------------------------------------------------------------------
 * Result status word (beat 0 of every result, 64 bits)
 * -----------------------------------------------------------------------------
 */
#define HDG_RESULT_TAG_SHIFT                  0u
#define HDG_RESULT_TAG_MASK                   0x00000000000000FFull
#define HDG_RESULT_SLOT_SHIFT                 8u
#define HDG_RESULT_SLOT_MASK                  0x0000000000000100ull
#define HDG_RESULT_OUTCOME_SHIFT              9u
#define HDG_RESULT_OUTCOME_MASK               0x0000000000000600ull
#define HDG_RESULT_CAUSE_SHIFT                11u
#define HDG_RESULT_CAUSE_MASK                 0x0000000000003800ull
#define HDG_RESULT_ABANDONED_SHIFT            14u
#define HDG_RESULT_ABANDONED_MASK             0x0000000000004000ull
#define HDG_RESULT_LW_SHIFT                   16u
#define HDG_RESULT_LW_MASK                    0x00000000007F0000ull
#define HDG_RESULT_HW_SHIFT                   24u
#define HDG_RESULT_HW_MASK                    0x000000001F000000ull
#define HDG_RESULT_SATURATED_SHIFT            32u
#define HDG_RESULT_SATURATED_MASK             0x000001FF00000000ull

/* OUTCOME values */
#define HDG_OUTCOME_DECODED                   0u
#define HDG_OUTCOME_ABANDONED                 1u
#define HDG_OUTCOME_SATURATED                 2u
#define HDG_OUTCOME_ERROR                     3u

/* CAUSE values */
#define HDG_CAUSE_NONE                        0u
#define HDG_CAUSE_ABORTED                     1u
#define HDG_CAUSE_LENGTH                      2u
#define HDG_CAUSE_CONFIG                      3u
#define HDG_CAUSE_CODE_MEM                    4u

#endif /* HDO_GRAND_REGS_H */
