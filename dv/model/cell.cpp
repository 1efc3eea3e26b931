#include "cell.h"

#include <cstring>

namespace mv {

namespace {

constexpr uint64_t kTagMark = 0x5A00000000000000ull;

uint64_t mix(uint64_t value) {
  value += 0x9E3779B97F4A7C15ull;
  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
  return value ^ (value >> 31);
}

uint8_t pattern_byte(uint64_t tag, int index) {
  return static_cast<uint8_t>(mix(tag * 257 + static_cast<uint64_t>(index / 8)) >> (8 * (index % 8)));
}

}  // namespace

uint16_t crc16(const uint8_t* data, int length) {
  uint16_t crc = 0xFFFF;
  for (int index = 0; index < length; ++index) {
    crc ^= static_cast<uint16_t>(data[index]) << 8;
    for (int bit = 0; bit < 8; ++bit)
      crc = (crc & 0x8000) ? static_cast<uint16_t>((crc << 1) ^ 0x1021) : static_cast<uint16_t>(crc << 1);
  }
  return crc;
}

void encode_header(uint8_t* bytes, const Header& header) {
  std::memset(bytes, 0, 16);
  bytes[0] = static_cast<uint8_t>((header.cls & 7) | (header.multicast ? 8 : 0) | (header.ect ? 0x10 : 0) |
                                  (header.ce ? 0x20 : 0));
  bytes[1] = static_cast<uint8_t>(header.dest & 0xFF);
  bytes[2] = static_cast<uint8_t>((header.dest >> 8) & 0xF);
  bytes[3] = static_cast<uint8_t>(header.length & 0xFF);
  bytes[4] = static_cast<uint8_t>(header.flow & 0xFF);
  bytes[5] = static_cast<uint8_t>(header.flow >> 8);
  uint16_t check = crc16(bytes, 14);
  bytes[14] = static_cast<uint8_t>(check >> 8);
  bytes[15] = static_cast<uint8_t>(check & 0xFF);
}

Header decode_header(const uint8_t* bytes) {
  Header header;
  header.cls = bytes[0] & 7;
  header.multicast = (bytes[0] >> 3) & 1;
  header.ect = (bytes[0] >> 4) & 1;
  header.ce = (bytes[0] >> 5) & 1;
  header.dest = bytes[1] | ((bytes[2] & 0xF) << 8);
  header.length = bytes[3];
  header.flow = static_cast<uint16_t>(bytes[4] | (bytes[5] << 8));
  return header;
}

bool header_check_ok(const uint8_t* bytes) {
  uint16_t check = crc16(bytes, 14);
  return bytes[14] == (check >> 8) && bytes[15] == (check & 0xFF);
}

void fill_payload(uint8_t* cell, uint64_t tag) {
  uint64_t marked = tag | kTagMark;
  for (int index = 0; index < 8; ++index) cell[16 + index] = static_cast<uint8_t>(marked >> (8 * index));
  for (int index = 24; index < 256; ++index) cell[index] = pattern_byte(tag, index);
}

uint64_t payload_tag(const uint8_t* cell) {
  uint64_t marked = 0;
  for (int index = 0; index < 8; ++index) marked |= static_cast<uint64_t>(cell[16 + index]) << (8 * index);
  if ((marked & 0xFF00000000000000ull) != kTagMark) return ~0ull;
  return marked & ~kTagMark;
}

bool payload_ok(const uint8_t* cell, uint64_t tag) {
  for (int index = 24; index < 256; ++index)
    if (cell[index] != pattern_byte(tag, index)) return false;
  return payload_tag(cell) == tag;
}

bool cell_format_self_test() {
  const uint8_t check_string[] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  if (crc16(check_string, 9) != 0x29B1) return false;

  // unicast class 5 to output 3, length 240, flow hash 0x1234
  Header header;
  header.cls = 5;
  header.dest = 3;
  header.length = 240;
  header.flow = 0x1234;
  uint8_t bytes[16];
  encode_header(bytes, header);
  const uint8_t expected[6] = {0x05, 0x03, 0x00, 0xF0, 0x34, 0x12};
  if (std::memcmp(bytes, expected, 6) != 0) return false;
  if (bytes[14] != 0x47 || bytes[15] != 0x04) return false;

  // setting CE changes the check by the same value for every header
  for (uint16_t flow : {0x0000, 0x1234, 0xBEEF}) {
    for (int cls = 0; cls < 8; cls += 3) {
      Header plain = header;
      plain.flow = flow;
      plain.cls = cls;
      plain.ect = true;
      Header marked = plain;
      marked.ce = true;
      uint8_t before[16];
      uint8_t after[16];
      encode_header(before, plain);
      encode_header(after, marked);
      uint16_t change = static_cast<uint16_t>(((before[14] ^ after[14]) << 8) | (before[15] ^ after[15]));
      if (change != kMarkCheckXor || after[0] != (before[0] | 0x20)) return false;
    }
  }
  return true;
}

}  // namespace mv
