// Record model: expected fields of a physics record, beat layout and parser.
#include "record_model.h"

#include <cinttypes>
#include <cstdio>
#include <sstream>

namespace sgt_model {
namespace record {

namespace {

constexpr uint64_t kTimeMask = (uint64_t{1} << 48) - 1;

int64_t time_diff(uint64_t a, uint64_t b) {
  uint64_t raw = (a - b) & kTimeMask;
  if (raw & (uint64_t{1} << 47)) return static_cast<int64_t>(raw) - (int64_t{1} << 48);
  return static_cast<int64_t>(raw);
}

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

std::string prim_text(const Prim& prim) { return hex(prim.time) + "/" + hex(prim.payload); }

}  // namespace

size_t Fields::beats() const {
  size_t total = kHeaderBeats;
  for (const std::vector<Prim>& list : prims) total += list.size();
  return total;
}

// BEATS

std::vector<uint64_t> encode(const Fields& fields) {
  std::vector<uint64_t> beats;
  beats.push_back((uint64_t{fields.event} << 32) | (uint64_t{fields.type & 0xFu} << 28) |
                  (uint64_t{fields.lost_causes & 0x7FFu} << 16) | fields.lost_count);
  beats.push_back((uint64_t{fields.truncated} << 48) | (fields.ref_time & kTimeMask));
  beats.push_back((uint64_t{fields.matched} << 48) | (uint64_t{fields.accepted} << 32) |
                  (uint64_t{fields.late} << 16) | fields.incomplete);
  uint64_t counts = 0;
  for (int s = 0; s < kSources; ++s) counts |= uint64_t{fields.counts[s] & 0xFu} << (4 * s);
  beats.push_back(counts);
  for (int s = 0; s < kSources; ++s)
    for (const Prim& prim : fields.prims[s]) beats.push_back(((prim.time & kTimeMask) << 16) | prim.payload);
  return beats;
}

std::string parse(const std::vector<uint64_t>& beats, Fields* fields) {
  if (beats.size() < kHeaderBeats) return "record of " + std::to_string(beats.size()) + " beats";
  *fields = Fields{};
  fields->event = static_cast<uint32_t>(beats[0] >> 32);
  fields->type = static_cast<unsigned>((beats[0] >> 28) & 0xFu);
  if ((beats[0] >> 27) & 1u) return "beat 0 bit 27 set";
  fields->lost_causes = static_cast<uint16_t>((beats[0] >> 16) & 0x7FFu);
  fields->lost_count = static_cast<uint16_t>(beats[0] & 0xFFFFu);
  fields->truncated = static_cast<uint16_t>(beats[1] >> 48);
  fields->ref_time = beats[1] & kTimeMask;
  fields->matched = static_cast<uint16_t>(beats[2] >> 48);
  fields->accepted = static_cast<uint16_t>(beats[2] >> 32);
  fields->late = static_cast<uint16_t>(beats[2] >> 16);
  fields->incomplete = static_cast<uint16_t>(beats[2]);
  size_t total = kHeaderBeats;
  for (int s = 0; s < kSources; ++s) {
    fields->counts[s] = static_cast<uint8_t>((beats[3] >> (4 * s)) & 0xFu);
    if (fields->counts[s] > kWindowDepth) return "source " + std::to_string(s) + " count above eight";
    total += fields->counts[s];
  }
  if (beats.size() != total)
    return "record of " + std::to_string(beats.size()) + " beats where the counts give " + std::to_string(total);
  size_t next = kHeaderBeats;
  for (int s = 0; s < kSources; ++s) {
    for (unsigned k = 0; k < fields->counts[s]; ++k) {
      Prim prim;
      prim.time = beats[next] >> 16;
      prim.payload = static_cast<uint16_t>(beats[next] & 0xFFFFu);
      fields->prims[s].push_back(prim);
      ++next;
    }
  }
  return "";
}

// WINDOWS

std::vector<Prim> window(const std::vector<Prim>& committed, uint64_t ref_time, uint32_t half_width) {
  std::vector<Prim> list;
  const int64_t hw = half_width;
  size_t low = 0;
  size_t high = committed.size();
  while (low < high) {
    size_t middle = (low + high) / 2;
    if (time_diff(committed[middle].time, ref_time) < -hw)
      low = middle + 1;
    else
      high = middle;
  }
  for (size_t k = low; k < committed.size() && time_diff(committed[k].time, ref_time) <= hw; ++k)
    list.push_back(committed[k]);
  return list;
}

// COMPARISON

std::string compare(const Fields& expected, const std::array<std::vector<Prim>, kSources>& in_window,
                    int ref_source, const Fields& observed) {
  std::ostringstream diff;
  auto field = [&](const char* name, uint64_t want, uint64_t got) {
    if (want != got && diff.str().empty()) diff << name << " expected " << hex(want) << ", observed " << hex(got);
  };
  field("event number", expected.event, observed.event);
  field("trigger type", expected.type, observed.type);
  field("reference time", expected.ref_time, observed.ref_time);
  field("truncated mask", expected.truncated & ~expected.truncated_either,
        observed.truncated & ~expected.truncated_either);
  field("matched conditions", expected.matched, observed.matched);
  field("accepted conditions", expected.accepted, observed.accepted);
  field("late mask", expected.late, observed.late);
  field("incomplete mask", expected.incomplete, observed.incomplete);
  if (!diff.str().empty()) return diff.str();

  for (int s = 0; s < kSources; ++s) {
    const std::vector<Prim>& want = expected.prims[s];
    const std::vector<Prim>& got = observed.prims[s];
    if (((expected.truncated >> s) & 1u) == 0) {
      if (want.size() != got.size())
        return "source " + std::to_string(s) + " count expected " + std::to_string(want.size()) + ", observed " +
               std::to_string(got.size());
      for (size_t k = 0; k < want.size(); ++k)
        if (!(want[k] == got[k]))
          return "source " + std::to_string(s) + " primitive " + std::to_string(k) + " expected " +
                 prim_text(want[k]) + ", observed " + prim_text(got[k]);
      continue;
    }
    // Truncated: eight consecutive entries of the window
    const std::vector<Prim>& all = in_window[s];
    if (got.size() != kWindowDepth)
      return "source " + std::to_string(s) + " truncated with " + std::to_string(got.size()) + " primitives";
    bool found = false;
    for (size_t first = 0; first + kWindowDepth <= all.size() && !found; ++first) {
      bool same = true;
      bool has_ref = s != ref_source;
      for (size_t k = 0; k < kWindowDepth && same; ++k) {
        same = all[first + k] == got[k];
        if (all[first + k].time == expected.ref_time) has_ref = true;
      }
      found = same && has_ref;
    }
    if (!found)
      return "source " + std::to_string(s) + " truncated primitives are not eight consecutive window entries" +
             (s == ref_source ? " holding the reference" : "");
  }
  return "";
}

std::string describe(const Fields& fields) {
  std::ostringstream text;
  text << "event " << fields.event << " type " << fields.type << " ref " << hex(fields.ref_time) << " lost "
       << fields.lost_count << " causes " << hex(fields.lost_causes) << " matched " << hex(fields.matched)
       << " accepted " << hex(fields.accepted) << " late " << hex(fields.late) << " incomplete "
       << hex(fields.incomplete) << " truncated " << hex(fields.truncated) << " counts";
  for (int s = 0; s < kSources; ++s) text << (s ? "," : " ") << unsigned{fields.counts[s]};
  return text.str();
}

}  // namespace record
}  // namespace sgt_model
