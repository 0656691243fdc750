/* ============================================================================
 * wv_venc_regs.h : Wompoo-VENC register and descriptor layout
 * ============================================================================ */

#ifndef WV_VENC_REGS_H
#define WV_VENC_REGS_H

#include <stdint.h>

/* ============================================================================
 * Register offsets
 * ============================================================================ */
#define WV_REG_ID                0x000u
#define WV_REG_VERSION           0x004u
#define WV_REG_CMD               0x008u
#define WV_REG_STATUS            0x00Cu
#define WV_REG_IRQ_STATUS        0x010u
#define WV_REG_IRQ_ENABLE        0x014u
#define WV_REG_STAT_WORD(n)      (0x020u + 4u * (n))
#define WV_REG_RECON_BASE_LO     0x040u
#define WV_REG_RECON_BASE_HI     0x044u
#define WV_REG_RECON_BUF_SIZE    0x048u
#define WV_REG_MVF_BASE_LO       0x04Cu
#define WV_REG_MVF_BASE_HI       0x050u
#define WV_REG_MVF_BUF_SIZE      0x054u
#define WV_REG_SYM_BASE_LO       0x058u
#define WV_REG_SYM_BASE_HI       0x05Cu
#define WV_REG_SYM_HALF_SIZE     0x060u
#define WV_REG_STG_BASE_LO       0x064u
#define WV_REG_STG_BASE_HI       0x068u
#define WV_REG_STG_SIZE          0x06Cu
#define WV_REG_DESC(n)           (0x100u + 4u * (n))

#define WV_ID_VALUE              0x57560009u
#define WV_VERSION_VALUE         0x00010000u

/* ============================================================================
 * CMD bits
 * ============================================================================ */
#define WV_CMD_PUSH              (1u << 0)
#define WV_CMD_FLUSH             (1u << 1)
#define WV_CMD_ABORT             (1u << 2)
#define WV_CMD_KF_REQ            (1u << 3)
#define WV_CMD_ERR_CLEAR         (1u << 4)
#define WV_CMD_STAT_POP          (1u << 5)

/* ============================================================================
 * STATUS fields
 * ============================================================================ */
#define WV_STATUS_QUEUE_LEVEL(v) ((v) & 0xFu)
#define WV_STATUS_QUEUE_FULL     (1u << 4)
#define WV_STATUS_HALTED         (1u << 5)
#define WV_STATUS_ENC_BUSY       (1u << 6)
#define WV_STATUS_WR_BUSY        (1u << 7)
#define WV_STATUS_STAT_LEVEL(v)  (((v) >> 8) & 0x1Fu)
#define WV_STATUS_STOPPING       (1u << 13)
#define WV_STATUS_KF_PENDING     (1u << 14)

/* ============================================================================
 * IRQ_STATUS and IRQ_ENABLE bits
 * ============================================================================ */
#define WV_IRQ_FRAME_DONE        (1u << 0)
#define WV_IRQ_FRAME_ERR         (1u << 1)
#define WV_IRQ_QUEUE_OVF         (1u << 2)
#define WV_IRQ_HALTED            (1u << 3)

/* ============================================================================
 * Descriptor words
 * ============================================================================ */
#define WV_DESC_WORDS            48u
#define WV_DW_FRAME_CTRL         0u
#define WV_DW_FRAME_SIZE         1u
#define WV_DW_REF_CTRL           2u
#define WV_DW_SRC_Y_LO           3u
#define WV_DW_SRC_Y_HI           4u
#define WV_DW_SRC_UV_LO          5u
#define WV_DW_SRC_UV_HI          6u
#define WV_DW_SRC_STRIDE         7u
#define WV_DW_OUT_LO             8u
#define WV_DW_OUT_HI             9u
#define WV_DW_OUT_SIZE           10u
#define WV_DW_QP_CTRL            11u
#define WV_DW_LF_CTRL            12u
#define WV_DW_TARGET_KBPS        13u
#define WV_DW_MAX_KBPS           14u
#define WV_DW_BUF_CTRL           15u
#define WV_DW_FRAME_DUR          16u
#define WV_DW_LAYER_CTRL         17u
#define WV_DW_PATTERN(n)         (18u + (n))
#define WV_DW_LAYER_KBPS(n)      (26u + (n))
#define WV_DW_ROI_CTRL           29u
#define WV_DW_ROI_A(n)           (30u + 2u * (n))
#define WV_DW_ROI_B(n)           (31u + 2u * (n))
#define WV_DW_SEARCH_CTRL        44u

/* FRAME_CTRL */
#define WV_FC_TAG(v)             ((uint32_t)(v) & 0xFFFFu)
#define WV_FC_KF_REQ             (1u << 16)
#define WV_FC_INTRA_ONLY         (1u << 17)
#define WV_FC_ERROR_RES          (1u << 18)
#define WV_FC_REFRESH_CTX        (1u << 19)
#define WV_FC_FRAME_PARALLEL     (1u << 20)
#define WV_FC_FRAME_CTX_IDX(v)   (((uint32_t)(v) & 0x3u) << 21)
#define WV_FC_RESET_CTX(v)       (((uint32_t)(v) & 0x3u) << 23)
#define WV_FC_TILE_COLS_LOG2(v)  (((uint32_t)(v) & 0x7u) << 25)
#define WV_FC_FIXED_PART(v)      (((uint32_t)(v) & 0x7u) << 28)

#define WV_FIXED_PART_OFF        0u
#define WV_FIXED_PART_64         1u
#define WV_FIXED_PART_32         2u
#define WV_FIXED_PART_16         3u
#define WV_FIXED_PART_8          4u
#define WV_FIXED_PART_4          5u

/* FRAME_SIZE */
#define WV_FS_WIDTH(v)           ((uint32_t)(v) & 0x1FFFu)
#define WV_FS_HEIGHT(v)          (((uint32_t)(v) & 0x1FFFu) << 16)

/* REF_CTRL */
#define WV_RC_LAST_SLOT(v)       ((uint32_t)(v) & 0x7u)
#define WV_RC_GOLDEN_SLOT(v)     (((uint32_t)(v) & 0x7u) << 3)
#define WV_RC_ALTREF_SLOT(v)     (((uint32_t)(v) & 0x7u) << 6)
#define WV_RC_REF_ENABLE(v)      (((uint32_t)(v) & 0x7u) << 9)
#define WV_RC_REFRESH(v)         (((uint32_t)(v) & 0xFFu) << 12)

/* QP_CTRL */
#define WV_QP_BASE(v)            ((uint32_t)(v) & 0xFFu)
#define WV_QP_MIN(v)             (((uint32_t)(v) & 0xFFu) << 8)
#define WV_QP_MAX(v)             (((uint32_t)(v) & 0xFFu) << 16)
#define WV_QP_RC_MODE(v)         (((uint32_t)(v) & 0x3u) << 24)
#define WV_RC_MODE_CQP           0u
#define WV_RC_MODE_CBR           1u
#define WV_RC_MODE_VBR           2u

/* LF_CTRL */
#define WV_LF_LEVEL(v)           ((uint32_t)(v) & 0x3Fu)
#define WV_LF_OVERRIDE           (1u << 6)

/* Largest rate and frame duration that the bucket modes accept */
#define WV_KBPS_MAX              1048575u
#define WV_FRAME_DUR_MAX         1048575u

/* BUF_CTRL */
#define WV_BUF_SIZE_MS(v)        ((uint32_t)(v) & 0xFFFFu)
#define WV_BUF_INITIAL_MS(v)     (((uint32_t)(v) & 0xFFFFu) << 16)

/* LAYER_CTRL */
#define WV_LC_LAYERS_M1(v)       ((uint32_t)(v) & 0x3u)
#define WV_LC_PERIOD_M1(v)       (((uint32_t)(v) & 0x7u) << 2)
#define WV_LC_RESTART            (1u << 5)

/* PATTERN */
#define WV_PT_LAYER(v)           ((uint32_t)(v) & 0x3u)
#define WV_PT_REF_ENABLE(v)      (((uint32_t)(v) & 0x7u) << 2)
#define WV_PT_LAST_SLOT(v)       (((uint32_t)(v) & 0x7u) << 5)
#define WV_PT_GOLDEN_SLOT(v)     (((uint32_t)(v) & 0x7u) << 8)
#define WV_PT_ALTREF_SLOT(v)     (((uint32_t)(v) & 0x7u) << 11)
#define WV_PT_REFRESH(v)         (((uint32_t)(v) & 0xFFu) << 14)

/* SEARCH_CTRL */
#define WV_SC_PRUNE_EN           (1u << 0)
#define WV_SC_GUARD_EN           (1u << 1)
#define WV_SC_GUARD_LIMIT(v)     (((uint32_t)(v) & 0xFFFFu) << 16)

/* ROI_CTRL and rectangles, 8x8 units, exclusive end */
#define WV_ROI_COUNT(v)          ((uint32_t)(v) & 0x7u)
#define WV_ROI_ENABLE            (1u << 3)
#define WV_ROI_X0(v)             ((uint32_t)(v) & 0x3FFu)
#define WV_ROI_Y0(v)             (((uint32_t)(v) & 0x3FFu) << 10)
#define WV_ROI_DELTA(v)          (((uint32_t)(v) & 0xFFu) << 20)
#define WV_ROI_X1(v)             ((uint32_t)(v) & 0x3FFu)
#define WV_ROI_Y1(v)             (((uint32_t)(v) & 0x3FFu) << 10)

/* ============================================================================
 * Status record
 * ============================================================================ */
#define WV_STAT_WORDS            5u
#define WV_ST0_TAG(w)            ((w) & 0xFFFFu)
#define WV_ST0_OUTCOME(w)        (((w) >> 16) & 0x7u)
#define WV_ST0_KEYFRAME(w)       (((w) >> 19) & 0x1u)
#define WV_ST0_LAYER(w)          (((w) >> 20) & 0x3u)
#define WV_ST0_RECON_BUF(w)      (((w) >> 22) & 0xFu)
#define WV_ST0_LF_LEVEL(w)       (((w) >> 26) & 0x3Fu)
#define WV_ST2_QINDEX(w)         ((w) & 0xFFu)
#define WV_ST2_FRAME_TYPE(w)     (((w) >> 8) & 0x3u)

#define WV_OUTCOME_DONE          0u
#define WV_OUTCOME_DROPPED       1u
#define WV_OUTCOME_ABORTED       2u
#define WV_OUTCOME_CONFIG_ERROR  3u
#define WV_OUTCOME_BUS_ERROR     4u
#define WV_OUTCOME_OVERFLOW      5u

#define WV_FRAME_KEY             0u
#define WV_FRAME_INTER           1u
#define WV_FRAME_INTRA_ONLY      2u

#endif /* WV_VENC_REGS_H */
