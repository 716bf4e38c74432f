#ifndef STN_REGS_H
#define STN_REGS_H

/* Block identity */
#define STN_ID_VALUE      0x53544E44u
#define STN_VERSION_VALUE 0x00010000u

/* Register offsets from the block base */
#define STN_REG_ID           0x000u
#define STN_REG_VERSION      0x004u
#define STN_REG_STATUS       0x008u
#define STN_REG_IRQ_ENABLE   0x00Cu
#define STN_REG_IRQ_STATUS   0x010u
#define STN_REG_RING_PI      0x014u
#define STN_REG_DISPATCH_IDX 0x018u
#define STN_REG_CQ_PI        0x01Cu
#define STN_REG_CQ_CI        0x020u
#define STN_REG_HALT         0x024u
#define STN_REG_RESUME       0x028u
#define STN_REG_PERM_BASE    0x080u
#define STN_REG_DESC_BASE    0x400u
#define STN_REG_CMPL_BASE    0x800u

#define STN_REG_PERM(i)    (STN_REG_PERM_BASE + 4u * (i))
#define STN_REG_DESC(s, w) (STN_REG_DESC_BASE + 64u * (s) + 4u * (w))
#define STN_REG_CMPL(s, w) (STN_REG_CMPL_BASE + 64u * (s) + 4u * (w))

/* Ring geometry */
#define STN_RING_SLOTS   16u
#define STN_INDEX_MASK   0x1Fu
#define STN_DESC_WORDS   16u
#define STN_CMPL_WORDS   16u
#define STN_PERM_ENTRIES 32u

/* Register fields, as bit position and width */
#define STN_STATUS_BUSY_LSB          0u
#define STN_STATUS_BUSY_WIDTH        1u
#define STN_STATUS_HALTED_LSB        1u
#define STN_STATUS_HALTED_WIDTH      1u
#define STN_IRQ_ENABLE_EN_LSB        0u
#define STN_IRQ_ENABLE_EN_WIDTH      1u
#define STN_IRQ_STATUS_PENDING_LSB   0u
#define STN_IRQ_STATUS_PENDING_WIDTH 1u
#define STN_INDEX_LSB                0u
#define STN_INDEX_WIDTH              5u
#define STN_HALT_HALTED_LSB          0u
#define STN_HALT_HALTED_WIDTH        1u
#define STN_HALT_INDEX_LSB           8u
#define STN_HALT_INDEX_WIDTH         5u
#define STN_RESUME_GO_LSB            0u
#define STN_RESUME_GO_WIDTH          1u
#define STN_PERM_ENTRY_LSB           0u
#define STN_PERM_ENTRY_WIDTH         5u

/* Descriptor words */
#define STN_DESC_CTRL     0u
#define STN_DESC_SIZE     1u
#define STN_DESC_QPP      2u
#define STN_DESC_E        3u
#define STN_DESC_NCB      4u
#define STN_DESC_CRC_POLY 5u
#define STN_DESC_ESD      6u
#define STN_DESC_LLR_ADDR 8u
#define STN_DESC_SB_IN    9u
#define STN_DESC_SB_OUT   10u
#define STN_DESC_OUT_ADDR 11u
#define STN_DESC_TAG      12u

/* Descriptor fields */
#define STN_CTRL_TYPE_LSB       0u
#define STN_CTRL_TYPE_WIDTH     1u
#define STN_CTRL_IRQ_LSB        1u
#define STN_CTRL_IRQ_WIDTH      1u
#define STN_CTRL_HARQ_LSB       2u
#define STN_CTRL_HARQ_WIDTH     1u
#define STN_CTRL_SB_WRITE_LSB   3u
#define STN_CTRL_SB_WRITE_WIDTH 1u
#define STN_CTRL_MODE_LSB       4u
#define STN_CTRL_MODE_WIDTH     1u
#define STN_CTRL_CRC_STOP_LSB   5u
#define STN_CTRL_CRC_STOP_WIDTH 1u
#define STN_CTRL_ESD_LSB        6u
#define STN_CTRL_ESD_WIDTH      1u
#define STN_CTRL_ITER_LSB       8u
#define STN_CTRL_ITER_WIDTH     4u
#define STN_CTRL_SIGN_LSB       12u
#define STN_CTRL_SIGN_WIDTH     4u
#define STN_CTRL_SCALE_LSB      16u
#define STN_CTRL_SCALE_WIDTH    5u
#define STN_CTRL_CRC_LEN_LSB    24u
#define STN_CTRL_CRC_LEN_WIDTH  5u
#define STN_CTRL_RV_LSB         30u
#define STN_CTRL_RV_WIDTH       2u
#define STN_SIZE_K_LSB          0u
#define STN_SIZE_K_WIDTH        13u
#define STN_SIZE_F_LSB          16u
#define STN_SIZE_F_WIDTH        13u
#define STN_QPP_F1_LSB          0u
#define STN_QPP_F1_WIDTH        10u
#define STN_QPP_F2_LSB          16u
#define STN_QPP_F2_WIDTH        10u
#define STN_E_E_LSB             0u
#define STN_E_E_WIDTH           15u
#define STN_NCB_NCB_LSB         0u
#define STN_NCB_NCB_WIDTH       15u
#define STN_CRC_POLY_POLY_LSB   0u
#define STN_CRC_POLY_POLY_WIDTH 24u
#define STN_ESD_THRESH_LSB      0u
#define STN_ESD_THRESH_WIDTH    8u
#define STN_ESD_START_LSB       8u
#define STN_ESD_START_WIDTH     4u

#define STN_JOB_DECODE   0u
#define STN_JOB_ENCODE   1u
#define STN_MODE_LOG_MAP 0u
#define STN_MODE_MAX_LOG 1u

/* Completion words */
#define STN_CMPL_RESULT    0u
#define STN_CMPL_CYCLES    1u
#define STN_CMPL_TAG       2u
#define STN_CMPL_ACCESS(m) (3u + (m))
#define STN_ACCESS_COUNTERS 11u

/* Completion RESULT fields */
#define STN_RESULT_STATUS_LSB       0u
#define STN_RESULT_STATUS_WIDTH     8u
#define STN_RESULT_STOP_LSB         8u
#define STN_RESULT_STOP_WIDTH       2u
#define STN_RESULT_CRC_LSB          10u
#define STN_RESULT_CRC_WIDTH        2u
#define STN_RESULT_SB_INVALID_LSB   12u
#define STN_RESULT_SB_INVALID_WIDTH 1u
#define STN_RESULT_HALT_LSB         13u
#define STN_RESULT_HALT_WIDTH       1u
#define STN_RESULT_HALF_ITERS_LSB   16u
#define STN_RESULT_HALF_ITERS_WIDTH 5u

/* Job status codes */
#define STN_JOB_STATUS_OK         0x00u
#define STN_JOB_STATUS_PARAM      0x01u
#define STN_JOB_STATUS_QPP        0x02u
#define STN_JOB_STATUS_COLLISION  0x03u
#define STN_JOB_STATUS_AXI_LLR_RD 0x10u
#define STN_JOB_STATUS_AXI_SB_RD  0x11u
#define STN_JOB_STATUS_AXI_SB_WR  0x12u
#define STN_JOB_STATUS_AXI_DEC_WR 0x13u
#define STN_JOB_STATUS_AXI_ENC_RD 0x14u
#define STN_JOB_STATUS_AXI_ENC_WR 0x15u

/* Stop reasons and CRC results */
#define STN_STOP_NONE        0u
#define STN_STOP_CRC         1u
#define STN_STOP_SIGN        2u
#define STN_STOP_LIMIT       3u
#define STN_CRC_NOT_CHECKED  0u
#define STN_CRC_PASS         1u
#define STN_CRC_FAIL         2u

/* Access counters, m of STN_CMPL_ACCESS(m) */
#define STN_ACC_LLR_RD     0u
#define STN_ACC_LLR_WR     1u
#define STN_ACC_EXTR_RD    2u
#define STN_ACC_EXTR_WR    3u
#define STN_ACC_METRIC_RD  4u
#define STN_ACC_METRIC_WR  5u
#define STN_ACC_DECIDED_RD 6u
#define STN_ACC_DECIDED_WR 7u
#define STN_ACC_BOUNDARY   8u
#define STN_ACC_HARD       9u
#define STN_ACC_DROPPED    10u

/* Field access, name without its _LSB or _WIDTH suffix */
#define STN_FIELD_ONES(name)       ((1u << ((name##_WIDTH) - 1u)) * 2u - 1u)
#define STN_FIELD_MASK(name)       (STN_FIELD_ONES(name) << (name##_LSB))
#define STN_FIELD_GET(name, word)  (((word) >> (name##_LSB)) & STN_FIELD_ONES(name))
#define STN_FIELD_SET(name, value) (((value) & STN_FIELD_ONES(name)) << (name##_LSB))

#endif
