#ifndef RVM_REGS_H
#define RVM_REGS_H

/* identity */
#define RVM_REG_ID                      0x000u
#define RVM_REG_VERSION                 0x004u
#define RVM_REG_CONFIG                  0x008u

#define RVM_ID_VALUE                    0x52564D53u

#define RVM_VERSION_PATCH_SHIFT         0u
#define RVM_VERSION_PATCH_MASK          0x000000FFu
#define RVM_VERSION_MINOR_SHIFT         8u
#define RVM_VERSION_MINOR_MASK          0x0000FF00u
#define RVM_VERSION_MAJOR_SHIFT         16u
#define RVM_VERSION_MAJOR_MASK          0x00FF0000u

#define RVM_CONFIG_NUM_SMS_SHIFT        0u
#define RVM_CONFIG_NUM_SMS_MASK         0x000000FFu
#define RVM_CONFIG_NUM_SLICES_SHIFT     8u
#define RVM_CONFIG_NUM_SLICES_MASK      0x0000FF00u
#define RVM_CONFIG_NUM_PORTS_SHIFT      16u
#define RVM_CONFIG_NUM_PORTS_MASK       0x00FF0000u
#define RVM_CONFIG_ERR_DEPTH_SHIFT      24u
#define RVM_CONFIG_ERR_DEPTH_MASK       0xFF000000u

/* modes */
#define RVM_REG_APERTURE_BASE           0x010u
#define RVM_REG_APERTURE_LIMIT          0x014u
#define RVM_REG_HASH                    0x018u
#define RVM_REG_MODE_PENDING            0x01Cu
#define RVM_REG_CARVE(sm)               (0x040u + 4u * (unsigned)(sm))

#define RVM_APERTURE_BASE_SHIFT         0u
#define RVM_APERTURE_BASE_MASK          0x0FFFFFFFu
#define RVM_APERTURE_LIMIT_SHIFT        0u
#define RVM_APERTURE_LIMIT_MASK         0x0FFFFFFFu
#define RVM_APERTURE_UNIT_SHIFT         12u

#define RVM_HASH_SELECT_SHIFT           0u
#define RVM_HASH_SELECT_MASK            0x00000001u
#define RVM_HASH_ACTIVE_SHIFT           8u
#define RVM_HASH_ACTIVE_MASK            0x00000100u

#define RVM_CARVE_WAYS_SHIFT            0u
#define RVM_CARVE_WAYS_MASK             0x00000007u
#define RVM_CARVE_PENDING_SHIFT         8u
#define RVM_CARVE_PENDING_MASK          0x00000100u
#define RVM_CARVE_WAYS_MAX              4u

/* error-record queue, reading RVM_REG_ERR_ADDR_HI removes the head record */
#define RVM_REG_ERR_STATUS              0x080u
#define RVM_REG_ERR_OVERFLOW            0x084u
#define RVM_REG_ERR_INFO                0x088u
#define RVM_REG_ERR_ADDR_LO             0x08Cu
#define RVM_REG_ERR_ADDR_HI             0x090u

#define RVM_ERR_STATUS_COUNT_SHIFT      0u
#define RVM_ERR_STATUS_COUNT_MASK       0x000000FFu
#define RVM_ERR_OVERFLOW_COUNT_SHIFT    0u
#define RVM_ERR_OVERFLOW_COUNT_MASK     0x0000FFFFu

#define RVM_ERR_INFO_EVENT_SHIFT        0u
#define RVM_ERR_INFO_EVENT_MASK         0x0000000Fu
#define RVM_ERR_INFO_UNIT_SHIFT         4u
#define RVM_ERR_INFO_UNIT_MASK          0x00000030u
#define RVM_ERR_INFO_INDEX_SHIFT        8u
#define RVM_ERR_INFO_INDEX_MASK         0x00000F00u
#define RVM_ERR_INFO_WARP_SHIFT         16u
#define RVM_ERR_INFO_WARP_MASK          0x003F0000u
#define RVM_ERR_INFO_WARP_VALID_SHIFT   22u
#define RVM_ERR_INFO_WARP_VALID_MASK    0x00400000u
#define RVM_ERR_INFO_UNCONTAINED_SHIFT  23u
#define RVM_ERR_INFO_UNCONTAINED_MASK   0x00800000u
#define RVM_ERR_INFO_VALID_SHIFT        31u
#define RVM_ERR_INFO_VALID_MASK         0x80000000u

#define RVM_ERR_ADDR_LO_ADDR_SHIFT      0u
#define RVM_ERR_ADDR_LO_ADDR_MASK       0xFFFFFFFFu
#define RVM_ERR_ADDR_HI_ADDR_SHIFT      0u
#define RVM_ERR_ADDR_HI_ADDR_MASK       0x000000FFu
#define RVM_ERR_ADDR_HI_SYNDROME_SHIFT  8u
#define RVM_ERR_ADDR_HI_SYNDROME_MASK   0x0000FF00u

/* ERR_INFO.EVENT values */
#define RVM_EVENT_MALFORMED             0u
#define RVM_EVENT_L1_PARITY             1u
#define RVM_EVENT_SHM_PARITY            2u
#define RVM_EVENT_ECC_SINGLE            3u
#define RVM_EVENT_ECC_DOUBLE            4u
#define RVM_EVENT_TAG_SINGLE            5u
#define RVM_EVENT_TAG_DOUBLE            6u
#define RVM_EVENT_AXI_READ              7u
#define RVM_EVENT_POISON_READ           8u
#define RVM_EVENT_AXI_WRITE             9u
#define RVM_EVENT_LOST_WRITE            10u
#define RVM_EVENT_POISON_WRITE          11u

/* ERR_INFO.UNIT values */
#define RVM_UNIT_L1                     0u
#define RVM_UNIT_SLICE                  1u
#define RVM_UNIT_PORT                   2u

/* interrupts, the same bits in status and enable */
#define RVM_REG_IRQ_STATUS              0x0A0u
#define RVM_REG_IRQ_ENABLE              0x0A4u

#define RVM_IRQ_RECORD_SHIFT            0u
#define RVM_IRQ_RECORD_MASK             0x00000001u
#define RVM_IRQ_OVERFLOW_SHIFT          1u
#define RVM_IRQ_OVERFLOW_MASK           0x00000002u
#define RVM_IRQ_FATAL_SHIFT             2u
#define RVM_IRQ_FATAL_MASK              0x00000004u
#define RVM_IRQ_MAINT_SHIFT             3u
#define RVM_IRQ_MAINT_MASK              0x00000008u
#define RVM_IRQ_UNCORRECTABLE_SHIFT     4u
#define RVM_IRQ_UNCORRECTABLE_MASK      0x00000010u

/* maintenance, a write of RVM_REG_MAINT_CMD starts an operation */
#define RVM_REG_MAINT_CMD               0x100u
#define RVM_REG_MAINT_STATUS            0x104u
#define RVM_REG_MAINT_RANGE_BASE        0x108u
#define RVM_REG_MAINT_RANGE_LIMIT       0x10Cu
#define RVM_REG_MAINT_RANGE_HI          0x114u

#define RVM_MAINT_CMD_OP_SHIFT          0u
#define RVM_MAINT_CMD_OP_MASK           0x00000003u
#define RVM_MAINT_OP_WB_ALL             0u
#define RVM_MAINT_OP_INV_ALL            1u
#define RVM_MAINT_OP_INV_RANGE          2u

#define RVM_MAINT_STATUS_BUSY_SHIFT     0u
#define RVM_MAINT_STATUS_BUSY_MASK      0x00000001u
#define RVM_MAINT_STATUS_DONE_SHIFT     1u
#define RVM_MAINT_STATUS_DONE_MASK      0x00000002u
#define RVM_MAINT_STATUS_ERRORS_SHIFT   16u
#define RVM_MAINT_STATUS_ERRORS_MASK    0xFFFF0000u

#define RVM_MAINT_RANGE_ADDR_SHIFT      7u
#define RVM_MAINT_RANGE_ADDR_MASK       0xFFFFFF80u
#define RVM_MAINT_RANGE_HI_BASE_SHIFT   0u
#define RVM_MAINT_RANGE_HI_BASE_MASK    0x000000FFu
#define RVM_MAINT_RANGE_HI_LIMIT_SHIFT  8u
#define RVM_MAINT_RANGE_HI_LIMIT_MASK   0x0000FF00u

/* patrol scrubber */
#define RVM_REG_SCRUB_INTERVAL          0x110u

#define RVM_SCRUB_INTERVAL_CYCLES_SHIFT 0u
#define RVM_SCRUB_INTERVAL_CYCLES_MASK  0x0000FFFFu

/* event counters, 48 bits, reading LO captures the HI half */
#define RVM_REG_COUNTER_CTRL            0x1F0u
#define RVM_REG_COUNTER_LO(n)           (0x200u + 8u * (unsigned)(n))
#define RVM_REG_COUNTER_HI(n)           (0x204u + 8u * (unsigned)(n))

#define RVM_COUNTER_CTRL_FREEZE_SHIFT   0u
#define RVM_COUNTER_CTRL_FREEZE_MASK    0x00000001u
#define RVM_COUNTER_CTRL_CLEAR_SHIFT    1u
#define RVM_COUNTER_CTRL_CLEAR_MASK     0x00000002u
#define RVM_COUNTER_HI_VALUE_MASK       0x0000FFFFu

#define RVM_COUNTER_L1_HIT              0u
#define RVM_COUNTER_L1_MISS             1u
#define RVM_COUNTER_L2_HIT              2u
#define RVM_COUNTER_L2_MISS             3u
#define RVM_COUNTER_AXI_READ_BEATS      4u
#define RVM_COUNTER_AXI_WRITE_BEATS     5u
#define RVM_COUNTER_ECC_CORRECTED       6u
#define RVM_COUNTER_ECC_UNCORRECTABLE   7u
#define RVM_COUNTER_L1_PARITY           8u
#define RVM_COUNTER_L2_REPLAY           9u
#define RVM_COUNTER_XBAR_STALL          10u
#define RVM_COUNTER_MAINT_DONE          11u
#define RVM_COUNTER_SCRUB_PASS          12u
#define RVM_COUNTER_SCRUB_CORRECTED     13u
#define RVM_COUNTER_SCRUB_UNCORRECTABLE 14u
#define RVM_COUNTERS                    15u

/* reset values */
#define RVM_VERSION_RESET               0x00000100u
#define RVM_APERTURE_BASE_RESET         0x00000000u
#define RVM_APERTURE_LIMIT_RESET        0x0FFFFFFFu
#define RVM_HASH_RESET                  0x00000000u
#define RVM_CARVE_RESET                 0x00000004u
#define RVM_IRQ_ENABLE_RESET            0x00000000u
#define RVM_MAINT_CMD_RESET             0x00000000u
#define RVM_MAINT_STATUS_RESET          0x00000000u
#define RVM_SCRUB_INTERVAL_RESET        0x00000000u
#define RVM_COUNTER_CTRL_RESET          0x00000000u

#endif
