/* burgundy-eloran register map: byte offsets from the block's base and field masks */
#ifndef BG_REGS_H
#define BG_REGS_H

/* Field helpers: mask and shift of a field [hi:lo] */
#define BG_FIELD_MASK(hi, lo) ((((1u << ((hi) - (lo))) << 1) - 1u) << (lo))
#define BG_FIELD_GET(value, hi, lo) (((value) & BG_FIELD_MASK(hi, lo)) >> (lo))
#define BG_FIELD_SET(hi, lo, field) ((((unsigned)(field)) << (lo)) & BG_FIELD_MASK(hi, lo))

/* Global */
#define BG_ID 0x0000u
#define BG_ID_VALUE 0x42474C4Eu
#define BG_VERSION 0x0004u
#define BG_VERSION_VALUE 0x00010001u
#define BG_BUILD 0x0008u
#define BG_BUILD_NOTCH_EN (1u << 0)
#define BG_BUILD_CANCEL_EN (1u << 1)
#define BG_BUILD_PPM_EN (1u << 2)
#define BG_BUILD_E_EN (1u << 3)
#define BG_BUILD_NUM_SLOTS_MASK BG_FIELD_MASK(14, 8)
#define BG_BUILD_NUM_SLOTS_SHIFT 8
#define BG_BUILD_FOLD_LOG2_MASK BG_FIELD_MASK(20, 16)
#define BG_BUILD_FOLD_LOG2_SHIFT 16
#define BG_CTRL 0x0010u
#define BG_CTRL_ADC_EN (1u << 0)
#define BG_CTRL_SCHED_EN (1u << 1)
#define BG_DIV 0x0014u
#define BG_DIV_MASK BG_FIELD_MASK(9, 0)
#define BG_DIV_MIN 32u
#define BG_DIV_MAX 1023u
#define BG_DIV_RESET 320u
#define BG_ADC_LAT 0x0018u
#define BG_ADC_LAT_MASK BG_FIELD_MASK(11, 0)
#define BG_FE_CTRL 0x001Cu
#define BG_FE_CTRL_DC_SHIFT_MASK BG_FIELD_MASK(3, 0)
#define BG_SAMPLE_LO 0x0020u
#define BG_SAMPLE_HI 0x0024u
#define BG_LOST_COUNT 0x0028u
#define BG_ADC_ERR_COUNT 0x002Cu
#define BG_LATE_COUNT 0x0030u
#define BG_START_LEAD 0x0034u
#define BG_START_LEAD_MASK BG_FIELD_MASK(23, 0)
#define BG_XRATE_CTRL 0x0038u
#define BG_XRATE_CTRL_GUARD_MASK BG_FIELD_MASK(15, 0)
#define BG_XRATE_CTRL_CANCEL_EN (1u << 16)

/* Time base and PPS */
#define BG_TB_CMD 0x0100u
#define BG_TB_CMD_LOAD (1u << 0)
#define BG_TB_CMD_STEP (1u << 1)
#define BG_TB_CMD_SLEW (1u << 2)
#define BG_TB_CMD_INC_SET (1u << 3)
#define BG_TB_CMD_SLEW_STOP (1u << 4)
#define BG_TB_INC_FRAC 0x0104u
#define BG_TB_INC_NS 0x0108u
#define BG_TB_INC_NS_MASK BG_FIELD_MASK(15, 0)
#define BG_TB_LOAD_SEC_LO 0x0110u
#define BG_TB_LOAD_SEC_HI 0x0114u
#define BG_TB_LOAD_SEC_HI_MASK BG_FIELD_MASK(15, 0)
#define BG_TB_LOAD_NS 0x0118u
#define BG_TB_LOAD_FRAC 0x011Cu
#define BG_TB_LOAD_FRAC_MASK BG_FIELD_MASK(15, 0)
#define BG_TB_STEP_NS 0x0120u
#define BG_TB_STEP_FRAC 0x0124u
#define BG_TB_STEP_FRAC_MASK BG_FIELD_MASK(15, 0)
#define BG_TB_SLEW_FRAC 0x0128u
#define BG_TB_SLEW_NS 0x012Cu
#define BG_TB_SLEW_NS_MASK BG_FIELD_MASK(15, 0)
#define BG_TB_SLEW_CYCLES 0x0130u
#define BG_TB_STATUS 0x0134u
#define BG_TB_STATUS_SLEW_ACTIVE (1u << 0)
#define BG_TB_STATUS_STEPPED (1u << 1)
#define BG_TB_SNAP_SEC_LO 0x0140u
#define BG_TB_SNAP_SEC_HI 0x0144u
#define BG_TB_SNAP_SEC_HI_MASK BG_FIELD_MASK(15, 0)
#define BG_TB_SNAP_NS 0x0148u
#define BG_TB_SNAP_FRAC 0x014Cu
#define BG_TB_SNAP_FRAC_MASK BG_FIELD_MASK(15, 0)
#define BG_PPS_CTRL 0x0150u
#define BG_PPS_CTRL_EN (1u << 0)
#define BG_PPS_OFFSET_NS 0x0154u
#define BG_PPS_OFFSET_FRAC 0x0158u
#define BG_PPS_OFFSET_FRAC_MASK BG_FIELD_MASK(15, 0)
#define BG_PPS_WIDTH 0x015Cu
#define BG_PPS_WIDTH_MASK BG_FIELD_MASK(23, 0)
#define BG_PPS_SKIP_COUNT 0x0160u

/* Interrupts */
#define BG_IRQ_STATUS 0x0200u
#define BG_IRQ_ENABLE 0x0204u
#define BG_IRQ_LOCK (1u << 0)
#define BG_IRQ_SLIP (1u << 1)
#define BG_IRQ_RING_THRESH (1u << 2)
#define BG_IRQ_RING_ERR (1u << 3)
#define BG_IRQ_RING_OVF (1u << 4)
#define BG_IRQ_ACQ_DONE (1u << 5)
#define BG_IRQ_ADC_FRAME (1u << 6)
#define BG_IRQ_LOST_WINDOW (1u << 7)
#define BG_IRQ_LATE_UPDATE (1u << 8)
#define BG_IRQ_COMMIT_REFUSED (1u << 9)
#define BG_IRQ_HANDOFF_REFUSED (1u << 10)
#define BG_IRQ_PPS_SKIP (1u << 11)
#define BG_IRQ_ACQ_REFUSED (1u << 12)
#define BG_IRQ_ALL 0x1FFFu
#define BG_LOCK_EVENT 0x0208u
#define BG_LOCK_MASK 0x020Cu
#define BG_SLIP_EVENT 0x0210u
#define BG_SLIP_MASK 0x0214u
#define BG_COMMIT_ERR 0x0218u
#define BG_LOCK_STATE 0x021Cu

/* Ring writer */
#define BG_RING_BASE_LO 0x0300u
#define BG_RING_BASE_LO_MASK BG_FIELD_MASK(31, 5)
#define BG_RING_BASE_HI 0x0304u
#define BG_RING_SIZE 0x0308u
#define BG_RING_SIZE_MASK BG_FIELD_MASK(4, 0)
#define BG_RING_SIZE_MIN 1u
#define BG_RING_SIZE_MAX 20u
#define BG_RING_CTRL 0x030Cu
#define BG_RING_CTRL_ENABLE (1u << 0)
#define BG_RING_WR 0x0310u
#define BG_RING_RD 0x0314u
#define BG_RING_THRESH 0x0318u
#define BG_RING_FULL_DROP 0x031Cu
#define BG_RING_OVF_DROP 0x0320u
#define BG_RING_ERR_DROP 0x0324u
#define BG_RING_STATUS 0x0328u
#define BG_RING_STATUS_RUNNING (1u << 0)
#define BG_RING_STATUS_STOPPED (1u << 1)
#define BG_RING_STATUS_OUTSTANDING_MASK BG_FIELD_MASK(4, 2)
#define BG_RING_STATUS_OUTSTANDING_SHIFT 2
#define BG_RECORD_BYTES 32u

/* Acquisition */
#define BG_ACQ_CTRL 0x0400u
#define BG_ACQ_CTRL_START (1u << 0)
#define BG_ACQ_CTRL_STOP (1u << 1)
#define BG_ACQ_CTRL_REARM (1u << 2)
#define BG_ACQ_CTRL_TAPS_MASK BG_FIELD_MASK(9, 8)
#define BG_ACQ_CTRL_TAPS_SHIFT 8
#define BG_ACQ_TAPS_16 0u
#define BG_ACQ_TAPS_8 1u
#define BG_ACQ_TAPS_4 2u
#define BG_ACQ_GRI 0x0404u
#define BG_ACQ_GRI_MASK BG_FIELD_MASK(23, 0)
#define BG_ACQ_GRI_FRAC 0x0408u
#define BG_ACQ_FOLDS 0x040Cu
#define BG_ACQ_FOLDS_MASK BG_FIELD_MASK(6, 0)
#define BG_ACQ_CODE_M 0x0410u
#define BG_ACQ_CODE_S 0x0414u
#define BG_ACQ_CODE_A_MASK BG_FIELD_MASK(15, 0)
#define BG_ACQ_CODE_B_MASK BG_FIELD_MASK(31, 16)
#define BG_ACQ_CODE_B_SHIFT 16
#define BG_ACQ_STATUS 0x0418u
#define BG_ACQ_STATUS_BUSY (1u << 0)
#define BG_ACQ_STATUS_DONE (1u << 1)
#define BG_ACQ_STATUS_SETTINGS_ERR (1u << 2)
#define BG_ACQ_STATUS_PASS_MASK BG_FIELD_MASK(31, 16)
#define BG_ACQ_STATUS_PASS_SHIFT 16
#define BG_ACQ_PULSES 0x041Cu
#define BG_ACQ_PULSES_COUNT_MASK BG_FIELD_MASK(4, 0)
#define BG_ACQ_PULSES_SPACING_MASK BG_FIELD_MASK(31, 16)
#define BG_ACQ_PULSES_SPACING_SHIFT 16
#define BG_ACQ_TAP(j) (0x0440u + 4u * (unsigned)(j))
#define BG_ACQ_TAPS 16u
#define BG_PEAK_OFFSET(i) (0x0480u + 16u * (unsigned)(i))
#define BG_PEAK_OFFSET_MASK BG_FIELD_MASK(17, 0)
#define BG_PEAK_FLAGS(i) (0x0484u + 16u * (unsigned)(i))
#define BG_PEAK_FLAGS_CODE_SET (1u << 0)
#define BG_PEAK_FLAGS_VALID (1u << 1)
#define BG_PEAK_ENERGY_LO(i) (0x0488u + 16u * (unsigned)(i))
#define BG_PEAK_ENERGY_HI(i) (0x048Cu + 16u * (unsigned)(i))
#define BG_PEAKS 8u
#define BG_PEAK_PASS 0x0500u
#define BG_PEAK_PASS_MASK BG_FIELD_MASK(15, 0)
#define BG_PEAK_GRI 0x0504u
#define BG_PEAK_GRI_MASK BG_FIELD_MASK(23, 0)
#define BG_PEAK_GRI_FRAC 0x0508u
#define BG_PEAK_ORIGIN_LO 0x050Cu
#define BG_PEAK_ORIGIN_HI 0x0510u
#define BG_HANDOFF 0x0520u
#define BG_HANDOFF_PASS_MASK BG_FIELD_MASK(15, 0)
#define BG_HANDOFF_PEAK_MASK BG_FIELD_MASK(18, 16)
#define BG_HANDOFF_PEAK_SHIFT 16
#define BG_HANDOFF_SLOT_MASK BG_FIELD_MASK(28, 24)
#define BG_HANDOFF_SLOT_SHIFT 24
#define BG_HANDOFF_LEAD 0x0524u
#define BG_HANDOFF_LEAD_MASK BG_FIELD_MASK(23, 0)
#define BG_HANDOFF_STATUS 0x0528u
#define BG_HANDOFF_STATUS_BUSY (1u << 0)
#define BG_HANDOFF_STATUS_REFUSED (1u << 1)
#define BG_HANDOFF_STATUS_COMMITTED (1u << 2)
#define BG_HANDOFF_STATUS_CAUSE_MASK BG_FIELD_MASK(4, 3)
#define BG_HANDOFF_STATUS_CAUSE_SHIFT 3
#define BG_HANDOFF_CAUSE_HOST 0u
#define BG_HANDOFF_CAUSE_ACQ 1u
#define BG_HANDOFF_STATUS_SLOT_MASK BG_FIELD_MASK(12, 8)
#define BG_HANDOFF_STATUS_SLOT_SHIFT 8

/* Notch bank */
#define BG_NOTCH_CTRL 0x0600u
#define BG_NOTCH_CTRL_EN (1u << 0)
#define BG_NOTCH_CTRL_STEP_MASK BG_FIELD_MASK(7, 4)
#define BG_NOTCH_CTRL_STEP_SHIFT 4
#define BG_NOTCH_CLIP 0x0604u
#define BG_NOTCH_CLIP_LOOP0_MASK BG_FIELD_MASK(15, 0)
#define BG_NOTCH_CLIP_LOOP1_MASK BG_FIELD_MASK(31, 16)
#define BG_NOTCH_CLIP_LOOP1_SHIFT 16
#define BG_NOTCH_LINK 0x0608u
#define BG_NOTCH_LINK_EN (1u << 0)
#define BG_NOTCH_CFG(l, i) (0x0640u + 8u * (8u * (unsigned)(l) + (unsigned)(i)))
#define BG_NOTCH_CFG_EN (1u << 0)
#define BG_NOTCH_CFG_FREEZE (1u << 1)
#define BG_NOTCH_CFG_WIDTH_MASK BG_FIELD_MASK(6, 4)
#define BG_NOTCH_CFG_WIDTH_SHIFT 4
#define BG_NOTCH_CFG_DEPTH_MASK BG_FIELD_MASK(15, 8)
#define BG_NOTCH_CFG_DEPTH_SHIFT 8
#define BG_NOTCH_CFG_FREQ_MASK BG_FIELD_MASK(31, 16)
#define BG_NOTCH_CFG_FREQ_SHIFT 16
#define BG_NOTCH_FREQ(l, i) (0x0644u + 8u * (8u * (unsigned)(l) + (unsigned)(i)))
#define BG_NOTCH_FREQ_MASK BG_FIELD_MASK(15, 0)
#define BG_NOTCH_FREQ_LIMIT (1u << 16)
#define BG_NOTCH_FREQ_GUARD (1u << 17)
#define BG_NOTCH_PHASE_DLY0 0x06F0u
#define BG_NOTCH_PHASE_DLY1 0x06F4u
#define BG_NOTCH_GROUP_DLY0 0x06F8u
#define BG_NOTCH_GROUP_DLY1 0x06FCu
/* E channel notches, the loops' layout 0x400 higher */
#define BG_NOTCH_CLIP2 0x0A04u
#define BG_NOTCH_CFG2(i) (0x0A40u + 8u * (unsigned)(i))
#define BG_NOTCH_FREQ2(i) (0x0A44u + 8u * (unsigned)(i))
#define BG_NOTCH_PHASE_DLY2 0x0AF0u
#define BG_NOTCH_GROUP_DLY2 0x0AF8u

/* Adaptive nulling */
#define BG_NULL_MODE 0x0900u
#define BG_NULL_MODE_OFF 0u
#define BG_NULL_MODE_RUN 1u
#define BG_NULL_MODE_HOLD 2u
#define BG_NULL_MODE_MASK BG_FIELD_MASK(1, 0)
#define BG_NULL_BLOCK 0x0904u
#define BG_NULL_BLOCK_B_MASK BG_FIELD_MASK(4, 0)
#define BG_NULL_BLOCK_A_MASK BG_FIELD_MASK(11, 8)
#define BG_NULL_BLOCK_A_SHIFT 8
#define BG_NULL_LOAD 0x0908u
#define BG_NULL_LOAD_L_MASK BG_FIELD_MASK(3, 0)
#define BG_NULL_LOAD_DEN_E_MASK BG_FIELD_MASK(13, 8)
#define BG_NULL_LOAD_DEN_E_SHIFT 8
#define BG_NULL_AVG 0x090Cu
#define BG_NULL_AVG_K_MASK BG_FIELD_MASK(3, 0)
#define BG_NULL_MIN 0x0910u
#define BG_NULL_MIN_MASK BG_FIELD_MASK(16, 0)
#define BG_NULL_GATE 0x0914u
#define BG_NULL_GATE_THRESH_MASK BG_FIELD_MASK(15, 0)
#define BG_NULL_GATE_TAIL_MASK BG_FIELD_MASK(27, 16)
#define BG_NULL_GATE_TAIL_SHIFT 16
#define BG_NULL_GATE_EN (1u << 31)
#define BG_NULL_STATUS 0x0918u
#define BG_NULL_STATUS_IDENT (1u << 0)
#define BG_NULL_STATUS_SAT (1u << 1)
#define BG_NULL_STATUS_SM_MASK BG_FIELD_MASK(13, 8)
#define BG_NULL_STATUS_SM_SHIFT 8
#define BG_NULL_STATUS_SR_MASK BG_FIELD_MASK(19, 16)
#define BG_NULL_STATUS_SR_SHIFT 16
#define BG_NULL_LAST 0x091Cu
#define BG_NULL_SAT_COUNT 0x0920u
#define BG_NULL_SKIP_COUNT 0x0924u
#define BG_NULL_FALLBACK_COUNT 0x0928u
#define BG_NULL_PUB_COUNT 0x092Cu
#define BG_NULL_SNAP 0x0930u
/* R snapshot: 0 to 2 diagonal, then re and im of r01, r02, r12 */
#define BG_NULL_R(i) (0x0940u + 4u * (unsigned)(i))
#define BG_NULL_M_DIAG01 0x0970u
#define BG_NULL_M_DIAG2 0x0974u
#define BG_NULL_M_DIAG2_IDENT (1u << 16)
#define BG_NULL_M_DIAG2_SAT (1u << 17)
/* M snapshot above the diagonal: 0 is M01, 1 is M02, 2 is M12, {im, re} */
#define BG_NULL_M_OFF(i) (0x0978u + 4u * (unsigned)(i))
#define BG_NULL_M_LAST 0x0984u

/* Data pulses and ECD weights */
#define BG_PPM_CTRL 0x0700u
#define BG_PPM_CTRL_EN (1u << 0)
#define BG_PPM_CTRL_NOFF_MASK BG_FIELD_MASK(3, 1)
#define BG_PPM_CTRL_NOFF_SHIFT 1
#define BG_PPM_OFFSET(i) (0x0720u + 4u * (unsigned)(i))
#define BG_PPM_OFFSET_MASK BG_FIELD_MASK(15, 0)
#define BG_ECD_W0(j) (0x0800u + 4u * (unsigned)(j))
#define BG_ECD_W1(j) (0x0840u + 4u * (unsigned)(j))
#define BG_ECD_W_MASK BG_FIELD_MASK(15, 0)

/* Slots: shadow words, commit, status and templates */
#define BG_SLOTS 32u
#define BG_SHADOW(s, w) (0x1000u + 64u * (unsigned)(s) + 4u * (unsigned)(w))
#define BG_SW_CTRL 0u
#define BG_SW_START_LO 1u
#define BG_SW_START_HI 2u
#define BG_SW_START_FRAC 3u
#define BG_SW_GRI 4u
#define BG_SW_GRI_FRAC 5u
#define BG_SW_PULSES 6u
#define BG_SW_CODE 7u
#define BG_SW_TRACK 8u
#define BG_SW_WEIGHT0 9u
#define BG_SW_WEIGHT1 10u
#define BG_SW_LOOP 11u
#define BG_SW_LOCK 12u
#define BG_SW_ECD 13u
#define BG_SW_ECD_EXP 14u
#define BG_SW_XRATE 15u
#define BG_SW_CTRL_ENABLE (1u << 0)
#define BG_SW_CTRL_RESTART (1u << 1)
#define BG_SW_CTRL_DATA_ACCUM (1u << 2)
#define BG_SW_CTRL_NULL (1u << 3)
#define BG_SW_CTRL_STATION_MASK BG_FIELD_MASK(15, 8)
#define BG_SW_CTRL_STATION_SHIFT 8
#define BG_SW_CTRL_PULSES_MASK BG_FIELD_MASK(20, 16)
#define BG_SW_CTRL_PULSES_SHIFT 16
#define BG_SW_GRI_MASK BG_FIELD_MASK(23, 0)
#define BG_SW_PULSES_SPACING_MASK BG_FIELD_MASK(15, 0)
#define BG_SW_PULSES_DATA_MASK BG_FIELD_MASK(31, 16)
#define BG_SW_PULSES_DATA_SHIFT 16
#define BG_SW_CODE_A_MASK BG_FIELD_MASK(15, 0)
#define BG_SW_CODE_B_MASK BG_FIELD_MASK(31, 16)
#define BG_SW_CODE_B_SHIFT 16
#define BG_SW_TRACK_PT_MASK BG_FIELD_MASK(7, 0)
#define BG_SW_TRACK_NTAPS_MASK BG_FIELD_MASK(14, 8)
#define BG_SW_TRACK_NTAPS_SHIFT 8
#define BG_SW_WEIGHT_RE_MASK BG_FIELD_MASK(15, 0)
#define BG_SW_WEIGHT_IM_MASK BG_FIELD_MASK(31, 16)
#define BG_SW_WEIGHT_IM_SHIFT 16
#define BG_SW_XRATE_RATIO_MASK BG_FIELD_MASK(7, 0)
#define BG_SW_XRATE_CANCEL (1u << 8)
#define BG_SW_XRATE_RATIO_CANCEL_MASK BG_FIELD_MASK(15, 9)
#define BG_SW_XRATE_RATIO_CANCEL_SHIFT 9
#define BG_SW_XRATE_GAIN_MASK BG_FIELD_MASK(31, 16)
#define BG_SW_XRATE_GAIN_SHIFT 16
#define BG_MIN_SPACING 320u
#define BG_GRI_SLACK 2000u
#define BG_WEIGHT2(s) (0x3000u + 4u * (unsigned)(s))
#define BG_SLOT_COMMIT 0x1800u
#define BG_SLOT_ENABLED 0x1804u
#define BG_SLOT_STATE(s) (0x2000u + 32u * (unsigned)(s))
#define BG_SLOT_STATE_ENABLED (1u << 0)
#define BG_SLOT_STATE_LOCK (1u << 1)
#define BG_SLOT_STATE_CYCLE_MASK BG_FIELD_MASK(15, 8)
#define BG_SLOT_STATE_CYCLE_SHIFT 8
#define BG_SLOT_STATE_SEQ_MASK BG_FIELD_MASK(31, 16)
#define BG_SLOT_STATE_SEQ_SHIFT 16
#define BG_SLOT_SNR(s) (0x2004u + 32u * (unsigned)(s))
#define BG_SLOT_ECD(s) (0x2008u + 32u * (unsigned)(s))
#define BG_SLOT_CTOA(s) (0x200Cu + 32u * (unsigned)(s))
#define BG_SLOT_ETOA(s) (0x2010u + 32u * (unsigned)(s))
#define BG_SLOT_TIME_NS(s) (0x2014u + 32u * (unsigned)(s))
/* Weights of the slot's last group, Q3.15 sign-extended, channel l = 0 to 2 */
#define BG_SLOT_U_RE(s, l) (0x2400u + 32u * (unsigned)(s) + 8u * (unsigned)(l))
#define BG_SLOT_U_IM(s, l) (0x2404u + 32u * (unsigned)(s) + 8u * (unsigned)(l))
#define BG_SLOT_NULL(s) (0x2418u + 32u * (unsigned)(s))
#define BG_SLOT_NULL_ADAPTIVE (1u << 0)
#define BG_SLOT_NULL_FALLBACK (1u << 1)
#define BG_TEMPLATE(s, j) (0x4000u + 256u * (unsigned)(s) + 4u * (unsigned)(j))
#define BG_TEMPLATE_TAPS 64u
#define BG_TEMPLATE_RE_MASK BG_FIELD_MASK(15, 0)
#define BG_TEMPLATE_IM_MASK BG_FIELD_MASK(31, 16)
#define BG_TEMPLATE_IM_SHIFT 16

/* Group record, beat 0 fields (beat k is bytes 8k to 8k+7 of the record) */
#define BG_REC_TYPE_GROUP 0x01u
#define BG_REC_TYPE_PULSE 0x02u
#define BG_REC0_TYPE_MASK 0xFFull
#define BG_REC0_SLOT_SHIFT 8
#define BG_REC0_SLOT_MASK (0x1Full << 8)
#define BG_REC0_PARITY (1ull << 13)
#define BG_REC0_SEQ_SHIFT 16
#define BG_REC0_SEQ_MASK (0xFFFFull << 16)
#define BG_REC0_FLAGS_SHIFT 32
#define BG_REC0_FLAGS_MASK (0xFFFFull << 32)
#define BG_REC_FLAG_LOCK (1u << 0)
#define BG_REC_FLAG_SLIP (1u << 1)
#define BG_REC_FLAG_TIME_STEP (1u << 2)
#define BG_REC_FLAG_CANCELLED (1u << 3)
#define BG_REC_FLAG_NOTCH_ACTIVE (1u << 4)
#define BG_REC_FLAG_LATE_UPDATE (1u << 5)
#define BG_REC_FLAG_LOST_DATA (1u << 6)
#define BG_REC_FLAG_COAST (1u << 7)
#define BG_REC_FLAG_START (1u << 8)
#define BG_REC_FLAG_DROPPED_BEFORE (1u << 9)
#define BG_REC_FLAG_ADAPTIVE (1u << 10)
#define BG_REC_FLAG_FALLBACK (1u << 11)
#define BG_REC_FLAG_SIG_SWITCH (1u << 12)
#define BG_REC0_BLANKED_SHIFT 48
#define BG_REC0_BLANKED_MASK (0x1Full << 48)
#define BG_REC0_LOST_SHIFT 56
#define BG_REC0_LOST_MASK (0x1Full << 56)
/* Beat 3 */
#define BG_REC3_ECD_MASK 0xFFFFull
#define BG_REC3_CYCLE_SHIFT 16
#define BG_REC3_CYCLE_MASK (0xFFull << 16)
#define BG_REC3_ACCUM_SHIFT 24
#define BG_REC3_ACCUM_MASK (0x1Full << 24)
#define BG_REC3_SNR_SHIFT 32
#define BG_REC3_SNR_MASK (0xFFFFull << 32)
#define BG_REC3_START_SHIFT 48
#define BG_REC3_START_MASK (0xFFFFull << 48)

/* Pulse record: beat 0 and beat 1 as in the group record, with these fields */
#define BG_PREC0_DROPS_SHIFT 42
#define BG_PREC0_DROPS_MASK (0x3Full << 42)
#define BG_PREC0_BEST_SHIFT 48
#define BG_PREC0_BEST_MASK (0x7ull << 48)
#define BG_PREC0_NOFF_SHIFT 51
#define BG_PREC0_NOFF_MASK (0x7ull << 51)
#define BG_PREC0_EXP_SHIFT 54
#define BG_PREC0_EXP_MASK (0x1Full << 54)
#define BG_PREC0_PULSE_SHIFT 60
#define BG_PREC0_PULSE_MASK (0xFull << 60)
#define BG_PREC2_PHASE_MASK 0xFFFFull
/* Metric m_i, 12 bits signed: m_0 to m_3 in beat 2, m_4 to m_7 in beat 3 */
#define BG_PREC_METRIC_SHIFT(i) ((i) < 4 ? 16 + 12 * (i) : 12 * ((i) - 4))
#define BG_PREC_METRIC_MASK 0xFFFull
#define BG_PREC3_DT_SHIFT 48
#define BG_PREC3_DT_MASK (0xFFFFull << 48)

#endif /* BG_REGS_H */
