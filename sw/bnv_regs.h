/* Barbet-NVMe register map: host BAR0 per function and firmware APB */
#ifndef BNV_REGS_H
#define BNV_REGS_H

#include <stdint.h>

/* Field helpers */
#define BNV_FIELD_MASK(shift, width) ((((uint64_t)1 << (width)) - 1) << (shift))
#define BNV_FIELD_GET(value, shift, width) \
    (((uint64_t)(value) >> (shift)) & (((uint64_t)1 << (width)) - 1))

/* ------------------------------------------------------------------------- */
/* Host view: BAR0 of every function                                         */
/* ------------------------------------------------------------------------- */

#define BNV_BAR0_SIZE UINT32_C(0x8000)
#define BNV_NUM_FUNC 64u

#define BNV_BAR_CAP UINT32_C(0x0000)
#define BNV_BAR_VS UINT32_C(0x0008)
#define BNV_BAR_INTMS UINT32_C(0x000c)
#define BNV_BAR_INTMC UINT32_C(0x0010)
#define BNV_BAR_CC UINT32_C(0x0014)
#define BNV_BAR_CSTS UINT32_C(0x001c)
#define BNV_BAR_NSSR UINT32_C(0x0020)
#define BNV_BAR_AQA UINT32_C(0x0024)
#define BNV_BAR_ASQ UINT32_C(0x0028)
#define BNV_BAR_ACQ UINT32_C(0x0030)
#define BNV_BAR_MSIX_TABLE UINT32_C(0x4000)
#define BNV_BAR_MSIX_PBA UINT32_C(0x5000)

/* Doorbells, stride 8 bytes (CAP.DSTRD = 0) */
#define BNV_BAR_DB_BASE UINT32_C(0x1000)
#define BNV_BAR_SQ_TAIL_DB(q) (BNV_BAR_DB_BASE + UINT32_C(8) * (uint32_t)(q))
#define BNV_BAR_CQ_HEAD_DB(q) (BNV_BAR_DB_BASE + UINT32_C(8) * (uint32_t)(q) + UINT32_C(4))

/* CAP, 64 bits */
#define BNV_CAP_MQES_SHIFT 0
#define BNV_CAP_MQES_WIDTH 16
#define BNV_CAP_CQR_SHIFT 16
#define BNV_CAP_CQR_WIDTH 1
#define BNV_CAP_AMS_SHIFT 17
#define BNV_CAP_AMS_WIDTH 2
#define BNV_CAP_TO_SHIFT 24
#define BNV_CAP_TO_WIDTH 8
#define BNV_CAP_DSTRD_SHIFT 32
#define BNV_CAP_DSTRD_WIDTH 4
#define BNV_CAP_NSSRS_SHIFT 36
#define BNV_CAP_NSSRS_WIDTH 1
#define BNV_CAP_CSS_SHIFT 37
#define BNV_CAP_CSS_WIDTH 8
#define BNV_CAP_MPSMIN_SHIFT 48
#define BNV_CAP_MPSMIN_WIDTH 4
#define BNV_CAP_MPSMAX_SHIFT 52
#define BNV_CAP_MPSMAX_WIDTH 4

/* VS */
#define BNV_VS_VALUE UINT32_C(0x00020400)

/* CC */
#define BNV_CC_EN_SHIFT 0
#define BNV_CC_EN_WIDTH 1
#define BNV_CC_CSS_SHIFT 4
#define BNV_CC_CSS_WIDTH 3
#define BNV_CC_MPS_SHIFT 7
#define BNV_CC_MPS_WIDTH 4
#define BNV_CC_AMS_SHIFT 11
#define BNV_CC_AMS_WIDTH 3
#define BNV_CC_SHN_SHIFT 14
#define BNV_CC_SHN_WIDTH 2
#define BNV_CC_IOSQES_SHIFT 16
#define BNV_CC_IOSQES_WIDTH 4
#define BNV_CC_IOCQES_SHIFT 20
#define BNV_CC_IOCQES_WIDTH 4
#define BNV_CC_AMS_RR 0u
#define BNV_CC_AMS_WRR_URGENT 1u
#define BNV_CC_SHN_NONE 0u
#define BNV_CC_SHN_NORMAL 1u
#define BNV_CC_SHN_ABRUPT 2u

/* CSTS */
#define BNV_CSTS_RDY_SHIFT 0
#define BNV_CSTS_RDY_WIDTH 1
#define BNV_CSTS_CFS_SHIFT 1
#define BNV_CSTS_CFS_WIDTH 1
#define BNV_CSTS_SHST_SHIFT 2
#define BNV_CSTS_SHST_WIDTH 2
#define BNV_CSTS_SHST_NORMAL 0u
#define BNV_CSTS_SHST_OCCURRING 1u
#define BNV_CSTS_SHST_COMPLETE 2u

/* AQA */
#define BNV_AQA_ASQS_SHIFT 0
#define BNV_AQA_ASQS_WIDTH 12
#define BNV_AQA_ACQS_SHIFT 16
#define BNV_AQA_ACQS_WIDTH 12

/* ASQ and ACQ, 64 bits, bits 11:0 read zero */
#define BNV_AQ_BASE_MASK UINT64_C(0xfffffffffffff000)

/* MSI-X table, 32 entries of 16 bytes */
#define BNV_MSIX_VECTORS 32u
#define BNV_MSIX_ENTRY_SIZE UINT32_C(16)
#define BNV_MSIX_ENTRY(v) (BNV_BAR_MSIX_TABLE + BNV_MSIX_ENTRY_SIZE * (uint32_t)(v))
#define BNV_MSIX_ADDR_LO UINT32_C(0x0)
#define BNV_MSIX_ADDR_HI UINT32_C(0x4)
#define BNV_MSIX_DATA UINT32_C(0x8)
#define BNV_MSIX_CTRL UINT32_C(0xc)
#define BNV_MSIX_CTRL_MASK_SHIFT 0
#define BNV_MSIX_CTRL_MASK_WIDTH 1

/* ------------------------------------------------------------------------- */
/* Firmware view: APB                                                        */
/* ------------------------------------------------------------------------- */

/* Global registers */
#define BNV_FW_ID UINT32_C(0x0000)
#define BNV_FW_QSCALE UINT32_C(0x0004)
#define BNV_FW_CAP_MQES UINT32_C(0x0008)
#define BNV_FW_CAP_MISC UINT32_C(0x000c)
#define BNV_FW_READ_TIMEOUT UINT32_C(0x0010)
#define BNV_FW_QUARANTINE_TIMEOUT UINT32_C(0x0014)
#define BNV_FW_TIMEOUT_UNIT UINT32_C(0x0018)
#define BNV_FW_EVQ_STATUS UINT32_C(0x0020)
#define BNV_FW_EVQ_POP UINT32_C(0x0024)
#define BNV_FW_EVQ_INFO UINT32_C(0x0028)
#define BNV_FW_IRQ_EN UINT32_C(0x002c)
#define BNV_FW_RX_DROP_COUNT UINT32_C(0x0030)
#define BNV_FW_SHN_ACK UINT32_C(0x0034)
#define BNV_FW_ADMIT_WINDOW UINT32_C(0x0038)

#define BNV_FW_ID_VALUE UINT32_C(0x424e5600)

#define BNV_FW_QSCALE_SHIFT 0
#define BNV_FW_QSCALE_WIDTH 8
#define BNV_FW_CAP_MQES_SHIFT 0
#define BNV_FW_CAP_MQES_WIDTH 16
#define BNV_FW_CAP_MISC_TO_SHIFT 0
#define BNV_FW_CAP_MISC_TO_WIDTH 8
#define BNV_FW_CAP_MISC_MPSMAX_SHIFT 8
#define BNV_FW_CAP_MISC_MPSMAX_WIDTH 4
#define BNV_FW_READ_TIMEOUT_SHIFT 0
#define BNV_FW_READ_TIMEOUT_WIDTH 24
#define BNV_FW_QUARANTINE_TIMEOUT_SHIFT 0
#define BNV_FW_QUARANTINE_TIMEOUT_WIDTH 24
#define BNV_FW_TIMEOUT_UNIT_SHIFT 0
#define BNV_FW_TIMEOUT_UNIT_WIDTH 10
#define BNV_FW_EVQ_STATUS_COUNT_SHIFT 0
#define BNV_FW_EVQ_STATUS_COUNT_WIDTH 16
#define BNV_FW_EVQ_POP_CODE_SHIFT 0
#define BNV_FW_EVQ_POP_CODE_WIDTH 4
#define BNV_FW_EVQ_POP_FUNC_SHIFT 16
#define BNV_FW_EVQ_POP_FUNC_WIDTH 6
#define BNV_FW_EVQ_POP_VALID_SHIFT 31
#define BNV_FW_EVQ_POP_VALID_WIDTH 1
#define BNV_FW_IRQ_EN_SHIFT 0
#define BNV_FW_IRQ_EN_WIDTH 1
#define BNV_FW_SHN_ACK_FUNC_SHIFT 0
#define BNV_FW_SHN_ACK_FUNC_WIDTH 6
#define BNV_FW_ADMIT_WINDOW_SHIFT 0
#define BNV_FW_ADMIT_WINDOW_WIDTH 13
#define BNV_FW_ADMIT_WINDOW_RESET 512u

/* Per-function registers at 0x1000 + 0x40 * f */
#define BNV_FW_FN_BASE UINT32_C(0x1000)
#define BNV_FW_FN_STRIDE UINT32_C(0x40)
#define BNV_FW_FN(f, reg) (BNV_FW_FN_BASE + BNV_FW_FN_STRIDE * (uint32_t)(f) + (reg))

#define BNV_FW_FN_POOL UINT32_C(0x00)
#define BNV_FW_FN_ARB UINT32_C(0x04)
#define BNV_FW_FN_WRR UINT32_C(0x08)
#define BNV_FW_FN_SHARED_CAP UINT32_C(0x0c)
#define BNV_FW_FN_IOPS UINT32_C(0x10)
#define BNV_FW_FN_BW UINT32_C(0x14)
#define BNV_FW_FN_CACHE UINT32_C(0x18)
#define BNV_FW_FN_XCTX_LIMIT UINT32_C(0x1c)
#define BNV_FW_FN_CMD_TIMEOUT UINT32_C(0x20)
#define BNV_FW_FN_COAL UINT32_C(0x24)
#define BNV_FW_FN_BADDB_VALUE UINT32_C(0x28)
#define BNV_FW_FN_BADDB_STATUS UINT32_C(0x2c)
#define BNV_FW_FN_COAL_DISABLE UINT32_C(0x30)

/* POOL is written only while the function is disabled */
#define BNV_FW_POOL_BASE_SHIFT 0
#define BNV_FW_POOL_BASE_WIDTH 10
#define BNV_FW_POOL_COUNT_SHIFT 16
#define BNV_FW_POOL_COUNT_WIDTH 11
#define BNV_FW_ARB_WEIGHT_SHIFT 0
#define BNV_FW_ARB_WEIGHT_WIDTH 4
#define BNV_FW_ARB_BURST_SHIFT 16
#define BNV_FW_ARB_BURST_WIDTH 3
#define BNV_FW_WRR_HIGH_SHIFT 0
#define BNV_FW_WRR_HIGH_WIDTH 8
#define BNV_FW_WRR_MEDIUM_SHIFT 8
#define BNV_FW_WRR_MEDIUM_WIDTH 8
#define BNV_FW_WRR_LOW_SHIFT 16
#define BNV_FW_WRR_LOW_WIDTH 8
#define BNV_FW_SHARED_CAP_SHIFT 0
#define BNV_FW_SHARED_CAP_WIDTH 12
#define BNV_FW_BUCKET_RATE_SHIFT 0
#define BNV_FW_BUCKET_RATE_WIDTH 16
#define BNV_FW_BUCKET_BURST_SHIFT 16
#define BNV_FW_BUCKET_BURST_WIDTH 16
#define BNV_FW_CACHE_BASE_SHIFT 0
#define BNV_FW_CACHE_BASE_WIDTH 7
#define BNV_FW_CACHE_LOG2_SHIFT 8
#define BNV_FW_CACHE_LOG2_WIDTH 3
#define BNV_FW_XCTX_LIMIT_SHIFT 0
#define BNV_FW_XCTX_LIMIT_WIDTH 5
#define BNV_FW_CMD_TIMEOUT_SHIFT 0
#define BNV_FW_CMD_TIMEOUT_WIDTH 16
#define BNV_FW_COAL_COUNT_SHIFT 0
#define BNV_FW_COAL_COUNT_WIDTH 8
#define BNV_FW_COAL_TIME_SHIFT 16
#define BNV_FW_COAL_TIME_WIDTH 16
#define BNV_FW_BADDB_VALUE_VALUE_SHIFT 0
#define BNV_FW_BADDB_VALUE_VALUE_WIDTH 16
#define BNV_FW_BADDB_VALUE_QID_SHIFT 16
#define BNV_FW_BADDB_VALUE_QID_WIDTH 16
#define BNV_FW_BADDB_STATUS_STICKY_SHIFT 0
#define BNV_FW_BADDB_STATUS_STICKY_WIDTH 1
#define BNV_FW_BADDB_STATUS_IS_CQ_SHIFT 1
#define BNV_FW_BADDB_STATUS_IS_CQ_WIDTH 1
#define BNV_FW_BADDB_STATUS_REASON_SHIFT 2
#define BNV_FW_BADDB_STATUS_REASON_WIDTH 2
#define BNV_FW_BADDB_STATUS_OVERFLOW_SHIFT 8
#define BNV_FW_BADDB_STATUS_OVERFLOW_WIDTH 1
/* COAL_DISABLE: bit v turns coalescing off for vector v */
#define BNV_FW_COAL_DISABLE_VECTOR(v) (UINT32_C(1) << (v))

/* Invalid doorbell reasons, BADDB_STATUS[3:2] */
#define BNV_BADDB_NO_QUEUE 0u    /* queue does not exist */
#define BNV_BADDB_RANGE 1u       /* value not below the entry count */
#define BNV_BADDB_PASSES_HEAD 2u /* SQ tail behind fetch head, or CQ head past reserved slots */

/* Event codes */
#define BNV_EV_BAD_DOORBELL 1u
#define BNV_EV_TIMEOUT 2u
#define BNV_EV_SHUTDOWN 3u
#define BNV_EV_FATAL 4u
#define BNV_EV_RESET_DONE 5u

/* Cause bits in the info of EV_RESET_DONE and EV_FATAL */
#define BNV_CAUSE_CC_EN (UINT32_C(1) << 0)
#define BNV_CAUSE_FLR (UINT32_C(1) << 1)
#define BNV_CAUSE_VF_DISABLE (UINT32_C(1) << 2)
#define BNV_CAUSE_ABRUPT_SHUTDOWN (UINT32_C(1) << 3)
#define BNV_CAUSE_ENABLE_CHECK (UINT32_C(1) << 4)
#define BNV_CAUSE_BUS_MASTER (UINT32_C(1) << 5)
#define BNV_CAUSE_FETCH_ERROR (UINT32_C(1) << 6)
#define BNV_CAUSE_CQE_WRITE_ERROR (UINT32_C(1) << 7)
#define BNV_CAUSE_ADMIN_SETUP (UINT32_C(1) << 8)

#endif
