#pragma once

#include <cstdint>

namespace mv {

#if defined(MV_BUILD_LARGE)
constexpr const char* kBuildName = "large";
constexpr int kPorts = 32;
constexpr int kDataWidth = 512;
constexpr int kBufferCells = 2048;
constexpr int kGroups = 4096;
constexpr int kEgressCells = 64;
constexpr int kEngines = 5;
#elif defined(MV_BUILD_SMALL)
constexpr const char* kBuildName = "small";
constexpr int kPorts = 8;
constexpr int kDataWidth = 256;
constexpr int kBufferCells = 1024;
constexpr int kGroups = 1024;
constexpr int kEgressCells = 64;
constexpr int kEngines = 3;
#elif defined(MV_BUILD_PNR)
// the layout build, which runs only the gate-level checks
constexpr const char* kBuildName = "pnr";
constexpr int kPorts = 4;
constexpr int kDataWidth = 256;
constexpr int kBufferCells = 64;
constexpr int kGroups = 16;
constexpr int kEgressCells = 8;
constexpr int kEngines = 3;
#else
#error "build not selected"
#endif

constexpr int kClasses = 8;
constexpr int kCellBytes = 256;
constexpr int kHeaderBytes = 16;
constexpr int kPayloadMax = kCellBytes - kHeaderBytes;
constexpr int kBeatBytes = kDataWidth / 8;
constexpr int kBeats = kCellBytes / kBeatBytes;
constexpr int kSlot = kBeats;
// cycles from a cell's last beat to the earliest slot start that queues it
constexpr int kEnqueueDelay = 8;
constexpr uint64_t kPortMask = kPorts == 64 ? ~0ull : ((1ull << kPorts) - 1);

}  // namespace mv
