/* =============================================================================
 * hdo_comb_regs.h : combining buffer register map for software
 * =============================================================================
 */

#ifndef HDO_COMB_REGS_H
#define HDO_COMB_REGS_H

/* -----------------------------------------------------------------------------
 * Register offsets (bytes)
 * -----------------------------------------------------------------------------
 */
#define HDC_ID_OFFSET                 0x000u
#define HDC_STATUS_OFFSET             0x004u
#define HDC_RELEASE_OFFSET            0x008u
#define HDC_QTHRESH0_OFFSET           0x010u
#define HDC_QTHRESH1_OFFSET           0x014u
#define HDC_QLEVEL0_OFFSET            0x018u
#define HDC_QLEVEL1_OFFSET            0x01Cu
#define HDC_IRQ_STATUS_OFFSET         0x020u
#define HDC_IRQ_ENABLE_OFFSET         0x024u
#define HDC_PARITY_LOG_OFFSET         0x030u
#define HDC_PACKETS_OFFSET            0x040u
#define HDC_COMBINED_OFFSET           0x044u
#define HDC_PARITY_EVENTS_OFFSET      0x048u
#define HDC_FRAME_EVENTS_OFFSET       0x04Cu
#define HDC_MISMATCH_EVENTS_OFFSET    0x050u
#define HDC_NO_COPY_EVENTS_OFFSET     0x054u
#define HDC_BEATS_PASSED_OFFSET       0x058u
#define HDC_ENTRY0_OFFSET             0x080u

/* Entry of a process (0 to 15) */
#define HDC_ENTRY_OFFSET(proc)        (0x080u + 0x004u * (proc))

/* -----------------------------------------------------------------------------
 * Reset values
 * -----------------------------------------------------------------------------
 */
#define HDC_ID_RESET                  0x48444310u
#define HDC_QTHRESH0_RESET            0x0F0B0704u
#define HDC_QTHRESH1_RESET            0x002B1D15u
#define HDC_QLEVEL0_RESET             0x0C080501u
#define HDC_QLEVEL1_RESET             0x32211911u

/* -----------------------------------------------------------------------------
 * Fields
 * -----------------------------------------------------------------------------
 */
/* STATUS */
#define HDC_STATUS_IN_FLIGHT_SHIFT            0u
#define HDC_STATUS_IN_FLIGHT_MASK             0x0000000Fu
#define HDC_STATUS_VALID_SHIFT                8u
#define HDC_STATUS_VALID_MASK                 0x00001F00u

/* RELEASE (write only; takes effect with PSTRB[0] set) */
#define HDC_RELEASE_PROCESS_SHIFT             0u
#define HDC_RELEASE_PROCESS_MASK              0x0000000Fu
#define HDC_RELEASE_ALL_SHIFT                 8u
#define HDC_RELEASE_ALL_MASK                  0x00000100u

/* QTHRESHx and QLEVELx: one 7-bit field a byte, refused while in use */
#define HDC_TABLE_FIELD_SHIFT(index)          (8u * (index))
#define HDC_TABLE_FIELD_MASK(index)           (0x0000007Fu << (8u * (index)))

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define HDC_IRQ_PARITY_SHIFT                  0u
#define HDC_IRQ_PARITY_MASK                   0x00000001u
#define HDC_IRQ_FRAME_SHIFT                   1u
#define HDC_IRQ_FRAME_MASK                    0x00000002u
#define HDC_IRQ_MISMATCH_SHIFT                2u
#define HDC_IRQ_MISMATCH_MASK                 0x00000004u
#define HDC_IRQ_NO_COPY_SHIFT                 3u
#define HDC_IRQ_NO_COPY_MASK                  0x00000008u

/* PARITY_LOG (VALID is write 1 to clear) */
#define HDC_PARITY_LOG_PROCESS_SHIFT          0u
#define HDC_PARITY_LOG_PROCESS_MASK           0x0000000Fu
#define HDC_PARITY_LOG_BEAT_SHIFT             8u
#define HDC_PARITY_LOG_BEAT_MASK              0x00001F00u
#define HDC_PARITY_LOG_HALF_SHIFT             16u
#define HDC_PARITY_LOG_HALF_MASK              0x00010000u
#define HDC_PARITY_LOG_VALID_SHIFT            31u
#define HDC_PARITY_LOG_VALID_MASK             0x80000000u

/* ENTRYx (reads zero while invalid) */
#define HDC_ENTRY_VALID_SHIFT                 0u
#define HDC_ENTRY_VALID_MASK                  0x00000001u
#define HDC_ENTRY_NB_M1_SHIFT                 8u
#define HDC_ENTRY_NB_M1_MASK                  0x00001F00u
#define HDC_ENTRY_COPIES_SHIFT                16u
#define HDC_ENTRY_COPIES_MASK                 0x000F0000u

/* -----------------------------------------------------------------------------
 * Input job fields (s_axis_tuser[34:22], read on the start-of-frame beat)
 * -----------------------------------------------------------------------------
 */
#define HDC_TUSER_SOF_SHIFT                   0u
#define HDC_TUSER_DOWN_SHIFT                  1u
#define HDC_TUSER_DOWN_MASK                   0x00000000003FFFFEull
#define HDC_TUSER_PROC_SHIFT                  22u
#define HDC_TUSER_PROC_MASK                   0x0000000003C00000ull
#define HDC_TUSER_OP_SHIFT                    26u
#define HDC_TUSER_OP_MASK                     0x000000000C000000ull
#define HDC_TUSER_SHIFT_SHIFT                 28u
#define HDC_TUSER_SHIFT_MASK                  0x0000000030000000ull
#define HDC_TUSER_NB_M1_SHIFT                 30u
#define HDC_TUSER_NB_M1_MASK                  0x00000007C0000000ull

/* OP values */
#define HDC_OP_PASS                           0u
#define HDC_OP_STORE                          1u
#define HDC_OP_COMBINE                        2u
#define HDC_OP_FINAL                          3u

#endif /* HDO_COMB_REGS_H */
