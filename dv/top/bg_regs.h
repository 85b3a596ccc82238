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

}  // namespace bgreg
