// Harness names of the registers, each defined by the shipped register header
#pragma once

#include <cstdint>

#include "../../include/bg_regs.h"

namespace bgreg {

constexpr uint16_t kId = BG_ID;
constexpr uint16_t kVersion = BG_VERSION;
constexpr uint16_t kBuild = BG_BUILD;
constexpr uint16_t kCtrl = BG_CTRL;
constexpr uint16_t kDiv = BG_DIV;
constexpr uint16_t kAdcLat = BG_ADC_LAT;
constexpr uint16_t kFeCtrl = BG_FE_CTRL;
constexpr uint16_t kSampleLo = BG_SAMPLE_LO;
constexpr uint16_t kSampleHi = BG_SAMPLE_HI;
constexpr uint16_t kLostCount = BG_LOST_COUNT;
constexpr uint16_t kAdcErrCount = BG_ADC_ERR_COUNT;
constexpr uint16_t kLateCount = BG_LATE_COUNT;
constexpr uint16_t kStartLead = BG_START_LEAD;

constexpr uint16_t kTbCmd = BG_TB_CMD;
constexpr uint16_t kTbIncFrac = BG_TB_INC_FRAC;
constexpr uint16_t kTbIncNs = BG_TB_INC_NS;
constexpr uint16_t kTbLoadSecLo = BG_TB_LOAD_SEC_LO;
constexpr uint16_t kTbLoadSecHi = BG_TB_LOAD_SEC_HI;
constexpr uint16_t kTbLoadNs = BG_TB_LOAD_NS;
constexpr uint16_t kTbLoadFrac = BG_TB_LOAD_FRAC;
constexpr uint16_t kTbStepNs = BG_TB_STEP_NS;
constexpr uint16_t kTbStepFrac = BG_TB_STEP_FRAC;
constexpr uint16_t kTbSlewFrac = BG_TB_SLEW_FRAC;
constexpr uint16_t kTbSlewNs = BG_TB_SLEW_NS;
constexpr uint16_t kTbSlewCycles = BG_TB_SLEW_CYCLES;
constexpr uint16_t kTbStatus = BG_TB_STATUS;
constexpr uint16_t kTbSnapSecLo = BG_TB_SNAP_SEC_LO;
constexpr uint16_t kTbSnapSecHi = BG_TB_SNAP_SEC_HI;
constexpr uint16_t kTbSnapNs = BG_TB_SNAP_NS;
constexpr uint16_t kTbSnapFrac = BG_TB_SNAP_FRAC;
constexpr uint16_t kPpsCtrl = BG_PPS_CTRL;
constexpr uint16_t kPpsOffsetNs = BG_PPS_OFFSET_NS;
constexpr uint16_t kPpsOffsetFrac = BG_PPS_OFFSET_FRAC;
constexpr uint16_t kPpsWidth = BG_PPS_WIDTH;

constexpr uint32_t kTbLoad = BG_TB_CMD_LOAD;
constexpr uint32_t kTbStep = BG_TB_CMD_STEP;
constexpr uint32_t kTbSlew = BG_TB_CMD_SLEW;
constexpr uint32_t kTbIncSet = BG_TB_CMD_INC_SET;
constexpr uint32_t kTbSlewStop = BG_TB_CMD_SLEW_STOP;

constexpr uint16_t kIrqStatus = BG_IRQ_STATUS;
constexpr uint16_t kIrqEnable = BG_IRQ_ENABLE;
constexpr uint16_t kLockEvent = BG_LOCK_EVENT;
constexpr uint16_t kLockMask = BG_LOCK_MASK;
constexpr uint16_t kSlipEvent = BG_SLIP_EVENT;
constexpr uint16_t kSlipMask = BG_SLIP_MASK;
constexpr uint16_t kCommitErr = BG_COMMIT_ERR;
constexpr uint16_t kLockState = BG_LOCK_STATE;

constexpr uint32_t kIrqLock = BG_IRQ_LOCK;
constexpr uint32_t kIrqSlip = BG_IRQ_SLIP;
constexpr uint32_t kIrqRingThresh = BG_IRQ_RING_THRESH;
constexpr uint32_t kIrqRingErr = BG_IRQ_RING_ERR;
constexpr uint32_t kIrqRingOvf = BG_IRQ_RING_OVF;
constexpr uint32_t kIrqAdcFrame = BG_IRQ_ADC_FRAME;
constexpr uint32_t kIrqLostWindow = BG_IRQ_LOST_WINDOW;
constexpr uint32_t kIrqLateUpdate = BG_IRQ_LATE_UPDATE;
constexpr uint32_t kIrqCommitRefused = BG_IRQ_COMMIT_REFUSED;

constexpr uint16_t kRingBaseLo = BG_RING_BASE_LO;
constexpr uint16_t kRingBaseHi = BG_RING_BASE_HI;
constexpr uint16_t kRingSize = BG_RING_SIZE;
constexpr uint16_t kRingCtrl = BG_RING_CTRL;
constexpr uint16_t kRingWr = BG_RING_WR;
constexpr uint16_t kRingRd = BG_RING_RD;
constexpr uint16_t kRingThresh = BG_RING_THRESH;
constexpr uint16_t kRingFullDrop = BG_RING_FULL_DROP;
constexpr uint16_t kRingOvfDrop = BG_RING_OVF_DROP;
constexpr uint16_t kRingErrDrop = BG_RING_ERR_DROP;
constexpr uint16_t kRingStatus = BG_RING_STATUS;

constexpr uint16_t kSlotCommit = BG_SLOT_COMMIT;
constexpr uint16_t kSlotEnabled = BG_SLOT_ENABLED;

// Slot shadow word w of slot s, status word of slot s, template tap j of slot s
constexpr uint16_t shadow(unsigned s, unsigned w) { return uint16_t(BG_SHADOW(s, w)); }
constexpr uint16_t status(unsigned s, unsigned w) { return uint16_t(BG_SLOT_STATE(s) + 4 * w); }
constexpr uint16_t tap(unsigned s, unsigned j) { return uint16_t(BG_TEMPLATE(s, j)); }

enum ShadowWord : unsigned {
  kSwCtrl = BG_SW_CTRL,
  kSwStartLo = BG_SW_START_LO,
  kSwStartHi = BG_SW_START_HI,
  kSwStartFrac = BG_SW_START_FRAC,
  kSwGri = BG_SW_GRI,
  kSwGriFrac = BG_SW_GRI_FRAC,
  kSwPulses = BG_SW_PULSES,
  kSwCode = BG_SW_CODE,
  kSwTrack = BG_SW_TRACK,
  kSwWeight0 = BG_SW_WEIGHT0,
  kSwWeight1 = BG_SW_WEIGHT1,
  kSwLoop = BG_SW_LOOP,
  kSwLock = BG_SW_LOCK,
  kSwEcd = BG_SW_ECD,
  kSwEcdExp = BG_SW_ECD_EXP,
  kSwXrate = BG_SW_XRATE,
};

// cross-rate, notch bank, data pulses
constexpr uint16_t kXrateCtrl = BG_XRATE_CTRL;
constexpr uint16_t kPpsSkipCount = BG_PPS_SKIP_COUNT;
constexpr uint16_t kNotchCtrl = BG_NOTCH_CTRL;
constexpr uint16_t kNotchClip = BG_NOTCH_CLIP;
// channel 2, the E channel, has its notches 0x400 above loop 0's
inline uint16_t notch_cfg(unsigned loop, unsigned i) {
  return uint16_t(loop == 2 ? BG_NOTCH_CFG2(i) : BG_NOTCH_CFG(loop, i));
}
inline uint16_t notch_freq(unsigned loop, unsigned i) {
  return uint16_t(loop == 2 ? BG_NOTCH_FREQ2(i) : BG_NOTCH_FREQ(loop, i));
}
constexpr uint16_t kNotchPhaseDly0 = BG_NOTCH_PHASE_DLY0;
constexpr uint16_t kNotchPhaseDly1 = BG_NOTCH_PHASE_DLY1;
constexpr uint16_t kNotchGroupDly0 = BG_NOTCH_GROUP_DLY0;
constexpr uint16_t kNotchGroupDly1 = BG_NOTCH_GROUP_DLY1;
constexpr uint16_t kNotchLink = BG_NOTCH_LINK;
constexpr uint32_t kNotchLinkEn = BG_NOTCH_LINK_EN;
constexpr uint32_t kNotchFreqGuard = BG_NOTCH_FREQ_GUARD;
constexpr uint16_t kNotchClip2 = BG_NOTCH_CLIP2;
constexpr uint16_t kNotchPhaseDly2 = BG_NOTCH_PHASE_DLY2;
constexpr uint16_t kNotchGroupDly2 = BG_NOTCH_GROUP_DLY2;
constexpr uint16_t kPpmCtrl = BG_PPM_CTRL;
inline uint16_t ppm_offset(unsigned i) { return uint16_t(BG_PPM_OFFSET(i)); }
inline uint16_t ecd_weight0(unsigned j) { return uint16_t(BG_ECD_W0(j)); }
inline uint16_t ecd_weight1(unsigned j) { return uint16_t(BG_ECD_W1(j)); }

// acquisition
constexpr uint16_t kAcqCtrl = BG_ACQ_CTRL;
constexpr uint16_t kAcqGri = BG_ACQ_GRI;
constexpr uint16_t kAcqGriFrac = BG_ACQ_GRI_FRAC;
constexpr uint16_t kAcqFolds = BG_ACQ_FOLDS;
constexpr uint16_t kAcqCodeM = BG_ACQ_CODE_M;
constexpr uint16_t kAcqCodeS = BG_ACQ_CODE_S;
constexpr uint16_t kAcqStatus = BG_ACQ_STATUS;
constexpr uint16_t kAcqPulses = BG_ACQ_PULSES;
inline uint16_t acq_tap(unsigned j) { return uint16_t(BG_ACQ_TAP(j)); }
// Peak i: word 0 offset, 1 flags, 2 and 3 energy
inline uint16_t peak_reg(unsigned i, unsigned word) {
  const unsigned words[4] = {BG_PEAK_OFFSET(i), BG_PEAK_FLAGS(i), BG_PEAK_ENERGY_LO(i), BG_PEAK_ENERGY_HI(i)};
  return uint16_t(words[word & 3]);
}
constexpr uint16_t kPeakPass = BG_PEAK_PASS;
constexpr uint16_t kPeakGri = BG_PEAK_GRI;
constexpr uint16_t kPeakGriFrac = BG_PEAK_GRI_FRAC;
constexpr uint16_t kPeakOriginLo = BG_PEAK_ORIGIN_LO;
constexpr uint16_t kPeakOriginHi = BG_PEAK_ORIGIN_HI;
constexpr uint16_t kHandoff = BG_HANDOFF;
constexpr uint16_t kHandoffLead = BG_HANDOFF_LEAD;
constexpr uint16_t kHandoffStatus = BG_HANDOFF_STATUS;
constexpr uint32_t kIrqAcqDone = BG_IRQ_ACQ_DONE;
constexpr uint32_t kIrqHandoffRefused = BG_IRQ_HANDOFF_REFUSED;
constexpr uint32_t kIrqPpsSkip = BG_IRQ_PPS_SKIP;
constexpr uint32_t kIrqAcqRefused = BG_IRQ_ACQ_REFUSED;

// E channel and adaptive nulling
constexpr uint32_t kBuildEEn = BG_BUILD_E_EN;
constexpr uint32_t kSwCtrlNull = BG_SW_CTRL_NULL;
constexpr uint16_t weight2(unsigned s) { return uint16_t(BG_WEIGHT2(s)); }
constexpr uint16_t slot_u_re(unsigned s, unsigned l) { return uint16_t(BG_SLOT_U_RE(s, l)); }
constexpr uint16_t slot_u_im(unsigned s, unsigned l) { return uint16_t(BG_SLOT_U_IM(s, l)); }
constexpr uint16_t slot_null(unsigned s) { return uint16_t(BG_SLOT_NULL(s)); }
constexpr uint32_t kSlotNullAdaptive = BG_SLOT_NULL_ADAPTIVE;
constexpr uint32_t kSlotNullFallback = BG_SLOT_NULL_FALLBACK;
constexpr uint32_t kRecFlagAdaptive = BG_REC_FLAG_ADAPTIVE;
constexpr uint32_t kRecFlagFallback = BG_REC_FLAG_FALLBACK;
constexpr uint32_t kRecFlagSwitch = BG_REC_FLAG_SIG_SWITCH;

constexpr uint16_t kNullMode = BG_NULL_MODE;
constexpr uint32_t kNullOff = BG_NULL_MODE_OFF;
constexpr uint32_t kNullRun = BG_NULL_MODE_RUN;
constexpr uint32_t kNullHold = BG_NULL_MODE_HOLD;
constexpr uint16_t kNullBlock = BG_NULL_BLOCK;
constexpr unsigned kNullBlockAShift = BG_NULL_BLOCK_A_SHIFT;
constexpr uint16_t kNullLoad = BG_NULL_LOAD;
constexpr unsigned kNullLoadDenEShift = BG_NULL_LOAD_DEN_E_SHIFT;
constexpr uint16_t kNullAvg = BG_NULL_AVG;
constexpr uint16_t kNullMin = BG_NULL_MIN;
constexpr uint16_t kNullGate = BG_NULL_GATE;
constexpr unsigned kNullGateTailShift = BG_NULL_GATE_TAIL_SHIFT;
constexpr uint32_t kNullGateEn = BG_NULL_GATE_EN;
constexpr uint16_t kNullStatus = BG_NULL_STATUS;
constexpr uint32_t kNullStatusIdent = BG_NULL_STATUS_IDENT;
constexpr uint32_t kNullStatusSat = BG_NULL_STATUS_SAT;
constexpr uint16_t kNullLast = BG_NULL_LAST;
constexpr uint16_t kNullSatCount = BG_NULL_SAT_COUNT;
constexpr uint16_t kNullSkipCount = BG_NULL_SKIP_COUNT;
constexpr uint16_t kNullFallbackCount = BG_NULL_FALLBACK_COUNT;
constexpr uint16_t kNullPubCount = BG_NULL_PUB_COUNT;
constexpr uint16_t kNullSnap = BG_NULL_SNAP;
constexpr uint16_t null_r(unsigned i) { return uint16_t(BG_NULL_R(i)); }
constexpr uint16_t kNullMDiag01 = BG_NULL_M_DIAG01;
constexpr uint16_t kNullMDiag2 = BG_NULL_M_DIAG2;
constexpr uint32_t kNullMDiag2Ident = BG_NULL_M_DIAG2_IDENT;
constexpr uint32_t kNullMDiag2Sat = BG_NULL_M_DIAG2_SAT;
constexpr uint16_t null_m_off(unsigned i) { return uint16_t(BG_NULL_M_OFF(i)); }
constexpr uint16_t kNullMLast = BG_NULL_M_LAST;

}  // namespace bgreg
