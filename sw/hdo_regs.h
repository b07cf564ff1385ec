/* =============================================================================
 * hdo_regs.h : Hondo-OSD register map for software
 * =============================================================================
 */

#ifndef HDO_REGS_H
#define HDO_REGS_H

/* -----------------------------------------------------------------------------
 * Register offsets (bytes)
 * -----------------------------------------------------------------------------
 */
#define HDO_ID_OFFSET                 0x000u
#define HDO_CONTROL_OFFSET            0x004u
#define HDO_STATUS_OFFSET             0x008u
#define HDO_CONFIG_OFFSET             0x00Cu
#define HDO_SLOT0_CTRL_OFFSET         0x010u
#define HDO_SLOT0_GEOM_OFFSET         0x014u
#define HDO_SLOT0_BASE_OFFSET         0x018u
#define HDO_SLOT1_CTRL_OFFSET         0x020u
#define HDO_SLOT1_GEOM_OFFSET         0x024u
#define HDO_SLOT1_BASE_OFFSET         0x028u
#define HDO_MEM_ADDR_OFFSET           0x030u
#define HDO_MEM_CMD_OFFSET            0x034u
#define HDO_MEM_STATUS_OFFSET         0x038u
#define HDO_MEM_DATA0_OFFSET          0x040u
#define HDO_MEM_DATA1_OFFSET          0x044u
#define HDO_MEM_DATA2_OFFSET          0x048u
#define HDO_MEM_DATA3_OFFSET          0x04Cu
#define HDO_ECC_LOG_OFFSET            0x050u
#define HDO_ECC_CORRECTED_OFFSET      0x054u
#define HDO_ECC_UNCORRECTABLE_OFFSET  0x058u
#define HDO_JOBS_ADMITTED_OFFSET      0x060u
#define HDO_RESULTS_OFFSET            0x064u
#define HDO_ERRORS_OFFSET             0x068u
#define HDO_BEATS_DISCARDED_OFFSET    0x06Cu
#define HDO_IRQ_STATUS_OFFSET         0x070u
#define HDO_IRQ_ENABLE_OFFSET         0x074u

/* Slot registers by slot number (0 or 1) and MEM_DATA words by index (0 to 3) */
#define HDO_SLOT_CTRL_OFFSET(slot)    (0x010u + 0x010u * (slot))
#define HDO_SLOT_GEOM_OFFSET(slot)    (0x014u + 0x010u * (slot))
#define HDO_SLOT_BASE_OFFSET(slot)    (0x018u + 0x010u * (slot))
#define HDO_MEM_DATA_OFFSET(word)     (0x040u + 0x004u * (word))

/* -----------------------------------------------------------------------------
 * Reset values
 * -----------------------------------------------------------------------------
 */
#define HDO_ID_RESET                  0x48444F10u
#define HDO_CONFIG_RESET              0x0000FF05u

/* -----------------------------------------------------------------------------
 * Fields
 * -----------------------------------------------------------------------------
 */
/* CONTROL */
#define HDO_CONTROL_ABORT_SHIFT               0u
#define HDO_CONTROL_ABORT_MASK                0x00000001u

/* STATUS */
#define HDO_STATUS_JOBS_SHIFT                 0u
#define HDO_STATUS_JOBS_MASK                  0x00000003u
#define HDO_STATUS_ABORT_PENDING_SHIFT        2u
#define HDO_STATUS_ABORT_PENDING_MASK         0x00000004u
#define HDO_STATUS_SLOT0_LOAD_SHIFT           3u
#define HDO_STATUS_SLOT0_LOAD_MASK            0x00000008u
#define HDO_STATUS_SLOT1_LOAD_SHIFT           4u
#define HDO_STATUS_SLOT1_LOAD_MASK            0x00000010u

/* CONFIG (MAG_BITS accepts 3, 4 and 5) */
#define HDO_CONFIG_MAG_BITS_SHIFT             0u
#define HDO_CONFIG_MAG_BITS_MASK              0x00000007u
#define HDO_CONFIG_SAT_LIMIT_SHIFT            8u
#define HDO_CONFIG_SAT_LIMIT_MASK             0x0000FF00u

/* SLOTx_CTRL */
#define HDO_SLOT_CTRL_ENABLE_SHIFT            0u
#define HDO_SLOT_CTRL_ENABLE_MASK             0x00000001u

/* SLOTx_GEOM */
#define HDO_SLOT_GEOM_N_SHIFT                 0u
#define HDO_SLOT_GEOM_N_MASK                  0x000000FFu
#define HDO_SLOT_GEOM_K_SHIFT                 8u
#define HDO_SLOT_GEOM_K_MASK                  0x00007F00u
#define HDO_SLOT_GEOM_D_SHIFT                 16u
#define HDO_SLOT_GEOM_D_MASK                  0x00FF0000u

/* SLOTx_BASE (bits [1:0] read as zero) */
#define HDO_SLOT_BASE_BASE_SHIFT              0u
#define HDO_SLOT_BASE_BASE_MASK               0x000003FFu

/* MEM_ADDR */
#define HDO_MEM_ADDR_ADDRESS_SHIFT            0u
#define HDO_MEM_ADDR_ADDRESS_MASK             0x000003FFu
#define HDO_MEM_ADDR_MEMORY_SHIFT             16u
#define HDO_MEM_ADDR_MEMORY_MASK              0x00030000u

/* MEM_ADDR.MEMORY and ECC_LOG.MEMORY values */
#define HDO_MEMORY_SLOT0                      0u
#define HDO_MEMORY_SLOT1                      1u
#define HDO_MEMORY_PATTERN                    2u

/* MEM_CMD (exactly one of WRITE and READ) */
#define HDO_MEM_CMD_WRITE_SHIFT               0u
#define HDO_MEM_CMD_WRITE_MASK                0x00000001u
#define HDO_MEM_CMD_READ_SHIFT                1u
#define HDO_MEM_CMD_READ_MASK                 0x00000002u

/* MEM_STATUS */
#define HDO_MEM_STATUS_CORRECTED_SHIFT        0u
#define HDO_MEM_STATUS_CORRECTED_MASK         0x00000001u
#define HDO_MEM_STATUS_UNCORRECTABLE_SHIFT    1u
#define HDO_MEM_STATUS_UNCORRECTABLE_MASK     0x00000002u

/* MEM_DATAq of a pattern word: lane q in bits [23:0] */
#define HDO_MEM_DATA_PATTERN_SHIFT            0u
#define HDO_MEM_DATA_PATTERN_MASK             0x00FFFFFFu

/* ECC_LOG (VALID is write 1 to clear) */
#define HDO_ECC_LOG_SYNDROME_SHIFT            0u
#define HDO_ECC_LOG_SYNDROME_MASK             0x000001FFu
#define HDO_ECC_LOG_ADDRESS_SHIFT             10u
#define HDO_ECC_LOG_ADDRESS_MASK              0x000FFC00u
#define HDO_ECC_LOG_MEMORY_SHIFT              20u
#define HDO_ECC_LOG_MEMORY_MASK               0x00300000u
#define HDO_ECC_LOG_UNCORRECTABLE_SHIFT       22u
#define HDO_ECC_LOG_UNCORRECTABLE_MASK        0x00400000u
#define HDO_ECC_LOG_VALID_SHIFT               31u
#define HDO_ECC_LOG_VALID_MASK                0x80000000u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define HDO_IRQ_RESULT_SHIFT                  0u
#define HDO_IRQ_RESULT_MASK                   0x00000001u
#define HDO_IRQ_ECC_CORRECTED_SHIFT           1u
#define HDO_IRQ_ECC_CORRECTED_MASK            0x00000002u
#define HDO_IRQ_ECC_UNCORRECTABLE_SHIFT       2u
#define HDO_IRQ_ECC_UNCORRECTABLE_MASK        0x00000004u
#define HDO_IRQ_JOB_ERROR_SHIFT               3u
#define HDO_IRQ_JOB_ERROR_MASK                0x00000008u
#define HDO_IRQ_ABORT_DONE_SHIFT              4u
#define HDO_IRQ_ABORT_DONE_MASK               0x00000010u

#endif /* HDO_REGS_H */
