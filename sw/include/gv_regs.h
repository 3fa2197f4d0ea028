#ifndef GV_REGS_H
#define GV_REGS_H

#define GV_ID_VALUE 0x47560100u

/* global block */
#define GV_ID           0x000u
#define GV_CTRL         0x004u
#define GV_STATUS       0x008u
#define GV_IRQ_STATUS   0x010u
#define GV_IRQ_ENABLE   0x014u
#define GV_BUS_ERR_ADDR 0x018u
#define GV_BUS_ERR_INFO 0x01Cu

#define GV_CTRL_ENABLE (1u << 0)

#define GV_STATUS_BUSY              (1u << 0)
#define GV_STATUS_QUEUE_COUNT_SHIFT 1
#define GV_STATUS_QUEUE_COUNT_MASK  (0x7u << GV_STATUS_QUEUE_COUNT_SHIFT)
#define GV_STATUS_CPL_COUNT_SHIFT   4
#define GV_STATUS_CPL_COUNT_MASK    (0xFu << GV_STATUS_CPL_COUNT_SHIFT)
#define GV_STATUS_QUEUE_FULL        (1u << 8)
#define GV_STATUS_CPL_VALID         (1u << 9)

#define GV_IRQ_DONE         (1u << 0)
#define GV_IRQ_ERROR        (1u << 1)
#define GV_IRQ_WAKE_MAIN    (1u << 2)
#define GV_IRQ_WAKE_PREVIEW (1u << 3)
#define GV_IRQ_REJECT       (1u << 4)
#define GV_IRQ_BUS_ERROR    (1u << 5)
#define GV_IRQ_ALL          0x3Fu

#define GV_BUS_ERR_RESP_SHIFT   0
#define GV_BUS_ERR_RESP_MASK    (0x3u << GV_BUS_ERR_RESP_SHIFT)
#define GV_BUS_ERR_CLIENT_SHIFT 2
#define GV_BUS_ERR_CLIENT_MASK  (0x3u << GV_BUS_ERR_CLIENT_SHIFT)
#define GV_BUS_ERR_IS_WRITE     (1u << 4)
#define GV_BUS_ERR_VALID        (1u << 31)

/* read clients and write clients named by BUS_ERR_INFO.CLIENT */
#define GV_RD_CLIENT_SRC   0u
#define GV_RD_CLIENT_REF   1u
#define GV_RD_CLIENT_ROI   2u
#define GV_RD_CLIENT_MMAP  3u
#define GV_WR_CLIENT_RECON 0u
#define GV_WR_CLIENT_RING  1u
#define GV_WR_CLIENT_MMAP  2u

/* stream contexts */
#define GV_STREAM_MAIN    0u
#define GV_STREAM_PREVIEW 1u
#define GV_CTX_BASE(stream) (0x100u + 0x100u * (stream))

#define GV_CTX_SIZE              0x00u
#define GV_CTX_SRC_STRIDE        0x04u
#define GV_CTX_RECON_STRIDE      0x08u
#define GV_CTX_RECON_BASE0       0x0Cu
#define GV_CTX_RECON_BASE1       0x10u
#define GV_CTX_MMAP_BASE         0x14u
#define GV_CTX_ROI_BASE          0x18u
#define GV_CTX_RING_BASE         0x1Cu
#define GV_CTX_RING_SIZE         0x20u
#define GV_CTX_SLICE_CAP         0x24u
#define GV_CTX_IDR_PERIOD        0x28u
#define GV_CTX_MODE              0x2Cu
#define GV_CTX_QP_LIMITS         0x30u
#define GV_CTX_RC_TARGET         0x34u
#define GV_CTX_RC_BUCKET         0x38u
#define GV_CTX_RC_CTRL           0x3Cu
#define GV_CTX_PRE_GAIN          0x40u
#define GV_CTX_PRE_STILL_OFFSET  0x44u
#define GV_CTX_PRE_MOTION_OFFSET 0x48u
#define GV_CTX_PRE_FLOOR         0x4Cu
#define GV_CTX_WAKE_THRESHOLD    0x50u
#define GV_CTX_PRE_HIST          0x54u
#define GV_CTX_PRE_COLD          0x58u
#define GV_CTX_RC_IDR            0x5Cu
#define GV_CTX_RING_RDPTR        0x60u
#define GV_CTX_RING_WRPTR        0x64u
#define GV_CTX_STATE             0x68u
#define GV_CTX_NOISE_FLOOR       0x6Cu
#define GV_CTX_BUCKET_LEVEL      0x70u
#define GV_CTX_STREAM_CMD        0x74u
#define GV_CTX_MMAP_PREV         0x78u

#define GV_SIZE_WIDTH_SHIFT  0
#define GV_SIZE_WIDTH_MASK   (0xFFFu << GV_SIZE_WIDTH_SHIFT)
#define GV_SIZE_HEIGHT_SHIFT 16
#define GV_SIZE_HEIGHT_MASK  (0xFFFu << GV_SIZE_HEIGHT_SHIFT)

#define GV_STRIDE_MASK     0xFFFFu
#define GV_SLICE_CAP_MASK  0xFFFFu
#define GV_IDR_PERIOD_MASK 0xFFFFu

#define GV_MODE_MMAP_EN (1u << 0)
#define GV_MODE_ROI_EN  (1u << 1)
#define GV_MODE_RC_EN   (1u << 2)

#define GV_QP_MIN_SHIFT      0
#define GV_QP_MIN_MASK       (0x3Fu << GV_QP_MIN_SHIFT)
#define GV_QP_MAX_SHIFT      8
#define GV_QP_MAX_MASK       (0x3Fu << GV_QP_MAX_SHIFT)
#define GV_QP_ROW_STEP_SHIFT 16
#define GV_QP_ROW_STEP_MASK  (0x7u << GV_QP_ROW_STEP_SHIFT)

#define GV_RC_TARGET_MASK 0x00FFFFFFu
#define GV_RC_BUCKET_MASK 0x0FFFFFFFu

#define GV_RC_BUCKET_HIGH_SHIFT     0
#define GV_RC_BUCKET_HIGH_MASK      (0x7Fu << GV_RC_BUCKET_HIGH_SHIFT)
#define GV_RC_SCENE_THRESHOLD_SHIFT 16
#define GV_RC_SCENE_THRESHOLD_MASK  (0xFFFFu << GV_RC_SCENE_THRESHOLD_SHIFT)

#define GV_RC_IDR_RATIO_SHIFT 0
#define GV_RC_IDR_RATIO_MASK  (0x3Fu << GV_RC_IDR_RATIO_SHIFT)
#define GV_RC_IDR_RATIO_RESET 6u

#define GV_PRE_STILL_GAIN_SHIFT  0
#define GV_PRE_STILL_GAIN_MASK   (0xFFu << GV_PRE_STILL_GAIN_SHIFT)
#define GV_PRE_MOTION_GAIN_SHIFT 8
#define GV_PRE_MOTION_GAIN_MASK  (0xFFu << GV_PRE_MOTION_GAIN_SHIFT)
#define GV_PRE_OFFSET_MASK       0xFFFFu

#define GV_PRE_PERCENTILE_SHIFT 0
#define GV_PRE_PERCENTILE_MASK  (0x3Fu << GV_PRE_PERCENTILE_SHIFT)
#define GV_PRE_FLOOR_MAX_SHIFT  16
#define GV_PRE_FLOOR_MAX_MASK   (0xFFFFu << GV_PRE_FLOOR_MAX_SHIFT)

#define GV_PRE_LEVEL_GAIN_SHIFT   0
#define GV_PRE_LEVEL_GAIN_MASK    (0xFFu << GV_PRE_LEVEL_GAIN_SHIFT)
#define GV_PRE_LEVEL_STEP_SHIFT   8
#define GV_PRE_LEVEL_STEP_MASK    (0xFu << GV_PRE_LEVEL_STEP_SHIFT)
#define GV_PRE_EXPLAIN_SHIFT      12
#define GV_PRE_EXPLAIN_MASK       (0xFu << GV_PRE_EXPLAIN_SHIFT)
#define GV_PRE_LEVEL_OFFSET_SHIFT 16
#define GV_PRE_LEVEL_OFFSET_MASK  (0xFFFFu << GV_PRE_LEVEL_OFFSET_SHIFT)

#define GV_PRE_COLD_GAIN_SHIFT   0
#define GV_PRE_COLD_GAIN_MASK    (0xFFu << GV_PRE_COLD_GAIN_SHIFT)
#define GV_PRE_COLD_OFFSET_SHIFT 16
#define GV_PRE_COLD_OFFSET_MASK  (0xFFFFu << GV_PRE_COLD_OFFSET_SHIFT)

/* reset values of the pre-analysis settings */
#define GV_PRE_GAIN_RESET          0x00002020u
#define GV_PRE_STILL_OFFSET_RESET  256u
#define GV_PRE_MOTION_OFFSET_RESET 512u
#define GV_PRE_FLOOR_RESET         ((2048u << GV_PRE_FLOOR_MAX_SHIFT) | 32u)
#define GV_PRE_HIST_RESET                                                    \
  ((768u << GV_PRE_LEVEL_OFFSET_SHIFT) | (15u << GV_PRE_EXPLAIN_SHIFT) |     \
   (1u << GV_PRE_LEVEL_STEP_SHIFT) | (0x18u << GV_PRE_LEVEL_GAIN_SHIFT))
#define GV_PRE_COLD_RESET ((2048u << GV_PRE_COLD_OFFSET_SHIFT) | (0x30u << GV_PRE_COLD_GAIN_SHIFT))

#define GV_WAKE_THRESHOLD_MASK 0x7FFFu

#define GV_RING_PTR_OFFSET_MASK 0x7FFFFFFFu
#define GV_RING_PTR_WRAP        (1u << 31)

#define GV_STATE_REF_VALID      (1u << 0)
#define GV_STATE_REF_BUF        (1u << 1)
#define GV_STATE_REF_DAMAGED    (1u << 2)
#define GV_STATE_SKIP_NEXT      (1u << 3)
#define GV_STATE_MMAP_HIST      (1u << 4)
#define GV_STATE_PREV_STILL     (1u << 5)
#define GV_STATE_QP6_SHIFT      6
#define GV_STATE_QP6_MASK       (0x1FFu << GV_STATE_QP6_SHIFT)
#define GV_STATE_FRAME_NUM_SHIFT 16
#define GV_STATE_FRAME_NUM_MASK (0xFFFFu << GV_STATE_FRAME_NUM_SHIFT)

#define GV_NOISE_FLOOR_MASK 0xFFFFu

#define GV_STREAM_CMD_RESET_STATE (1u << 0)

/* job submission window */
#define GV_JOB_SRC_LUMA   0x300u
#define GV_JOB_SRC_CHROMA 0x304u
#define GV_JOB_CTRL       0x308u
#define GV_JOB_SUBMIT     0x30Cu
#define GV_SUBMIT_STATUS  0x310u
#define GV_JOB_ABORT      0x314u
#define GV_ABORT_STATUS   0x318u

#define GV_JOB_CTRL_STREAM    (1u << 0)
#define GV_JOB_CTRL_FORCE_IDR (1u << 1)
#define GV_JOB_CTRL_QP_SHIFT  8
#define GV_JOB_CTRL_QP_MASK   (0x3Fu << GV_JOB_CTRL_QP_SHIFT)

#define GV_JOB_SUBMIT_GO (1u << 0)

#define GV_SUBMIT_STATUS_SHIFT   0
#define GV_SUBMIT_STATUS_MASK    (0xFu << GV_SUBMIT_STATUS_SHIFT)
#define GV_SUBMIT_JOB_ID_SHIFT   8
#define GV_SUBMIT_JOB_ID_MASK    (0xFFu << GV_SUBMIT_JOB_ID_SHIFT)
#define GV_SUBMIT_ACCEPTED       (1u << 16)

#define GV_JOB_ABORT_ID_MASK 0xFFu

#define GV_ABORT_STATUS_MASK    0x3u
#define GV_ABORT_STATUS_NONE    0u
#define GV_ABORT_STATUS_QUEUED  1u
#define GV_ABORT_STATUS_RUNNING 2u

/* completion FIFO */
#define GV_CPL_INFO       0x380u
#define GV_CPL_BYTES      0x384u
#define GV_CPL_RING_START 0x388u
#define GV_CPL_SLICES     0x38Cu
#define GV_CPL_FILLERS    0x390u
#define GV_CPL_MBS        0x394u
#define GV_CPL_POP        0x398u

#define GV_CPL_INFO_JOB_ID_SHIFT   0
#define GV_CPL_INFO_JOB_ID_MASK    (0xFFu << GV_CPL_INFO_JOB_ID_SHIFT)
#define GV_CPL_INFO_STREAM         (1u << 8)
#define GV_CPL_INFO_STATUS_SHIFT   12
#define GV_CPL_INFO_STATUS_MASK    (0xFu << GV_CPL_INFO_STATUS_SHIFT)
#define GV_CPL_INFO_PIC_TYPE_SHIFT 16
#define GV_CPL_INFO_PIC_TYPE_MASK  (0x3u << GV_CPL_INFO_PIC_TYPE_SHIFT)
#define GV_CPL_INFO_REF_BUF        (1u << 18)
#define GV_CPL_INFO_WAKE           (1u << 19)
#define GV_CPL_INFO_VALID          (1u << 31)

#define GV_CPL_SLICES_MASK  0xFFFFu
#define GV_CPL_FILLERS_MASK 0x7FFFu
#define GV_CPL_MBS_MASK     0x7FFFu

#define GV_CPL_POP_GO (1u << 0)

/* picture types in CPL_INFO.PIC_TYPE */
#define GV_PIC_IDR    0u
#define GV_PIC_P      1u
#define GV_PIC_P_SKIP 2u
#define GV_PIC_NONE   3u

/* completion and submission status codes */
#define GV_STATUS_OK             0u
#define GV_STATUS_ABORTED_QUEUED 1u
#define GV_STATUS_ABORTED        2u
#define GV_STATUS_READ_ERROR     3u
#define GV_STATUS_WRITE_ERROR    4u
#define GV_STATUS_RING_ERROR     5u
#define GV_STATUS_RING_FULL      6u
#define GV_STATUS_RING_NO_ROOM   7u
#define GV_STATUS_REJ_QUEUE_FULL 8u
#define GV_STATUS_REJ_SIZE       9u
#define GV_STATUS_REJ_QP         10u
#define GV_STATUS_REJ_ALIGN      11u
#define GV_STATUS_REJ_STRIDE     12u
#define GV_STATUS_REJ_OVERLAP    13u
#define GV_STATUS_REJ_RING       14u
#define GV_STATUS_REJ_PARAM      15u

/* limits checked at submission */
#define GV_MIN_WIDTH       64u
#define GV_MAX_WIDTH       2560u
#define GV_MIN_HEIGHT      32u
#define GV_MAX_HEIGHT      2048u
#define GV_QP_MAX          51u
#define GV_ALIGN_BYTES     16u
#define GV_MIN_SLICE_CAP   800u
#define GV_NO_CAP_BYTES    65536u
#define GV_RING_SLACK      1024u
#define GV_MAX_BUCKET_HIGH 100u
#define GV_MIN_IDR_RATIO   4u
#define GV_QUEUE_DEPTH     4u
#define GV_CPL_DEPTH       8u

#endif
