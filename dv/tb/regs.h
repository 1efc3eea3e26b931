#pragma once

#include <cstdint>

namespace mv::reg {

constexpr uint32_t kId = 0x000;
constexpr uint32_t kBuild = 0x004;
constexpr uint32_t kBuild2 = 0x008;
constexpr uint32_t kCtrl = 0x010;
constexpr uint32_t kStatus = 0x014;
constexpr uint32_t kIntStatus = 0x018;
constexpr uint32_t kIntEnable = 0x01C;
constexpr uint32_t kOutEnable = 0x020;
constexpr uint32_t kClassTier = 0x024;
constexpr uint32_t kLossless = 0x028;
constexpr uint32_t kRateCfg = 0x02C;
constexpr uint32_t kAgeLimit = 0x030;
constexpr uint32_t kXonHyst = 0x034;
constexpr uint32_t kAlpha = 0x038;
constexpr uint32_t kReservedMin = 0x040;
constexpr uint32_t kDrrQuantum = 0x060;
constexpr uint32_t kGroupIndex = 0x080;
constexpr uint32_t kGroupData = 0x084;
constexpr uint32_t kFenced = 0x090;
constexpr uint32_t kEccFirst = 0x094;
constexpr uint32_t kEccCorrected = 0x098;
constexpr uint32_t kErrInject = 0x09C;
constexpr uint32_t kHeadroom = 0x0A0;
constexpr uint32_t kStatSelect = 0x0D0;
constexpr uint32_t kStatLow = 0x0D4;
constexpr uint32_t kStatHigh = 0x0D8;
constexpr uint32_t kOutActive = 0x0C0;
constexpr uint32_t kFlushBusy = 0x0C4;
constexpr uint32_t kMarkEnable = 0x0E0;
constexpr uint32_t kEgressMark = 0x0E4;
constexpr uint32_t kBufUsed = 0x100;
constexpr uint32_t kMarkCfg = 0x180;

constexpr uint32_t kIdValue = 0x4D565130;

// CTRL
constexpr uint32_t kCtrlApply = 1u << 0;
constexpr uint32_t kCtrlStatClear = 1u << 1;

// STATUS
constexpr uint32_t kStatusSweepDone = 1u << 0;
constexpr uint32_t kStatusApplyPending = 1u << 1;
constexpr uint32_t kStatusFlushRunning = 1u << 2;
constexpr uint32_t kStatusClearRunning = 1u << 3;

// INT_STATUS and INT_ENABLE
constexpr uint32_t kIntUncorrectable = 1u << 0;
constexpr uint32_t kIntCorrected = 1u << 1;
constexpr uint32_t kIntMalformed = 1u << 2;
constexpr uint32_t kIntLosslessDrop = 1u << 3;
constexpr uint32_t kIntFlushDone = 1u << 4;
constexpr uint32_t kIntAll = 0x1F;

// statistics sets
constexpr int kSetAccepted = 0;
constexpr int kSetDropped = 1;
constexpr int kSetFlushed = 2;
constexpr int kSetMalformed = 3;
constexpr int kSetServed = 4;
constexpr int kSetDiscarded = 5;
constexpr int kSetCorrected = 6;
constexpr int kSetUncorrectable = 7;
constexpr int kSetMarked = 8;
constexpr int kStatSets = 9;

// MARK_CFG[c]
inline uint32_t mark_cfg(int min, int span, int pexp) {
  return static_cast<uint32_t>((min & 0xFFF) | ((span & 0xF) << 16) | ((pexp & 0xF) << 24));
}
constexpr uint32_t kMarkCfgReset = 0x00040010;
constexpr uint32_t kMarkCfgMask = 0x0F0F0FFF;

inline uint32_t stat_select(int set, int port, int field) {
  return static_cast<uint32_t>((set & 0xF) | ((port & 0x1F) << 8) | ((field & 0x7) << 16));
}

// memories of ECC_FIRST and ERR_INJECT
constexpr int kMemFreeList = 0;
constexpr int kMemRefCount = 1;
constexpr int kMemNextPointer = 2;
constexpr int kMemories = 3;

inline uint32_t err_inject(int memory, int input, bool double_bit) {
  return static_cast<uint32_t>((double_bit ? 1u : 0u) | ((memory & 3) << 8) | ((input & 0x1F) << 16));
}

constexpr uint32_t kEccFirstValid = 1u << 31;
inline int ecc_first_memory(uint32_t value) { return static_cast<int>((value >> 28) & 3); }
inline int ecc_first_input(uint32_t value) { return static_cast<int>((value >> 20) & 0x1F); }
inline int ecc_first_address(uint32_t value) { return static_cast<int>(value & 0xFFFF); }

}  // namespace mv::reg
