#include "admission_tracker.h"

#include <cstdio>
#include <tuple>
#include <cstdlib>

namespace sgt_top {

namespace {

constexpr size_t kMostAlternatives = 2048;
constexpr uint64_t kSpacingMost = 256;              // beyond every SPACING
constexpr uint64_t kNeverReleased = uint64_t{1} << 60;  // a slot no run reaches

}  // namespace

void AdmissionTracker::advance(Hypothesis& h, uint64_t limit) const {
  // Specials before the run start are cleared by it
  while (h.special_next < specials_.size() && special_key(specials_[h.special_next]) < h.applied) ++h.special_next;
  while (true) {
    const uint64_t special = h.special_next < specials_.size() ? special_key(specials_[h.special_next]) : ~0ULL;
    const uint64_t release = h.pending.empty() ? ~0ULL : release_key(h.pending.front());
    const uint64_t next = std::min(special, release);
    if (next >= limit) break;
    const uint64_t at = next / 2;
    if (next == special) {
      for (int e = 0; e < throttle::kEmulators; ++e) {
        throttle::Emulator emulator;
        emulator.configure(settings(e, at));
        emulator.set_projection(h.projection[e]);
        emulator.special(static_cast<int64_t>(specials_[h.special_next]));
        h.projection[e] = emulator.projection();
      }
      ++h.special_next;
    } else {
      const uint64_t slot = h.pending.front();
      h.pending.erase(h.pending.begin());
      // A reservation that sent no strobe was dropped, and every slot still pending is later
      if (!physics_strobes_.count(slot)) {
        const bool later = !h.pending.empty();
        for (int e = 0; e < throttle::kEmulators; ++e) {
          throttle::Emulator emulator;
          emulator.configure(settings(e, at));
          emulator.set_projection(h.projection[e]);
          emulator.set_reservations(h.reservations[e]);
          emulator.set_exact(replay_.exact(e, at));
          emulator.drop(later, static_cast<int64_t>(at));
          h.projection[e] = emulator.projection();
          h.reservations[e] = emulator.reservations();
        }
      }
    }
  }
  h.applied = std::max(h.applied, limit);

  // F below now acts as now, and a slot SPACING behind every later one no longer matters
  const uint64_t now = (h.applied - 1) / 2;
  for (int e = 0; e < throttle::kEmulators; ++e) {
    h.projection[e] = std::max(h.projection[e], static_cast<int64_t>(now));
    h.reservations[e] = std::max(h.reservations[e], static_cast<int64_t>(now));
  }
  if (h.last_slot != 0 && h.last_slot + kSpacingMost <= now) h.last_slot = 0;
}

bool AdmissionTracker::admits(const Hypothesis& h, uint64_t slot, uint64_t at) const {
  for (int e = 0; e < throttle::kEmulators; ++e) {
    const throttle::EmuSettings& emu = settings(e, at);
    if (!emu.enabled()) continue;
    const int64_t allowance = static_cast<int64_t>(emu.depth - 1) * static_cast<int64_t>(bound(e, at));
    if (h.projection[e] - static_cast<int64_t>(slot) > allowance) return false;
  }
  return true;
}

void AdmissionTracker::reserve(Hypothesis& h, uint64_t slot, uint64_t at) const {
  for (int e = 0; e < throttle::kEmulators; ++e) {
    throttle::Emulator emulator;
    emulator.configure(settings(e, at));
    emulator.set_projection(h.projection[e]);
    emulator.set_reservations(h.reservations[e]);
    emulator.reserve(static_cast<int64_t>(slot));
    h.projection[e] = emulator.projection();
    h.reservations[e] = emulator.reservations();
  }
  h.pending.insert(std::upper_bound(h.pending.begin(), h.pending.end(), slot), slot);
  h.last_slot = slot;
}

// An alternative that allows the next admission from an earlier cycle covers a later one that it reaches
// with the same state.
bool AdmissionTracker::dominates(const Hypothesis& earlier, const Hypothesis& later) const {
  if (earlier.from > later.from) return false;
  // Moving on only releases pending slots from the front, so the later one's must end the earlier one's
  if (later.pending.size() > earlier.pending.size() ||
      !std::equal(later.pending.begin(), later.pending.end(), earlier.pending.end() - later.pending.size()))
    return false;
  Hypothesis moved = earlier;
  advance(moved, later.applied);
  return moved.same_state(later);
}

void AdmissionTracker::merge(std::vector<Hypothesis>& list) const {
  auto key = [](const Hypothesis& h) {
    return std::tie(h.from, h.projection, h.reservations, h.last_slot, h.pending, h.special_next);
  };
  std::sort(list.begin(), list.end(), [&](const Hypothesis& a, const Hypothesis& b) { return key(a) < key(b); });
  list.erase(std::unique(list.begin(), list.end(), [&](const Hypothesis& a, const Hypothesis& b) { return key(a) == key(b); }),
             list.end());
  std::vector<Hypothesis> kept;
  for (Hypothesis& h : list) {
    bool covered = false;
    for (const Hypothesis& other : kept)
      if (other.from < h.from && dominates(other, h)) {
        covered = true;
        break;
      }
    if (!covered) kept.push_back(std::move(h));
  }
  list.swap(kept);
}

void AdmissionTracker::report(const char* what, const Candidate& candidate, const std::vector<Hypothesis>& list) const {
  if (!std::getenv("TB_DEBUG")) return;
  std::printf("alternatives: %s at slot %llu, admission %llu to %llu, strobe %d, drop cause %d, %zu held:", what,
              (unsigned long long)candidate.slot, (unsigned long long)candidate.low,
              (unsigned long long)candidate.high, int{candidate.strobe}, candidate.drop_cause, list.size());
  for (size_t k = 0; k < list.size() && k < 3; ++k) {
    std::printf(" [from %llu, %zu pending, F_proj - S", (unsigned long long)list[k].from, list[k].pending.size());
    for (int e = 0; e < throttle::kEmulators; ++e)
      std::printf(" %lld", (long long)(list[k].projection[e] - static_cast<int64_t>(candidate.slot)));
    std::printf("]");
  }
  std::printf("\n");
}

unsigned AdmissionTracker::admit(const Candidate& candidate, unsigned* after) {
  *after = 0;
  if (hypotheses_.empty()) return 0;
  std::vector<Hypothesis> next;
  unsigned before = 0;
  last_split_by_cycle_ = false;
  const uint64_t slot = candidate.slot;
  for (const Hypothesis& h : hypotheses_) {
    const uint64_t first = std::max(candidate.low, h.from);
    if (first > candidate.high) continue;

    // Nothing is reserved: the earliest admission covers every later one
    if (candidate.kind == kPass || candidate.kind == kDead) {
      Hypothesis child = h;
      advance(child, 2 * first + 2);
      child.from = first + 1;
      next.push_back(std::move(child));
      continue;
    }

    // Each admission cycle in turn. Cycles that give the same outcome and state form one group, which the
    // earliest stands for, and the group's cycles decide which records may count a loss.
    const bool spaced =
        h.last_slot != 0 && static_cast<int64_t>(slot - h.last_slot) < static_cast<int64_t>(candidate.spacing);
    struct Group {
      unsigned outcome;
      uint64_t low;
      uint64_t high;
      Hypothesis state;   // after the admission in cycle low
      Hypothesis moved;   // the same, brought up to the latest cycle of the group
    };
    std::vector<Group> groups;
    Hypothesis check = h;
    for (uint64_t at = first; at <= candidate.high; ++at) {
      advance(check, 2 * at + 1);
      const bool fits = !spaced && admits(check, slot, at);
      Hypothesis base = check;
      advance(base, 2 * at + 2);
      base.from = at + 1;
      std::vector<std::pair<unsigned, Hypothesis>> outcomes;
      if (fits) {
        Hypothesis reserved = base;
        reserve(reserved, slot, at);
        outcomes.push_back({kReserved, std::move(reserved)});
        // A drop in the admission cycle comes before the update. It is also taken with the admitted
        // candidate as its later reservation, which the interface's list of requests that meet states,
        // both with the correction after the update and before it.
        if (!check.pending.empty() && release_key(check.pending.front()) == 2 * at + 1 &&
            !physics_strobes_.count(check.pending.front())) {
          Hypothesis after_update = check;
          reserve(after_update, slot, at);
          advance(after_update, 2 * at + 2);
          after_update.from = at + 1;
          outcomes.push_back({kReserved, std::move(after_update)});
          Hypothesis before_update = check;
          before_update.pending.push_back(kNeverReleased);
          advance(before_update, 2 * at + 2);
          before_update.pending.pop_back();
          reserve(before_update, slot, at);
          before_update.from = at + 1;
          outcomes.push_back({kReserved, std::move(before_update)});
        }
      }
      // A candidate that may not have been reserved for another reason died of a cause the tracker does
      // not know
      if (candidate.kind == kEither)
        outcomes.push_back({kOther, base});
      else if (!fits)
        outcomes.push_back({spaced ? kSpacing : kEmulator, base});
      for (auto& [outcome, state] : outcomes) {
        bool joined = false;
        for (Group& group : groups) {
          if (group.outcome != outcome || group.high + 1 != at) continue;
          advance(group.moved, state.applied);
          if (group.moved.same_state(state)) {
            group.high = at;
            joined = true;
            break;
          }
        }
        if (!joined) groups.push_back({outcome, at, at, state, state});
      }
    }

    unsigned own = 0;
    for (const Group& group : groups) own |= group.outcome;
    if ((own & (kReserved | kEmulator)) == (kReserved | kEmulator)) last_split_by_cycle_ = true;
    for (Group& group : groups) {
      before |= group.outcome;
      bool possible = true;
      switch (candidate.kind == kUnreserved ? 0u : group.outcome) {
        case 0:
          possible = group.outcome != kReserved;
          break;
        case kReserved:
          if (!candidate.strobe)
            possible = candidate.drop_cause >= 0 && ((causes_(slot - 1, slot) >> candidate.drop_cause) & 1u);
          break;
        case kEmulator:
          possible = !candidate.strobe && ((causes_(group.low, group.high) >> sched::kEmulator) & 1u);
          break;
        case kSpacing:
          possible = !candidate.strobe && ((causes_(group.low, group.high) >> sched::kSpacing) & 1u);
          break;
        default:
          possible = !candidate.strobe;
          break;
      }
      if (!possible) continue;
      *after |= group.outcome;
      next.push_back(std::move(group.state));
    }
  }
  if (next.empty()) report("no alternative left", candidate, hypotheses_);
  merge(next);
  if (next.size() > kMostAlternatives) {
    report("too many alternatives", candidate, next);
    next.clear();
  }
  hypotheses_.swap(next);
  peak_ = std::max(peak_, hypotheses_.size());
  return before;
}

}  // namespace sgt_top
