// ============================================================================
// csh_nvme_regs.h
// BAR0 and firmware APB register map
// ============================================================================

#ifndef CSH_NVME_REGS_H
#define CSH_NVME_REGS_H

#include <stdint.h>

// ----------------------------------------------------------------------------
// Field access
// ----------------------------------------------------------------------------
#define CSH_FIELD_MASK(f)      ((uint32_t)((((uint64_t)1 << f##_W) - 1u) << f##_LSB))
#define CSH_FIELD_MASK64(f)    ((((uint64_t)1 << f##_W) - 1u) << f##_LSB)
#define CSH_FIELD_GET(f, v)    (((uint32_t)(v) & CSH_FIELD_MASK(f)) >> f##_LSB)
#define CSH_FIELD_PUT(f, x)    (((uint32_t)(x) << f##_LSB) & CSH_FIELD_MASK(f))
#define CSH_FIELD_GET64(f, v)  (((uint64_t)(v) & CSH_FIELD_MASK64(f)) >> f##_LSB)
#define CSH_BAR0_SQ_TDBL(y)    (CSH_BAR0_DB_BASE + CSH_BAR0_DB_STRIDE * (y) + CSH_BAR0_DB_SQ_OFS)
#define CSH_BAR0_CQ_HDBL(y)    (CSH_BAR0_DB_BASE + CSH_BAR0_DB_STRIDE * (y) + CSH_BAR0_DB_CQ_OFS)
#define CSH_BAR0_MSIX_ENTRY(v) (CSH_BAR0_MSIX_TABLE + CSH_BAR0_MSIX_ENTRY_BYTES * (v))
#define CSH_APB_NS(n)          (CSH_APB_NS_BASE + CSH_APB_NS_STRIDE * (n))
#define CSH_APB_MBOX_SQE_DW(i) (CSH_APB_MBOX_SQE + 4u * (i))
#define CSH_APB_ABT(s)         (CSH_APB_ABT_BASE + CSH_APB_ABT_STRIDE * (s))

// ============================================================================
// BAR0
// ============================================================================

// ----------------------------------------------------------------------------
// Controller register offsets
// ----------------------------------------------------------------------------
#define CSH_BAR0_CAP                0x0000u
#define CSH_BAR0_CAP_HI             0x0004u
#define CSH_BAR0_VS                 0x0008u
#define CSH_BAR0_INTMS              0x000Cu
#define CSH_BAR0_INTMC              0x0010u
#define CSH_BAR0_CC                 0x0014u
#define CSH_BAR0_CSTS               0x001Cu
#define CSH_BAR0_NSSR               0x0020u
#define CSH_BAR0_AQA                0x0024u
#define CSH_BAR0_ASQ                0x0028u
#define CSH_BAR0_ASQ_HI             0x002Cu
#define CSH_BAR0_ACQ                0x0030u
#define CSH_BAR0_ACQ_HI             0x0034u

// ----------------------------------------------------------------------------
// CAP fields, bit positions in the 64-bit register
// ----------------------------------------------------------------------------
#define CSH_BAR0_CAP_MQES_LSB       0
#define CSH_BAR0_CAP_MQES_W         16
#define CSH_BAR0_CAP_CQR_LSB        16
#define CSH_BAR0_CAP_CQR_W          1
#define CSH_BAR0_CAP_AMS_LSB        17
#define CSH_BAR0_CAP_AMS_W          2
#define CSH_BAR0_CAP_TO_LSB         24
#define CSH_BAR0_CAP_TO_W           8
#define CSH_BAR0_CAP_DSTRD_LSB      32
#define CSH_BAR0_CAP_DSTRD_W        4
#define CSH_BAR0_CAP_NSSRS_LSB      36
#define CSH_BAR0_CAP_NSSRS_W        1
#define CSH_BAR0_CAP_CSS_LSB        37
#define CSH_BAR0_CAP_CSS_W          8
#define CSH_BAR0_CAP_BPS_LSB        45
#define CSH_BAR0_CAP_BPS_W          1
#define CSH_BAR0_CAP_MPSMIN_LSB     48
#define CSH_BAR0_CAP_MPSMIN_W       4
#define CSH_BAR0_CAP_MPSMAX_LSB     52
#define CSH_BAR0_CAP_MPSMAX_W       4

// ----------------------------------------------------------------------------
// CAP values
// ----------------------------------------------------------------------------
// TO is in units of 500 ms, so 14h gives the host 10 s for every RDY change.
#define CSH_BAR0_CAP_MQES_VAL       0x0FFFu
#define CSH_BAR0_CAP_AMS_VAL        1u
#define CSH_BAR0_CAP_TO_VAL         0x14u
#define CSH_BAR0_CAP_CSS_VAL        0x01u
#define CSH_BAR0_CAP_RESET          0x0000002014030FFFull
#define CSH_BAR0_VS_RESET           0x00010400u

// ----------------------------------------------------------------------------
// CC fields
// ----------------------------------------------------------------------------
#define CSH_BAR0_CC_EN_LSB          0
#define CSH_BAR0_CC_EN_W            1
#define CSH_BAR0_CC_CSS_LSB         4
#define CSH_BAR0_CC_CSS_W           3
#define CSH_BAR0_CC_MPS_LSB         7
#define CSH_BAR0_CC_MPS_W           4
#define CSH_BAR0_CC_AMS_LSB         11
#define CSH_BAR0_CC_AMS_W           3
#define CSH_BAR0_CC_SHN_LSB         14
#define CSH_BAR0_CC_SHN_W           2
#define CSH_BAR0_CC_IOSQES_LSB      16
#define CSH_BAR0_CC_IOSQES_W        4
#define CSH_BAR0_CC_IOCQES_LSB      20
#define CSH_BAR0_CC_IOCQES_W        4
#define CSH_BAR0_CC_RESET           0x00000000u
#define CSH_BAR0_CC_WMASK           0x00FFFFF1u

// ----------------------------------------------------------------------------
// CC codes
// ----------------------------------------------------------------------------
#define CSH_BAR0_CC_CSS_NVM         0u
#define CSH_BAR0_CC_MPS_4K          0u
#define CSH_BAR0_CC_AMS_RR          0u
#define CSH_BAR0_CC_AMS_WRR         1u
#define CSH_BAR0_CC_SHN_NONE        0u
#define CSH_BAR0_CC_SHN_NORMAL      1u
#define CSH_BAR0_CC_SHN_ABRUPT      2u
#define CSH_BAR0_CC_IOSQES_VAL      6u
#define CSH_BAR0_CC_IOCQES_VAL      4u

// ----------------------------------------------------------------------------
// CSTS fields
// ----------------------------------------------------------------------------
#define CSH_BAR0_CSTS_RDY_LSB       0
#define CSH_BAR0_CSTS_RDY_W         1
#define CSH_BAR0_CSTS_CFS_LSB       1
#define CSH_BAR0_CSTS_CFS_W         1
#define CSH_BAR0_CSTS_SHST_LSB      2
#define CSH_BAR0_CSTS_SHST_W        2
#define CSH_BAR0_CSTS_NSSRO_LSB     4
#define CSH_BAR0_CSTS_NSSRO_W       1
#define CSH_BAR0_CSTS_PP_LSB        5
#define CSH_BAR0_CSTS_PP_W          1
#define CSH_BAR0_CSTS_RESET         0x00000000u
#define CSH_BAR0_SHST_NORMAL        0u
#define CSH_BAR0_SHST_OCCURRING     1u
#define CSH_BAR0_SHST_COMPLETE      2u

// ----------------------------------------------------------------------------
// AQA, ASQ and ACQ fields
// ----------------------------------------------------------------------------
#define CSH_BAR0_AQA_ASQS_LSB       0
#define CSH_BAR0_AQA_ASQS_W         12
#define CSH_BAR0_AQA_ACQS_LSB       16
#define CSH_BAR0_AQA_ACQS_W         12
#define CSH_BAR0_AQA_WMASK          0x0FFF0FFFu
#define CSH_BAR0_AQ_BASE_LSB        12
#define CSH_BAR0_AQ_BASE_W          52
#define CSH_BAR0_AQ_BASE_WMASK      0xFFFFF000u

// ----------------------------------------------------------------------------
// Doorbells
// ----------------------------------------------------------------------------
#define CSH_BAR0_DB_BASE            0x1000u
#define CSH_BAR0_DB_LIMIT           0x1FFFu
#define CSH_BAR0_DB_STRIDE          8
#define CSH_BAR0_DB_SQ_OFS          0
#define CSH_BAR0_DB_CQ_OFS          4
#define CSH_BAR0_DB_IDX_LSB         3
#define CSH_BAR0_DB_IDX_W           9
#define CSH_BAR0_DB_CQ_BIT          2

// ----------------------------------------------------------------------------
// MSI-X table and PBA
// ----------------------------------------------------------------------------
#define CSH_BAR0_MSIX_TABLE         0x2000u
#define CSH_BAR0_MSIX_LIMIT         0x2FFFu
#define CSH_BAR0_MSIX_ENTRY_BYTES   16
#define CSH_BAR0_MSIX_IDX_LSB       4
#define CSH_BAR0_MSIX_IDX_W         8
#define CSH_BAR0_MSIX_ADDR_LO       0
#define CSH_BAR0_MSIX_ADDR_HI       4
#define CSH_BAR0_MSIX_DATA          8
#define CSH_BAR0_MSIX_VCTRL         12
#define CSH_BAR0_MSIX_MASK_LSB      0
#define CSH_BAR0_MSIX_MASK_W        1
#define CSH_BAR0_MSIX_VCTRL_RESET   0x00000001u
#define CSH_BAR0_MSIX_ADDR_LO_WMASK 0xFFFFFFFCu
#define CSH_BAR0_MSIX_PBA           0x3000u
#define CSH_BAR0_MSIX_PBA_LIMIT     0x3FFFu
#define CSH_BAR0_MSIX_PBA_DWORDS    2


// ============================================================================
// Firmware APB
// ============================================================================

// ----------------------------------------------------------------------------
// Identification and controller state
// ----------------------------------------------------------------------------
#define CSH_APB_ID                   0x000u
#define CSH_APB_HWSTAT               0x004u
#define CSH_APB_CC                   0x008u
#define CSH_APB_EVT_STATUS           0x010u
#define CSH_APB_EVT_ENABLE           0x014u
#define CSH_APB_SHN_ACK              0x018u
#define CSH_APB_ARB                  0x020u
#define CSH_APB_AGG_TICK             0x024u

#define CSH_APB_ID_VAL               0x43530100u

#define CSH_APB_HWSTAT_STATE_LSB     0
#define CSH_APB_HWSTAT_STATE_W       3

#define CSH_APB_SHN_ACK_LSB          0
#define CSH_APB_SHN_ACK_W            1

// ----------------------------------------------------------------------------
// Controller state codes
// ----------------------------------------------------------------------------
#define CSH_APB_STATE_DISABLED       0u
#define CSH_APB_STATE_READY          1u
#define CSH_APB_STATE_DISABLING      2u
#define CSH_APB_STATE_SHN_NORMAL     3u
#define CSH_APB_STATE_SHN_ABRUPT     4u
#define CSH_APB_STATE_FAILED         5u

// ----------------------------------------------------------------------------
// Event bits
// ----------------------------------------------------------------------------
// MBOX and DMA_RET follow the FIFO levels and ignore writes. Every other bit
// is sticky and cleared by writing one.
#define CSH_APB_EVT_MBOX             0
#define CSH_APB_EVT_DMA_RET          1
#define CSH_APB_EVT_QOP_DONE         2
#define CSH_APB_EVT_DB_ERR           3
#define CSH_APB_EVT_XFER_ERR         4
#define CSH_APB_EVT_FWCPL_DROP       5
#define CSH_APB_EVT_ENABLED          6
#define CSH_APB_EVT_DISABLING        7
#define CSH_APB_EVT_SHN_NORMAL       8
#define CSH_APB_EVT_SHN_ABRUPT       9
#define CSH_APB_EVT_BAD_CONFIG       10
#define CSH_APB_EVT_FATAL            11
#define CSH_APB_EVT_DISABLED         12
#define CSH_APB_EVT_ABORT            13
#define CSH_APB_EVT_W                14
#define CSH_APB_EVT_LEVEL_MASK       0x00000003u
#define CSH_APB_EVT_W1C_MASK         0x00003FFCu

// ----------------------------------------------------------------------------
// Arbitration and aggregation tick
// ----------------------------------------------------------------------------
#define CSH_APB_ARB_AB_LSB           0
#define CSH_APB_ARB_AB_W             3
#define CSH_APB_ARB_LPW_LSB          8
#define CSH_APB_ARB_LPW_W            8
#define CSH_APB_ARB_MPW_LSB          16
#define CSH_APB_ARB_MPW_W            8
#define CSH_APB_ARB_HPW_LSB          24
#define CSH_APB_ARB_HPW_W            8
#define CSH_APB_ARB_RESET            0x00000000u
#define CSH_APB_ARB_AB_NO_LIMIT      7u

// A tick of 32,000 cycles is 100 us at 320 MHz, the unit of the NVMe
// aggregation time.
#define CSH_APB_AGG_TICK_LSB         0
#define CSH_APB_AGG_TICK_W           16
#define CSH_APB_AGG_TICK_RESET       32000u

// ----------------------------------------------------------------------------
// Doorbell error capture
// ----------------------------------------------------------------------------
#define CSH_APB_DBERR_INFO           0x030u
#define CSH_APB_DBERR_VALUE          0x034u

#define CSH_APB_DBERR_QID_LSB        0
#define CSH_APB_DBERR_QID_W          6
#define CSH_APB_DBERR_SQ_LSB         12
#define CSH_APB_DBERR_SQ_W           1
#define CSH_APB_DBERR_REASON_LSB     16
#define CSH_APB_DBERR_REASON_W       2
#define CSH_APB_DBERR_OVERFLOW_LSB   31
#define CSH_APB_DBERR_OVERFLOW_W     1

#define CSH_APB_DBERR_ABSENT         0u
#define CSH_APB_DBERR_SIZE           1u
#define CSH_APB_DBERR_BEYOND         2u
#define CSH_APB_DBERR_NOT_READY      3u

// ----------------------------------------------------------------------------
// Transfer error capture
// ----------------------------------------------------------------------------
#define CSH_APB_ERR_INFO             0x040u
#define CSH_APB_ERR_ADDR_LO          0x044u
#define CSH_APB_ERR_ADDR_HI          0x048u

#define CSH_APB_ERR_KIND_LSB         0
#define CSH_APB_ERR_KIND_W           3
#define CSH_APB_ERR_BUF_LSB          4
#define CSH_APB_ERR_BUF_W            1
#define CSH_APB_ERR_RESP_LSB         6
#define CSH_APB_ERR_RESP_W           2
#define CSH_APB_ERR_CTX_LSB          8
#define CSH_APB_ERR_CTX_W            8
#define CSH_APB_ERR_OVERFLOW_LSB     31
#define CSH_APB_ERR_OVERFLOW_W       1

#define CSH_APB_ERR_SQ_FETCH         0u
#define CSH_APB_ERR_PRP_LIST         1u
#define CSH_APB_ERR_DATA_READ        2u
#define CSH_APB_ERR_DATA_WRITE       3u
#define CSH_APB_ERR_CQ_WRITE         4u
#define CSH_APB_ERR_MSIX_WRITE       5u
#define CSH_APB_ERR_BUF_READ         6u
#define CSH_APB_ERR_BUF_WRITE        7u

// ----------------------------------------------------------------------------
// Queue primitives
// ----------------------------------------------------------------------------
#define CSH_APB_QOP_BASE_LO          0x060u
#define CSH_APB_QOP_BASE_HI          0x064u
#define CSH_APB_QOP_SIZE             0x068u
#define CSH_APB_QOP_ATTR             0x06Cu
#define CSH_APB_QOP_AGG              0x070u
#define CSH_APB_QOP_CTRL             0x074u
#define CSH_APB_QOP_STATUS           0x078u

#define CSH_APB_QOP_BASE_LO_WMASK    0xFFFFF000u
#define CSH_APB_QOP_SIZE_LSB         0
#define CSH_APB_QOP_SIZE_W           12
#define CSH_APB_QOP_CQID_LSB         0
#define CSH_APB_QOP_CQID_W           6
#define CSH_APB_QOP_QPRIO_LSB        8
#define CSH_APB_QOP_QPRIO_W          2
#define CSH_APB_QOP_IV_LSB           16
#define CSH_APB_QOP_IV_W             6
#define CSH_APB_QOP_IEN_LSB          24
#define CSH_APB_QOP_IEN_W            1
#define CSH_APB_QOP_THR_LSB          0
#define CSH_APB_QOP_THR_W            8
#define CSH_APB_QOP_TIME_LSB         8
#define CSH_APB_QOP_TIME_W           8
#define CSH_APB_QOP_CD_LSB           16
#define CSH_APB_QOP_CD_W             1
#define CSH_APB_QOP_OP_LSB           0
#define CSH_APB_QOP_OP_W             3
#define CSH_APB_QOP_QID_LSB          8
#define CSH_APB_QOP_QID_W            6
#define CSH_APB_QOP_GO_LSB           31
#define CSH_APB_QOP_GO_W             1
#define CSH_APB_QOP_BUSY_LSB         0
#define CSH_APB_QOP_BUSY_W           1
#define CSH_APB_QOP_RESULT_LSB       8
#define CSH_APB_QOP_RESULT_W         2

#define CSH_APB_QOP_CREATE_SQ        0u
#define CSH_APB_QOP_CREATE_CQ        1u
#define CSH_APB_QOP_DELETE_SQ        2u
#define CSH_APB_QOP_DELETE_CQ        3u
#define CSH_APB_QOP_SET_AGG          4u

#define CSH_APB_QOP_OK               0u
#define CSH_APB_QOP_REFUSED          1u
#define CSH_APB_QOP_BAD_QID          2u

#define CSH_APB_QPRIO_URGENT         0u
#define CSH_APB_QPRIO_HIGH           1u
#define CSH_APB_QPRIO_MEDIUM         2u
#define CSH_APB_QPRIO_LOW            3u

// ----------------------------------------------------------------------------
// Namespace table
// ----------------------------------------------------------------------------
#define CSH_APB_NS_BASE              0x080u
#define CSH_APB_NS_STRIDE            16
#define CSH_APB_NS_CFG               0
#define CSH_APB_NS_NSZE_LO           4
#define CSH_APB_NS_NSZE_HI           8

#define CSH_APB_NS_ACTIVE_LSB        0
#define CSH_APB_NS_ACTIVE_W          1
#define CSH_APB_NS_LBA4K_LSB         4
#define CSH_APB_NS_LBA4K_W           1

// ----------------------------------------------------------------------------
// Mailbox
// ----------------------------------------------------------------------------
#define CSH_APB_MBOX_COUNT           0x200u
#define CSH_APB_MBOX_INFO            0x204u
#define CSH_APB_MBOX_POP             0x208u
#define CSH_APB_MBOX_SQE             0x240u
#define CSH_APB_MBOX_SQE_DWORDS      16
#define CSH_APB_MBOX_DEPTH           16

#define CSH_APB_MBOX_COUNT_LSB       0
#define CSH_APB_MBOX_COUNT_W         5
#define CSH_APB_MBOX_CTX_LSB         0
#define CSH_APB_MBOX_CTX_W           8
#define CSH_APB_MBOX_SQID_LSB        8
#define CSH_APB_MBOX_SQID_W          6
#define CSH_APB_MBOX_SEQ_LSB         16
#define CSH_APB_MBOX_SEQ_W           16
#define CSH_APB_MBOX_POP_LSB         0
#define CSH_APB_MBOX_POP_W           1

// ----------------------------------------------------------------------------
// Firmware completion
// ----------------------------------------------------------------------------
#define CSH_APB_FWCPL_CTX            0x300u
#define CSH_APB_FWCPL_STATUS         0x304u
#define CSH_APB_FWCPL_DW0            0x308u
#define CSH_APB_FWCPL_DW1            0x30Cu
#define CSH_APB_FWCPL_NDMA           0x310u
#define CSH_APB_FWCPL_CTRL           0x314u

#define CSH_APB_FWCPL_CTX_LSB        0
#define CSH_APB_FWCPL_CTX_W          8
#define CSH_APB_FWCPL_STATUS_LSB     0
#define CSH_APB_FWCPL_STATUS_W       15
#define CSH_APB_FWCPL_NDMA_LSB       0
#define CSH_APB_FWCPL_NDMA_W         7
#define CSH_APB_FWCPL_GO_LSB         0
#define CSH_APB_FWCPL_GO_W           1
#define CSH_APB_FWCPL_DROP_CTX_LSB   8
#define CSH_APB_FWCPL_DROP_CTX_W     8

// ----------------------------------------------------------------------------
// Firmware DMA request and return
// ----------------------------------------------------------------------------
#define CSH_APB_FWDMA_CTX            0x340u
#define CSH_APB_FWDMA_TOTAL          0x344u
#define CSH_APB_FWDMA_CHUNK          0x348u
#define CSH_APB_FWDMA_BYTES          0x34Cu
#define CSH_APB_FWDMA_BUFADDR        0x350u
#define CSH_APB_FWDMA_DIR            0x354u
#define CSH_APB_FWDMA_CTRL           0x358u
#define CSH_APB_FWDMA_RET_COUNT      0x360u
#define CSH_APB_FWDMA_RET            0x364u
#define CSH_APB_FWDMA_RET_POP        0x368u
#define CSH_APB_FWDMA_DEPTH          16

#define CSH_APB_FWDMA_CTX_LSB        0
#define CSH_APB_FWDMA_CTX_W          8
#define CSH_APB_FWDMA_TOTAL_LSB      0
#define CSH_APB_FWDMA_TOTAL_W        19
#define CSH_APB_FWDMA_CHUNK_LSB      0
#define CSH_APB_FWDMA_CHUNK_W        6
#define CSH_APB_FWDMA_BYTES_LSB      0
#define CSH_APB_FWDMA_BYTES_W        13
#define CSH_APB_FWDMA_BUFADDR_WMASK  0xFFFFF000u
#define CSH_APB_FWDMA_DIR_LSB        0
#define CSH_APB_FWDMA_DIR_W          1
#define CSH_APB_FWDMA_GO_LSB         0
#define CSH_APB_FWDMA_GO_W           1
#define CSH_APB_FWDMA_RET_COUNT_LSB  0
#define CSH_APB_FWDMA_RET_COUNT_W    5
#define CSH_APB_FWDMA_RET_CTX_LSB    0
#define CSH_APB_FWDMA_RET_CTX_W      8
#define CSH_APB_FWDMA_RET_CHUNK_LSB  8
#define CSH_APB_FWDMA_RET_CHUNK_W    6
#define CSH_APB_FWDMA_RET_STATUS_LSB 16
#define CSH_APB_FWDMA_RET_STATUS_W   15
#define CSH_APB_FWDMA_RET_POP_LSB    0
#define CSH_APB_FWDMA_RET_POP_W      1

#define CSH_APB_DMA_DIR_TO_HOST      0u
#define CSH_APB_DMA_DIR_FROM_HOST    1u

// ----------------------------------------------------------------------------
// Abort slots
// ----------------------------------------------------------------------------
#define CSH_APB_ABT_BASE             0x400u
#define CSH_APB_ABT_STRIDE           16
#define CSH_APB_ABT_ID               0
#define CSH_APB_ABT_SEQ              4
#define CSH_APB_ABT_CTRL             8
#define CSH_APB_ABT_STATE            12

#define CSH_APB_ABT_CID_LSB          0
#define CSH_APB_ABT_CID_W            16
#define CSH_APB_ABT_SQID_LSB         16
#define CSH_APB_ABT_SQID_W           6
#define CSH_APB_ABT_SEQ_LSB          0
#define CSH_APB_ABT_SEQ_W            16
#define CSH_APB_ABT_ARM_LSB          0
#define CSH_APB_ABT_ARM_W            1
#define CSH_APB_ABT_DISARM_LSB       1
#define CSH_APB_ABT_DISARM_W         1
#define CSH_APB_ABT_STATE_LSB        0
#define CSH_APB_ABT_STATE_W          3

#define CSH_APB_ABT_IDLE             0u
#define CSH_APB_ABT_ARMED            1u
#define CSH_APB_ABT_ABORTED          2u
#define CSH_APB_ABT_COMPLETED        3u
#define CSH_APB_ABT_EXPIRED          4u

// An armed slot expires once this many entries were numbered after its own.
#define CSH_APB_ABT_EXPIRY           16384

#endif
