/* =============================================================================
 * vgm_regs.h : Vignemale-LSR register offsets, fields and reset values
 * ============================================================================= */
#ifndef VGM_REGS_H
#define VGM_REGS_H

/* -----------------------------------------------------------------------------
 * Global registers
 * ----------------------------------------------------------------------------- */
#define VGM_ID                          0x000u
#define VGM_VERSION                     0x004u
#define VGM_CTRL                        0x008u
#define VGM_STATUS                      0x00Cu
#define VGM_IRQ_STATUS                  0x010u
#define VGM_IRQ_ENABLE                  0x014u
#define VGM_EPOCH                       0x018u
#define VGM_COMMIT_ERRORS               0x01Cu
#define VGM_W_MIN                       0x020u

#define VGM_ID_RESET                    0x56474D4Cu
#define VGM_VERSION_RESET               0x00010000u
#define VGM_CTRL_RESET                  0x00000000u
#define VGM_STATUS_RESET                0x00000000u
#define VGM_IRQ_STATUS_RESET            0x00000000u
#define VGM_IRQ_ENABLE_RESET            0x00000000u
#define VGM_EPOCH_RESET                 0x00000000u
#define VGM_COMMIT_ERRORS_RESET         0x00000000u
#define VGM_W_MIN_RESET                 0x00001000u

/* VERSION */
#define VGM_VERSION_MINOR_SHIFT         0u
#define VGM_VERSION_MINOR_MASK          0x0000FFFFu
#define VGM_VERSION_MAJOR_SHIFT         16u
#define VGM_VERSION_MAJOR_MASK          0xFFFF0000u

/* CTRL */
#define VGM_CTRL_COMMIT_SHIFT           0u
#define VGM_CTRL_COMMIT_MASK            0x00000001u

/* STATUS */
#define VGM_STATUS_COMMIT_PENDING_SHIFT 0u
#define VGM_STATUS_COMMIT_PENDING_MASK  0x00000001u
#define VGM_STATUS_COMMIT_DONE_SHIFT    1u
#define VGM_STATUS_COMMIT_DONE_MASK     0x00000002u

/* IRQ_STATUS and IRQ_ENABLE */
#define VGM_IRQ_LINE_MISSED_SHIFT(eye)  (0u + (eye))
#define VGM_IRQ_POSE_REJECTED_SHIFT(eye) (2u + (eye))
#define VGM_IRQ_FILL_ERROR_SHIFT(eye)   (4u + (eye))
#define VGM_IRQ_MESH_ERROR_SHIFT(eye)   (6u + (eye))
#define VGM_IRQ_COMMIT_DONE_SHIFT       8u
#define VGM_IRQ_COMMIT_ERROR_SHIFT      9u
#define VGM_IRQ_LINE_MISSED_MASK(eye)   (1u << VGM_IRQ_LINE_MISSED_SHIFT(eye))
#define VGM_IRQ_POSE_REJECTED_MASK(eye) (1u << VGM_IRQ_POSE_REJECTED_SHIFT(eye))
#define VGM_IRQ_FILL_ERROR_MASK(eye)    (1u << VGM_IRQ_FILL_ERROR_SHIFT(eye))
#define VGM_IRQ_MESH_ERROR_MASK(eye)    (1u << VGM_IRQ_MESH_ERROR_SHIFT(eye))
#define VGM_IRQ_COMMIT_DONE_MASK        0x00000100u
#define VGM_IRQ_COMMIT_ERROR_MASK       0x00000200u
#define VGM_IRQ_ALL_MASK                0x000003FFu

/* W_MIN, unsigned 16.16 */
#define VGM_W_MIN_SHIFT                 0u
#define VGM_W_MIN_MASK                  0xFFFFFFFFu

/* -----------------------------------------------------------------------------
 * Eye registers, eye e at VGM_EYE_BASE(e) + offset
 * ----------------------------------------------------------------------------- */
#define VGM_NUM_EYES                    2u
#define VGM_EYE_BASE(eye)               (0x100u + 0x100u * (eye))

#define VGM_EYE_CTRL                    0x00u
#define VGM_H_TOTAL                     0x04u
#define VGM_V_TOTAL_90                  0x08u
#define VGM_V_TOTAL_72                  0x0Cu
#define VGM_ACTIVE                      0x10u
#define VGM_JOB_LEAD                    0x14u
#define VGM_SRC_SIZE                    0x18u
#define VGM_SRC_PITCH                   0x1Cu
#define VGM_BUF_BASE_LO                 0x20u
#define VGM_BUF_BASE_HI                 0x24u
#define VGM_MESH_BASE_LO                0x28u
#define VGM_MESH_BASE_HI                0x2Cu
#define VGM_MESH_PITCH                  0x30u
#define VGM_LIVE_CTRL                   0x34u
#define VGM_BORDER_COLOR                0x38u
#define VGM_FLIP_LEAD                   0x3Cu
#define VGM_LOOKAHEAD                   0x40u
#define VGM_FLIP_STATUS                 0x44u
#define VGM_MISSED_LINES                0x48u
#define VGM_POSE_REJECTS                0x4Cu
#define VGM_FILL_ERRORS                 0x50u
#define VGM_MESH_ERRORS                 0x54u
#define VGM_FLIP_REPLACED               0x58u
#define VGM_FRAME_CRC                   0x5Cu
#define VGM_FRAME_COUNT                 0x60u
#define VGM_POISONED_PIXELS             0x64u
#define VGM_DROPPED_FRAMES              0x68u

#define VGM_EYE_CTRL_RESET              0x00000000u
#define VGM_H_TOTAL_RESET               0x00000681u
#define VGM_V_TOTAL_90_RESET            0x000008AEu
#define VGM_V_TOTAL_72_RESET            0x00000ADAu
#define VGM_ACTIVE_RESET                0x08700870u
#define VGM_JOB_LEAD_RESET              0x000009C4u
#define VGM_SRC_SIZE_RESET              0x0A8C0A8Cu
#define VGM_SRC_PITCH_RESET             0x000002A3u
#define VGM_BUF_BASE_LO_RESET           0x00000000u
#define VGM_BUF_BASE_HI_RESET           0x00000000u
#define VGM_MESH_BASE_LO_RESET          0x00000000u
#define VGM_MESH_BASE_HI_RESET          0x00000000u
#define VGM_MESH_PITCH_RESET            0x00000460u
#define VGM_LIVE_CTRL_RESET             0x00000000u
#define VGM_BORDER_COLOR_RESET          0x00000000u
#define VGM_FLIP_LEAD_RESET             0x00000000u
#define VGM_LOOKAHEAD_RESET             0x00000003u
#define VGM_FLIP_STATUS_RESET           0x00000000u
#define VGM_MISSED_LINES_RESET          0x00000000u
#define VGM_POSE_REJECTS_RESET          0x00000000u
#define VGM_FILL_ERRORS_RESET           0x00000000u
#define VGM_MESH_ERRORS_RESET           0x00000000u
#define VGM_FLIP_REPLACED_RESET         0x00000000u
#define VGM_FRAME_CRC_RESET             0x00000000u
#define VGM_FRAME_COUNT_RESET           0x00000000u
#define VGM_POISONED_PIXELS_RESET       0x00000000u
#define VGM_DROPPED_FRAMES_RESET        0x00000000u

/* EYE_CTRL */
#define VGM_EYE_CTRL_ENABLE_SHIFT       0u
#define VGM_EYE_CTRL_ENABLE_MASK        0x00000001u
#define VGM_EYE_CTRL_BORDER_MODE_SHIFT  1u
#define VGM_EYE_CTRL_BORDER_MODE_MASK   0x00000002u

/* H_TOTAL, V_TOTAL_90, V_TOTAL_72 */
#define VGM_H_TOTAL_SHIFT               0u
#define VGM_H_TOTAL_MASK                0x00000FFFu
#define VGM_V_TOTAL_90_SHIFT            0u
#define VGM_V_TOTAL_90_MASK             0x00000FFFu
#define VGM_V_TOTAL_72_SHIFT            0u
#define VGM_V_TOTAL_72_MASK             0x00000FFFu

/* ACTIVE */
#define VGM_ACTIVE_H_ACTIVE_SHIFT       0u
#define VGM_ACTIVE_H_ACTIVE_MASK        0x00000FFFu
#define VGM_ACTIVE_V_ACTIVE_SHIFT       16u
#define VGM_ACTIVE_V_ACTIVE_MASK        0x0FFF0000u

/* JOB_LEAD */
#define VGM_JOB_LEAD_SHIFT              0u
#define VGM_JOB_LEAD_MASK               0x0000FFFFu

/* SRC_SIZE */
#define VGM_SRC_SIZE_WIDTH_SHIFT        0u
#define VGM_SRC_SIZE_WIDTH_MASK         0x00000FFFu
#define VGM_SRC_SIZE_HEIGHT_SHIFT       16u
#define VGM_SRC_SIZE_HEIGHT_MASK        0x0FFF0000u

/* SRC_PITCH, tiles per tile row */
#define VGM_SRC_PITCH_SHIFT             0u
#define VGM_SRC_PITCH_MASK              0x0000FFFFu

/* BUF_BASE_LO and BUF_BASE_HI, byte address 39:6 */
#define VGM_BUF_BASE_LO_ADDR_SHIFT      6u
#define VGM_BUF_BASE_LO_ADDR_MASK       0xFFFFFFC0u
#define VGM_BUF_BASE_HI_ADDR_SHIFT      0u
#define VGM_BUF_BASE_HI_ADDR_MASK       0x000000FFu

/* MESH_BASE_LO and MESH_BASE_HI, byte address 39:5 */
#define VGM_MESH_BASE_LO_ADDR_SHIFT     5u
#define VGM_MESH_BASE_LO_ADDR_MASK      0xFFFFFFE0u
#define VGM_MESH_BASE_HI_ADDR_SHIFT     0u
#define VGM_MESH_BASE_HI_ADDR_MASK      0x000000FFu

/* MESH_PITCH, bytes, multiple of 32 */
#define VGM_MESH_PITCH_SHIFT            5u
#define VGM_MESH_PITCH_MASK             0x0000FFE0u

/* LIVE_CTRL */
#define VGM_LIVE_CTRL_BPP10_SHIFT       0u
#define VGM_LIVE_CTRL_BPP10_MASK        0x00000001u
#define VGM_LIVE_CTRL_REFRESH72_SHIFT   1u
#define VGM_LIVE_CTRL_REFRESH72_MASK    0x00000002u

/* BORDER_COLOR */
#define VGM_BORDER_COLOR_R_SHIFT        0u
#define VGM_BORDER_COLOR_R_MASK         0x000003FFu
#define VGM_BORDER_COLOR_G_SHIFT        10u
#define VGM_BORDER_COLOR_G_MASK         0x000FFC00u
#define VGM_BORDER_COLOR_B_SHIFT        20u
#define VGM_BORDER_COLOR_B_MASK         0x3FF00000u
#define VGM_BORDER_COLOR_MASK           0x3FFFFFFFu

/* FLIP_LEAD */
#define VGM_FLIP_LEAD_SHIFT             0u
#define VGM_FLIP_LEAD_MASK              0x00FFFFFFu

/* LOOKAHEAD */
#define VGM_LOOKAHEAD_SHIFT             0u
#define VGM_LOOKAHEAD_MASK              0x0000000Fu

/* FLIP_STATUS */
#define VGM_FLIP_STATUS_BAND_SHIFT      0u
#define VGM_FLIP_STATUS_BAND_MASK       0x000000FFu
#define VGM_FLIP_STATUS_PENDING_SHIFT   8u
#define VGM_FLIP_STATUS_PENDING_MASK    0x00000100u

/* Counters, 32 bits, saturating, cleared by any write: MISSED_LINES,
 * POSE_REJECTS, FILL_ERRORS, MESH_ERRORS, FLIP_REPLACED, POISONED_PIXELS,
 * DROPPED_FRAMES and the global COMMIT_ERRORS. FRAME_COUNT saturates and is
 * read only. */
#define VGM_COUNTER_MAX                 0xFFFFFFFFu

#endif /* VGM_REGS_H */
