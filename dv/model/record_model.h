// Record model: expected fields of a physics record, beat layout and parser.
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace sgt_model {
namespace record {

constexpr int kSources = 16;
constexpr unsigned kHeaderBeats = 4;
constexpr unsigned kWindowDepth = 8;

struct Prim {
  uint64_t time = 0;  // compensated, 48 bits
  uint16_t payload = 0;
  bool operator==(const Prim& other) const { return time == other.time && payload == other.payload; }
};

struct Fields {
  uint32_t event = 0;
  unsigned type = 0;
  uint16_t lost_causes = 0;  // 11 bits
  uint16_t lost_count = 0;
  uint16_t truncated = 0;
  uint16_t truncated_either = 0;  // expected only: sources whose truncated bit may take either value
  uint64_t ref_time = 0;
  uint16_t matched = 0;
  uint16_t accepted = 0;
  uint16_t late = 0;
  uint16_t incomplete = 0;
  std::array<uint8_t, kSources> counts{};
  std::array<std::vector<Prim>, kSources> prims;
  size_t beats() const;
};

std::vector<uint64_t> encode(const Fields& fields);

// Parses beats of one record; returns an empty string or the reason the beats are not a record.
std::string parse(const std::vector<uint64_t>& beats, Fields* fields);

// Window contents of one source for reference time ref_time, oldest first, taken from the source's
// committed entries in time order.
std::vector<Prim> window(const std::vector<Prim>& committed, uint64_t ref_time, uint32_t half_width);

// Compares the header and primitive fields other than the lost count and causes. A source with more
// than eight entries in its window may carry any eight consecutive ones, and on the reference source
// these must include the reference. Returns an empty string or the first difference.
std::string compare(const Fields& expected, const std::array<std::vector<Prim>, kSources>& in_window,
                    int ref_source, const Fields& observed);

std::string describe(const Fields& fields);

}  // namespace record
}  // namespace sgt_model
