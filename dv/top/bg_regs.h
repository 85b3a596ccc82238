// Register offsets of the interface specification, for the harness
#pragma once

#include <cstdint>

namespace bgreg {

constexpr uint16_t kId = 0x000;
constexpr uint16_t kVersion = 0x004;
constexpr uint16_t kBuild = 0x008;
constexpr uint16_t kCtrl = 0x010;
constexpr uint16_t kDiv = 0x014;
constexpr uint16_t kAdcLat = 0x018;
constexpr uint16_t kFeCtrl = 0x01C;
constexpr uint16_t kSampleLo = 0x020;
constexpr uint16_t kSampleHi = 0x024;
constexpr uint16_t kLostCount = 0x028;
constexpr uint16_t kAdcErrCount = 0x02C;
constexpr uint16_t kLateCount = 0x030;
constexpr uint16_t kStartLead = 0x034;

constexpr uint16_t kTbCmd = 0x100;
constexpr uint16_t kTbIncFrac = 0x104;
constexpr uint16_t kTbIncNs = 0x108;
constexpr uint16_t kTbLoadSecLo = 0x110;
constexpr uint16_t kTbLoadSecHi = 0x114;
constexpr uint16_t kTbLoadNs = 0x118;
constexpr uint16_t kTbLoadFrac = 0x11C;
constexpr uint16_t kTbStepNs = 0x120;
constexpr uint16_t kTbStepFrac = 0x124;
constexpr uint16_t kTbSlewFrac = 0x128;
constexpr uint16_t kTbSlewNs = 0x12C;
constexpr uint16_t kTbSlewCycles = 0x130;
constexpr uint16_t kTbStatus = 0x134;
constexpr uint16_t kTbSnapSecLo = 0x140;
constexpr uint16_t kTbSnapSecHi = 0x144;
constexpr uint16_t kTbSnapNs = 0x148;
constexpr uint16_t kTbSnapFrac = 0x14C;
constexpr uint16_t kPpsCtrl = 0x150;
constexpr uint16_t kPpsOffsetNs = 0x154;
constexpr uint16_t kPpsOffsetFrac = 0x158;
constexpr uint16_t kPpsWidth = 0x15C;

constexpr uint32_t kTbLoad = 1u << 0;
constexpr uint32_t kTbStep = 1u << 1;
constexpr uint32_t kTbSlew = 1u << 2;
constexpr uint32_t kTbIncSet = 1u << 3;
constexpr uint32_t kTbSlewStop = 1u << 4;

constexpr uint16_t kIrqStatus = 0x200;
constexpr uint16_t kIrqEnable = 0x204;
constexpr uint16_t kLockEvent = 0x208;
constexpr uint16_t kLockMask = 0x20C;
constexpr uint16_t kSlipEvent = 0x210;
constexpr uint16_t kSlipMask = 0x214;
constexpr uint16_t kCommitErr = 0x218;
constexpr uint16_t kLockState = 0x21C;

constexpr uint32_t kIrqLock = 1u << 0;
constexpr uint32_t kIrqSlip = 1u << 1;
constexpr uint32_t kIrqRingThresh = 1u << 2;
constexpr uint32_t kIrqRingErr = 1u << 3;
constexpr uint32_t kIrqRingOvf = 1u << 4;
constexpr uint32_t kIrqAdcFrame = 1u << 6;
constexpr uint32_t kIrqLostWindow = 1u << 7;
constexpr uint32_t kIrqLateUpdate = 1u << 8;
constexpr uint32_t kIrqCommitRefused = 1u << 9;

constexpr uint16_t kRingBaseLo = 0x300;
constexpr uint16_t kRingBaseHi = 0x304;
constexpr uint16_t kRingSize = 0x308;
constexpr uint16_t kRingCtrl = 0x30C;
constexpr uint16_t kRingWr = 0x310;
constexpr uint16_t kRingRd = 0x314;
constexpr uint16_t kRingThresh = 0x318;
constexpr uint16_t kRingFullDrop = 0x31C;
constexpr uint16_t kRingOvfDrop = 0x320;
constexpr uint16_t kRingErrDrop = 0x324;
constexpr uint16_t kRingStatus = 0x328;

constexpr uint16_t kSlotCommit = 0x1800;
constexpr uint16_t kSlotEnabled = 0x1804;

// Slot shadow word w of slot s, status word of slot s, template tap j of slot s
constexpr uint16_t shadow(unsigned s, unsigned w) { return uint16_t(0x1000 + 64 * s + 4 * w); }
constexpr uint16_t status(unsigned s, unsigned w) { return uint16_t(0x2000 + 32 * s + 4 * w); }
constexpr uint16_t tap(unsigned s, unsigned j) { return uint16_t(0x4000 + 256 * s + 4 * j); }

enum ShadowWord : unsigned {
  kSwCtrl = 0,
  kSwStartLo,
  kSwStartHi,
  kSwStartFrac,
  kSwGri,
  kSwGriFrac,
  kSwPulses,
  kSwCode,
  kSwTrack,
  kSwWeight0,
  kSwWeight1,
  kSwLoop,
  kSwLock,
  kSwEcd,
  kSwEcdExp,
  kSwXrate,
};

// cross-rate, notch bank, data pulses
constexpr uint16_t kXrateCtrl = 0x038;  // [15:0] GUARD, [16] CANCEL_EN
constexpr uint16_t kPpsSkipCount = 0x160;
constexpr uint16_t kNotchCtrl = 0x600;
constexpr uint16_t kNotchClip = 0x604;
inline uint16_t notch_cfg(unsigned loop, unsigned i) { return uint16_t(0x640 + 8 * (8 * loop + i)); }
inline uint16_t notch_freq(unsigned loop, unsigned i) { return uint16_t(0x644 + 8 * (8 * loop + i)); }
constexpr uint16_t kNotchPhaseDly0 = 0x6F0;
constexpr uint16_t kNotchPhaseDly1 = 0x6F4;
constexpr uint16_t kNotchGroupDly0 = 0x6F8;
constexpr uint16_t kNotchGroupDly1 = 0x6FC;
constexpr uint16_t kPpmCtrl = 0x700;
inline uint16_t ppm_offset(unsigned i) { return uint16_t(0x720 + 4 * i); }

// acquisition
constexpr uint16_t kAcqCtrl = 0x400;  // [0] START, [1] STOP, [2] REARM, [9:8] template length
constexpr uint16_t kAcqGri = 0x404;
constexpr uint16_t kAcqGriFrac = 0x408;
constexpr uint16_t kAcqFolds = 0x40C;
constexpr uint16_t kAcqCodeM = 0x410;
constexpr uint16_t kAcqCodeS = 0x414;
constexpr uint16_t kAcqStatus = 0x418;  // [0] busy, [1] done, [2] settings error, [31:16] pass
constexpr uint16_t kAcqPulses = 0x41C;  // [4:0] pulses, [31:16] spacing
inline uint16_t acq_tap(unsigned j) { return uint16_t(0x440 + 4 * j); }
inline uint16_t peak_reg(unsigned i, unsigned word) { return uint16_t(0x480 + 16 * i + 4 * word); }
constexpr uint16_t kPeakPass = 0x500;
constexpr uint16_t kPeakGri = 0x504;
constexpr uint16_t kPeakGriFrac = 0x508;
constexpr uint16_t kPeakOriginLo = 0x50C;
constexpr uint16_t kPeakOriginHi = 0x510;
constexpr uint16_t kHandoff = 0x520;  // [15:0] pass, [18:16] peak, [28:24] slot
constexpr uint16_t kHandoffLead = 0x524;
constexpr uint16_t kHandoffStatus = 0x528;  // [0] busy, [1] refused, [2] committed, [4:3] cause, [12:8] slot
constexpr uint32_t kIrqAcqDone = 1u << 5;
constexpr uint32_t kIrqHandoffRefused = 1u << 10;
constexpr uint32_t kIrqPpsSkip = 1u << 11;
constexpr uint32_t kIrqAcqRefused = 1u << 12;

}  // namespace bgreg
