#pragma once

#include <cstdint>
#include <vector>

namespace mv {

struct Header {
  int cls = 0;
  bool multicast = false;
  int dest = 0;
  int length = 240;
  uint16_t flow = 0;
  bool ect = false;
  bool ce = false;
};

uint16_t crc16(const uint8_t* data, int length);

// bytes 0 to 15, check bytes included
void encode_header(uint8_t* bytes, const Header& header);
Header decode_header(const uint8_t* bytes);
bool header_check_ok(const uint8_t* bytes);

// the check bytes of a header with CE set differ from those with CE clear by this value
constexpr uint16_t kMarkCheckXor = 0x9DCF;

// bytes 16 onward carry the tag and a pattern derived from it
void fill_payload(uint8_t* cell, uint64_t tag);
uint64_t payload_tag(const uint8_t* cell);
bool payload_ok(const uint8_t* cell, uint64_t tag);

bool cell_format_self_test();

}  // namespace mv
