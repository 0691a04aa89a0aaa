/* ============================================================================
 * uod_regs.h : Ulysses-ODECC register addresses, fields and resets
 * ============================================================================
 */

#ifndef UOD_REGS_H
#define UOD_REGS_H

/* Multi-byte registers are little-endian. Read their bytes in ascending
 * order, because the low byte latches a read-only value. Write them in
 * ascending order, because the top byte commits a writable one.
 */

/* ----------------------------------------------------------------------------
 * Identification and status
 * ----------------------------------------------------------------------------
 */
#define UOD_REG_ID                0x00u
#define UOD_REG_REV               0x01u
#define UOD_REG_STATUS            0x02u
#define UOD_REG_OPEN0             0x03u
#define UOD_REG_VIOL              0x08u
#define UOD_REG_VIOL_FCLASS       0x09u
#define UOD_REG_VIOL_FBANK        0x0Au

#define UOD_ID_VALUE              0xECu
#define UOD_REV_VALUE             0x01u
#define UOD_OPEN_BYTES            4u

#define UOD_STATUS_INIT_DONE      0
#define UOD_STATUS_ALERT          1
#define UOD_STATUS_ECS_BEHIND     2
#define UOD_STATUS_RPR_BUSY       3
#define UOD_STATUS_ORG_X4         4

#define UOD_VIOL_SPACING          0
#define UOD_VIOL_STATE            1
#define UOD_VIOL_SLOT             2
#define UOD_VIOL_INIT             3
#define UOD_VIOL_BACKOFF          4
#define UOD_VIOL_REFRESH          5
#define UOD_VIOL_TABLE            6
#define UOD_VIOL_FCLASS_VALID     7
#define UOD_VIOL_FCLASS_MASK      0x07u
#define UOD_VIOL_FBANK_MASK       0x1Fu

/* ----------------------------------------------------------------------------
 * Host timing minima, one byte each, in cycles
 * ----------------------------------------------------------------------------
 */
#define UOD_REG_T_RCD             0x10u
#define UOD_REG_T_RP              0x11u
#define UOD_REG_T_RAS             0x12u
#define UOD_REG_T_RC              0x13u
#define UOD_REG_T_RRD_S           0x14u
#define UOD_REG_T_RRD_L           0x15u
#define UOD_REG_T_FAW             0x16u
#define UOD_REG_T_CCD_S           0x17u
#define UOD_REG_T_CCD_L           0x18u
#define UOD_REG_T_CCD_L_WR        0x19u
#define UOD_REG_T_CCD_M           0x1Au
#define UOD_REG_T_WTR_S           0x1Bu
#define UOD_REG_T_WTR_L           0x1Cu
#define UOD_REG_T_RTW             0x1Du
#define UOD_REG_T_WR              0x1Eu
#define UOD_REG_T_RTP             0x1Fu

#define UOD_T_RCD_RESET           7u
#define UOD_T_RP_RESET            7u
#define UOD_T_RAS_RESET           13u
#define UOD_T_RC_RESET            20u
#define UOD_T_RRD_S_RESET         1u
#define UOD_T_RRD_L_RESET         2u
#define UOD_T_FAW_RESET           4u
#define UOD_T_CCD_S_RESET         1u
#define UOD_T_CCD_L_RESET         2u
#define UOD_T_CCD_L_WR_RESET      4u
#define UOD_T_CCD_M_RESET         4u
#define UOD_T_WTR_S_RESET         4u
#define UOD_T_WTR_L_RESET         9u
#define UOD_T_RTW_RESET           4u
#define UOD_T_WR_RESET            14u
#define UOD_T_RTP_RESET           3u

#define UOD_T_RCD_FLOOR           3u
#define UOD_T_RP_FLOOR            7u
#define UOD_T_RAS_FLOOR           13u
#define UOD_T_RC_FLOOR            20u
#define UOD_T_RRD_S_FLOOR         1u
#define UOD_T_RRD_L_FLOOR         1u
#define UOD_T_FAW_FLOOR           1u
#define UOD_T_CCD_S_FLOOR         1u
#define UOD_T_CCD_L_FLOOR         1u
#define UOD_T_CCD_L_WR_FLOOR      1u
#define UOD_T_CCD_M_FLOOR         1u
#define UOD_T_WTR_S_FLOOR         1u
#define UOD_T_WTR_L_FLOOR         5u
#define UOD_T_RTW_FLOOR           1u
#define UOD_T_WR_FLOOR            3u
#define UOD_T_RTP_FLOOR           1u

/* ----------------------------------------------------------------------------
 * Slot lengths and refresh interval, two bytes each
 * ----------------------------------------------------------------------------
 */
#define UOD_REG_T_RFCAB           0x20u
#define UOD_REG_T_RFCSB           0x22u
#define UOD_REG_T_RFM             0x24u
#define UOD_REG_T_ECSM            0x26u
#define UOD_REG_T_REFI            0x28u

#define UOD_T_SLOT_BYTES          2u
#define UOD_T_SLOT_MASK           0x0FFFu
#define UOD_T_RFCAB_RESET         164u
#define UOD_T_RFCSB_RESET         136u
#define UOD_T_RFM_RESET           120u
#define UOD_T_ECSM_RESET          120u
#define UOD_T_REFI_RESET          1560u
#define UOD_T_RFCAB_FLOOR         136u
#define UOD_T_RFCSB_FLOOR         136u
#define UOD_T_RFM_FLOOR           120u
#define UOD_T_ECSM_FLOOR          120u
#define UOD_T_REFI_FLOOR          200u

/* ----------------------------------------------------------------------------
 * Refresh
 * ----------------------------------------------------------------------------
 */
#define UOD_REG_REF_INIT          0x2Bu
#define UOD_REG_REF_SEL           0x2Cu
#define UOD_REG_REF_CREDIT        0x2Du
#define UOD_REG_REF_PTR           0x2Eu

#define UOD_REF_INIT_SHORT        7
#define UOD_REF_INIT_K_MASK       0x0Fu
#define UOD_REF_SEL_MASK          0x1Fu
#define UOD_REF_PTR_BYTES         2u
#define UOD_REF_PTR_MASK          0x3FFFu

/* ----------------------------------------------------------------------------
 * ECC test modes and last host read
 * ----------------------------------------------------------------------------
 */
#define UOD_REG_ECC_CTL           0x30u
#define UOD_REG_ECC_CHK           0x31u
#define UOD_REG_ECC_POS0          0x32u
#define UOD_REG_ECC_POS1          0x33u
#define UOD_REG_ECC_SYN           0x34u
#define UOD_REG_ECC_LCHK          0x35u
#define UOD_REG_ECC_LFLAGS        0x36u

#define UOD_ECC_CTL_BYPASS        0
#define UOD_ECC_CTL_CHK_OVR       1
#define UOD_ECC_CTL_INJ_ARM       2
#define UOD_ECC_CTL_INJ_TWO       3
#define UOD_ECC_LFLAGS_CORR       0
#define UOD_ECC_LFLAGS_UE         1

/* ----------------------------------------------------------------------------
 * Self-checking trees
 * ----------------------------------------------------------------------------
 */
#define UOD_REG_CHK_FAULT         0x38u
#define UOD_REG_CHK_CMD           0x3Au
#define UOD_REG_CHK_TEST          0x3Bu
#define UOD_REG_CHK_TPOS          0x3Cu

#define UOD_CHK_FAULT_WR          0
#define UOD_CHK_FAULT_RD          1
#define UOD_CHK_FAULT_CNT         8
#define UOD_CHK_FAULT_CNT_MAX     255u
#define UOD_CHK_FAULT_BYTES       2u
#define UOD_CHK_CMD_CLEAR         0
#define UOD_CHK_TEST_WR           0
#define UOD_CHK_TEST_RD           1

/* ----------------------------------------------------------------------------
 * Activation counting and mitigation
 * ----------------------------------------------------------------------------
 */
#define UOD_REG_MIT_CTL           0x40u
#define UOD_REG_MIT_THR           0x41u
#define UOD_REG_MIT_PTHR          0x43u
#define UOD_REG_MIT_BOLIM         0x45u
#define UOD_REG_MIT_HOLD          0x46u
#define UOD_REG_MIT_PEND          0x48u
#define UOD_REG_MIT_STAT          0x4Cu
#define UOD_REG_MIT_OVFCNT        0x4Du
#define UOD_REG_ACT_PERRCNT       0x4Fu
#define UOD_REG_MIT_CMD           0x51u
#define UOD_REG_T_NRR             0x54u
#define UOD_REG_NRR_PEND          0x58u
#define UOD_REG_NRR_DROP          0x5Cu

#define UOD_MIT_CTL_RADIUS2       0
#define UOD_MIT_STAT_OVF          0
#define UOD_MIT_STAT_NRR_DROP     1
#define UOD_MIT_CMD_CLRCNT        0
#define UOD_MIT_THR_MASK          0x07FFu
#define UOD_MIT_CTL_RESET         0x01u
#define UOD_MIT_THR_RESET         1024u
#define UOD_MIT_PTHR_RESET        768u
#define UOD_MIT_BOLIM_RESET       8u
#define UOD_MIT_HOLD_RESET        64u
#define UOD_MIT_PEND_BYTES        4u
#define UOD_NRR_PEND_BYTES        4u
#define UOD_NRR_DROP_BANK_MASK    0x1Fu
#define UOD_T_NRR_RESET           120u
#define UOD_T_NRR_FLOOR           120u

/* ----------------------------------------------------------------------------
 * ECS control
 * ----------------------------------------------------------------------------
 */
#define UOD_REG_ECS_CTL           0x60u
#define UOD_REG_ECS_CMD           0x61u
#define UOD_REG_ECS_HOURS         0x62u
#define UOD_REG_ECS_RTHR          0x63u
#define UOD_REG_ECS_TMODE         0x64u
#define UOD_REG_ECS_STAT          0x65u
#define UOD_REG_ECS_POS           0x68u

#define UOD_ECS_OFF               0
#define UOD_ECS_MANUAL            1
#define UOD_ECS_AUTO              2
#define UOD_ECS_CTL_MODE_MASK     0x03u
#define UOD_ECS_CMD_CLEAR         0
#define UOD_ECS_HOURS_MASK        0x3Fu
#define UOD_ECS_HOURS_RESET       24u
#define UOD_ECS_HOURS_MIN         12u
#define UOD_ECS_HOURS_MAX         48u
#define UOD_ECS_RTHR_MASK         0x7Fu
#define UOD_ECS_RTHR_RESET        1u
#define UOD_ECS_TMODE_EN          7
#define UOD_ECS_TMODE_K_MASK      0x1Fu
#define UOD_ECS_STAT_BEHIND       0
#define UOD_ECS_STAT_ACTIVE       1
#define UOD_ECS_POS_BYTES         4u
#define UOD_ECS_POS_COL_SHIFT     0
#define UOD_ECS_POS_COL_MASK      0x3Fu
#define UOD_ECS_POS_BANK_SHIFT    6
#define UOD_ECS_POS_BANK_MASK     0x1Fu
#define UOD_ECS_POS_ROW_SHIFT     11
#define UOD_ECS_POS_ROW_MASK      0x1FFFFu

/* ----------------------------------------------------------------------------
 * Transparency snapshot
 * ----------------------------------------------------------------------------
 */
#define UOD_REG_ECS_EC            0x70u
#define UOD_REG_ECS_UE            0x73u
#define UOD_REG_ECS_ROW           0x76u
#define UOD_REG_ECS_ROWCNT        0x79u
#define UOD_REG_ECS_PASSCNT       0x7Au

#define UOD_ECS_COUNT_BYTES       3u
#define UOD_ECS_ROW_ROW_SHIFT     0
#define UOD_ECS_ROW_ROW_MASK      0x1FFFFu
#define UOD_ECS_ROW_BANK_SHIFT    17
#define UOD_ECS_ROW_BANK_MASK     0x1Fu
#define UOD_ECS_ROWCNT_MASK       0x7Fu
#define UOD_ECS_PASSCNT_BYTES     2u

/* ----------------------------------------------------------------------------
 * Repair
 * ----------------------------------------------------------------------------
 */
#define UOD_REG_RPR_BANK          0x80u
#define UOD_REG_SPPR_ROW          0x81u
#define UOD_REG_HPPR_ROW          0x84u
#define UOD_REG_RPR_CMD           0x87u
#define UOD_REG_RPR_STAT          0x88u
#define UOD_REG_RPR_SOFT          0x89u
#define UOD_REG_RPR_HARD          0x8Au

#define UOD_RPR_BANK_MASK         0x1Fu
#define UOD_RPR_ROW_BYTES         3u
#define UOD_RPR_ROW_MASK          0x1FFFFu
#define UOD_RPR_CMD_SOFT_CLR      0
#define UOD_RPR_STAT_BUSY         0
#define UOD_RPR_STAT_ERR          1
#define UOD_RPR_STAT_LOADED       2
#define UOD_RPR_SOFT_MASK         0x0Fu

/* ----------------------------------------------------------------------------
 * Errant-address log
 * ----------------------------------------------------------------------------
 */
#define UOD_REG_LOG_CTL           0x90u
#define UOD_REG_LOG_CMD           0x91u
#define UOD_REG_LOG_IDX           0x92u
#define UOD_REG_LOG_EVENTS        0x94u
#define UOD_REG_LOG_LOST          0x96u
#define UOD_REG_LOG_MISSED        0x98u
#define UOD_REG_LOG_ENTRY         0xA0u

#define UOD_LOG_CTL_EN            0
#define UOD_LOG_CMD_CLEAR         0
#define UOD_LOG_ENTRIES           16u
#define UOD_LOG_CTR_BYTES         2u
#define UOD_LOG_ENTRY_BYTES       8u

/* LOG_ENTRY fields, bit positions in the 64-bit entry */
#define UOD_LOG_F_VALID           0
#define UOD_LOG_F_CURRENT         1
#define UOD_LOG_F_UE              2
#define UOD_LOG_F_WRITTEN         3
#define UOD_LOG_F_RANK            4
#define UOD_LOG_F_COUNT           8
#define UOD_LOG_F_SYN             16
#define UOD_LOG_F_SRC             24
#define UOD_LOG_F_COL             26
#define UOD_LOG_F_ROW             32
#define UOD_LOG_F_BANK            49
#define UOD_LOG_F_TAG             54

#define UOD_LOG_RANK_MASK         0x0Fu
#define UOD_LOG_SRC_MASK          0x03u
#define UOD_LOG_COL_MASK          0x3Fu
#define UOD_LOG_ROW_MASK          0x1FFFFu
#define UOD_LOG_BANK_MASK         0x1Fu
#define UOD_LOG_TAG_MASK          0x1Fu
#define UOD_LOG_TAG_SPARE         0x10u

/* Temperature scaling */
#define UOD_REG_TEMP_CTL          0xB0u
#define UOD_REG_TEMP_STAT         0xB2u
/* TEMP_SCALE0 to TEMP_SCALE7, one byte per range */
#define UOD_REG_TEMP_SCALE0       0xB8u

#define UOD_TEMP_RANGES           8u
#define UOD_TEMP_STAT_BYTES       5u
#define UOD_TEMP_CTL_FORCE        7
#define UOD_TEMP_CTL_RANGE        0
#define UOD_TEMP_SCALE_RESET      15u

/* TEMP_STAT fields, bit positions in the 40-bit value */
#define UOD_TEMP_F_ACCEPTED       0
#define UOD_TEMP_F_RISE           3
#define UOD_TEMP_F_RANGE          4
#define UOD_TEMP_F_TEFF           8
#define UOD_TEMP_F_PTHR           24
#define UOD_TEMP_RANGE_MASK       0x07u
#define UOD_TEMP_THR_MASK         0x7FFu

/* Protected hard-repair table */
#define UOD_REG_RTAB_CTL          0xC0u
#define UOD_REG_RTAB_CMD          0xC1u
#define UOD_REG_RTAB_STAT         0xC2u
#define UOD_REG_RTAB_CECNT        0xC3u
#define UOD_REG_RTAB_FLOST        0xC4u
#define UOD_REG_RTAB_LOST         0xC8u

#define UOD_RTAB_CTL_SCRUB        0
#define UOD_RTAB_CMD_RELOAD       0
#define UOD_RTAB_CMD_CLEAR        1
#define UOD_RTAB_STAT_CE          0
#define UOD_RTAB_STAT_RELOAD      1
#define UOD_RTAB_STAT_LOST        2
#define UOD_RTAB_STAT_WBPEND      3
#define UOD_RTAB_FLOST_VALID      7
#define UOD_RTAB_FLOST_BANK_MASK  0x1Fu
#define UOD_RTAB_LOST_BYTES       4u

/* Self-test and self-repair */
#define UOD_REG_BIST_CTL          0xD0u
#define UOD_REG_BIST_CMD          0xD1u
#define UOD_REG_BIST_STAT         0xD2u
#define UOD_REG_BIST_IDX          0xD3u
#define UOD_REG_BIST_ENTRY        0xD4u
#define UOD_REG_BIST_FAIL         0xD8u
#define UOD_REG_BIST_SKIP         0xDAu
#define UOD_REG_BIST_RPR          0xDDu
#define UOD_REG_BIST_UNRPR        0xDEu
#define UOD_REG_BIST_SPFAIL       0xDFu

#define UOD_BIST_CTL_REPAIR       0
#define UOD_BIST_CTL_CHECKER      1
#define UOD_BIST_CTL_LIMIT        2
#define UOD_BIST_CTL_K            3
#define UOD_BIST_CTL_K_MASK       0x1Fu
#define UOD_BIST_CMD_START        0
#define UOD_BIST_CMD_ABORT        1
#define UOD_BIST_CMD_CLEAR        2
#define UOD_BIST_STAT_RUN         0
#define UOD_BIST_STAT_RPR         1
#define UOD_BIST_STAT_DONE        2
#define UOD_BIST_STAT_FAIL        3
#define UOD_BIST_STAT_ABORT       4
#define UOD_BIST_STAT_REFUSE      5
#define UOD_BIST_STAT_OVF         6
#define UOD_BIST_IDX_MASK         0x0Fu
#define UOD_BIST_ENTRY_BYTES      4u
#define UOD_BIST_FAIL_BYTES       2u
#define UOD_BIST_SKIP_BYTES       3u
#define UOD_BIST_RPR_MASK         0x1Fu
#define UOD_BIST_UNRPR_MASK       0x1Fu

/* BIST_ENTRY fields, bit positions in the 32-bit value */
#define UOD_BIST_F_ROW            0
#define UOD_BIST_F_BANK           17
#define UOD_BIST_F_STATE          22
#define UOD_BIST_F_ENTRY          25
#define UOD_BIST_ROW_MASK         0x1FFFFu
#define UOD_BIST_BANK_MASK        0x1Fu
#define UOD_BIST_STATE_MASK       0x7u
#define UOD_BIST_ENTRY_MASK       0x7u

/* Fail-list entry states */
#define UOD_BIST_E_EMPTY          0u
#define UOD_BIST_E_FAILING        1u
#define UOD_BIST_E_REPAIRED       2u
#define UOD_BIST_E_NOSPARE        3u
#define UOD_BIST_E_LOST           4u
#define UOD_BIST_E_SOFT           5u

#endif /* UOD_REGS_H */
