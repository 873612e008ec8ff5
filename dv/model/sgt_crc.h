#pragma once

#include <zlib.h>

#include <cstdint>
#include <vector>

namespace sgt_model {

inline uint32_t link_crc32(const std::vector<uint32_t>& words) {
  uLong crc = crc32(0L, Z_NULL, 0);
  for (uint32_t word : words) {
    const Bytef bytes[4] = {static_cast<Bytef>(word & 0xFFu), static_cast<Bytef>((word >> 8) & 0xFFu),
                            static_cast<Bytef>((word >> 16) & 0xFFu), static_cast<Bytef>((word >> 24) & 0xFFu)};
    crc = crc32(crc, bytes, 4);
  }
  return static_cast<uint32_t>(crc);
}

}  // namespace sgt_model
