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
constexpr uint32_t kReservedMin = 0x040;
constexpr uint32_t kDrrQuantum = 0x060;
constexpr uint32_t kGroupIndex = 0x080;
constexpr uint32_t kGroupData = 0x084;
constexpr uint32_t kFenced = 0x090;
constexpr uint32_t kEccFirst = 0x094;
constexpr uint32_t kEccCorrected = 0x098;
constexpr uint32_t kErrInject = 0x09C;
constexpr uint32_t kBufUsed = 0x100;

constexpr uint32_t kIdValue = 0x4D565130;

}  // namespace mv::reg
