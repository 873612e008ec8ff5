#pragma once
// Cycle reference of the special trigger generator, written from the Special triggers rules of the
// specification and the latencies of the unit note.
#include <array>
#include <cstdint>
#include <string>

namespace special_ref {

enum Type : unsigned {
  kPeriodicA = 0x2,
  kPeriodicB = 0x3,
  kRandom = 0x4,
  kCalibration = 0x5,
  kSpillStart = 0x6,
  kSpillStop = 0x7,
  kScaler = 0x8,
  kChokeOn = 0x9,
  kChokeOff = 0xA,
  kErrorOn = 0xB,
  kErrorOff = 0xC,
};

inline std::string type_name(unsigned type) {
  static const char* names[16] = {"0",          "physics",     "periodic A", "periodic B",
                                  "random",     "calibration", "spill start", "spill stop",
                                  "scaler",     "choke on",    "choke off",   "error on",
                                  "error off",  "13",          "14",          "15"};
  return names[type & 15];
}

constexpr uint32_t kSeed = 0x00000001u;
constexpr uint32_t kTaps = 0x80200003u;
constexpr uint64_t kCoarseMask = (uint64_t{1} << 40) - 1;

// One step of the Galois generator x^32 + x^22 + x^2 + x + 1, and one cycle of 32 steps.
inline uint32_t galois_step(uint32_t state) { return (state >> 1) ^ ((state & 1u) ? kTaps : 0u); }
inline uint32_t random_cycle(uint32_t state) {
  for (int i = 0; i < 32; ++i) state = galois_step(state);
  return state;
}

struct Settings {
  std::array<uint32_t, 2> period{};  // 24 bits
  std::array<uint32_t, 2> start{};
  std::array<uint32_t, 2> stop{};
  uint32_t threshold = 0;
  uint32_t calib_offset = 0;
  uint32_t calib_period = 0;
  uint32_t scaler_period = 0;
  bool spill_mode = false;
  uint32_t spill_period = 0;
  uint32_t spill_length = 0;
};

struct Inputs {
  bool spill_start = false;  // asynchronous levels as driven in the cycle
  bool spill_stop = false;
  bool calibrate = false;
  bool scaler = false;
  bool choke = false;
  bool error = false;
};

struct Outputs {
  bool req = false;
  unsigned type = 0;
  bool calib_req = false;
  bool calib_pulse = false;
  bool spill_start = false;
  bool spill_stop = false;
  bool spill_active = false;
  uint16_t merged = 0;
  uint16_t suppressed = 0;
};

class Model {
 public:
  // The settings are read every cycle, as the unit reads its active settings.
  explicit Model(const Settings& settings) : s_(settings) {}

  // Run start (or reset held through the edge) in cycle c: state is cleared from c + 1.
  void restart(bool reset) {
    pending_ = 0;
    flight_ = false;
    pulse_at_ = -1;
    announced_choke_ = announced_error_ = false;
    active_ = false;
    spill_start_out_ = spill_stop_out_ = false;
    merged_out_ = suppressed_out_ = 0;
    spill_origin_ = -1;
    cycles_since_ = 0;
    random_state_ = kSeed;
    random_fire_ = false;
    tick_fire_calib_ = tick_fire_scaler_ = false;
    periodic_fire_ = {false, false};
    if (reset) {
      choke_q_ = error_q_ = false;
      sync_start_ = {false, false, false};
      sync_stop_ = {false, false, false};
    }
    started_ = true;
  }

  // Outputs in the current cycle, from the state and the choke and error levels the release checks
  // see in it, which hold pending periodic, random and calibration requests.
  Outputs outputs(const Inputs& in) const {
    Outputs out;
    bool blocked = in.choke || in.error;
    struct Item {
      bool pending;
      unsigned type;
    };
    const Item order[] = {
        {choke_q_ != announced_choke_, choke_q_ ? unsigned(kChokeOn) : unsigned(kChokeOff)},
        {error_q_ != announced_error_, error_q_ ? unsigned(kErrorOn) : unsigned(kErrorOff)},
        {has(kSpillStart), kSpillStart},
        {has(kSpillStop), kSpillStop},
        {has(kScaler), kScaler},
        {has(kCalibration) && !blocked, kCalibration},
        {has(kPeriodicA) && !blocked, kPeriodicA},
        {has(kPeriodicB) && !blocked, kPeriodicB},
        {has(kRandom) && !blocked, kRandom},
    };
    for (const Item& item : order) {
      if (!item.pending) continue;
      if (item.type == kCalibration) {
        out.calib_req = true;
      } else {
        out.req = true;
        out.type = item.type;
      }
      break;
    }
    out.calib_pulse = pulse_at_ == int64_t(cycle_);
    out.spill_start = spill_start_out_;
    out.spill_stop = spill_stop_out_;
    out.spill_active = active_;
    out.merged = merged_out_;
    out.suppressed = suppressed_out_;
    return out;
  }

  // Advances one cycle. now is the coarse time of the current cycle; place, claim, slot and busy
  // are the scheduler's answers in it; run_start clears everything for the next cycle.
  void step(const Inputs& in, uint64_t now, bool place, bool claim, uint64_t slot, bool busy,
            bool run_start) {
    Outputs out = outputs(in);

    // Arrivals of this cycle: firings and ticks of the cycle before, and commands of this one
    uint16_t fired = 0;
    if (periodic_fire_[0]) fired |= bit(kPeriodicA);
    if (periodic_fire_[1]) fired |= bit(kPeriodicB);
    if (random_fire_) fired |= bit(kRandom);
    if (tick_fire_calib_) fired |= bit(kCalibration);
    if (tick_fire_scaler_) fired |= bit(kScaler);
    uint16_t commanded = 0;
    if (in.calibrate) commanded |= bit(kCalibration);
    if (in.scaler) commanded |= bit(kScaler);
    uint16_t arrivals = fired | commanded;
    if (spill_start_out_) arrivals |= bit(kSpillStart);
    if (spill_stop_out_) arrivals |= bit(kSpillStop);

    // Suppression by choke or error in the cycle of the firing, tick or command; a request made of
    // a tick and a command is suppressed only when both are
    bool fire_blocked = choke_q_ || error_q_;
    bool command_blocked = in.choke || in.error;
    uint16_t placed = 0;
    if (place && out.req) placed |= bit(out.type);
    if (claim) placed |= bit(kCalibration);
    const uint16_t suppressible = bit(kPeriodicA) | bit(kPeriodicB) | bit(kRandom) | bit(kCalibration);
    uint16_t allowed = (fire_blocked ? 0 : fired) | (command_blocked ? 0 : commanded);
    uint16_t suppressed = arrivals & suppressible & ~allowed;
    uint16_t busy_types = pending_ & ~placed & ~bit(kCalibration);
    if (has(kCalibration) || flight_) busy_types |= bit(kCalibration);
    uint16_t merged = arrivals & ~suppressed & busy_types;
    uint16_t next_pending = (pending_ & ~placed) | (arrivals & ~suppressed & ~merged);

    bool choke_placed = (placed & (bit(kChokeOn) | bit(kChokeOff))) != 0;
    bool error_placed = (placed & (bit(kErrorOn) | bit(kErrorOff))) != 0;
    if (choke_q_ != announced_choke_ && !choke_placed && in.choke != choke_q_)
      merged |= bit(choke_q_ ? kChokeOn : kChokeOff);
    if (error_q_ != announced_error_ && !error_placed && in.error != error_q_)
      merged |= bit(error_q_ ? kErrorOn : kErrorOff);
    bool next_announced_choke = choke_placed ? choke_q_ : announced_choke_;
    bool next_announced_error = error_placed ? error_q_ : announced_error_;

    // Calibration flight and pre-pulse
    bool next_flight = claim ? true : (flight_ && busy);
    int64_t next_pulse_at = pulse_at_;
    if (claim) {
      uint64_t pulse_time = (slot - s_.calib_offset) & kCoarseMask;
      next_pulse_at = int64_t(cycle_) + int64_t((pulse_time - now) & kCoarseMask);
    }

    // Spill: inputs seen two cycles late, edges, internal generator
    bool synced_start = sync_start_[1], synced_stop = sync_stop_[1];
    bool edge_start = synced_start && !sync_start_[2];
    bool edge_stop = synced_stop && !sync_stop_[2];
    bool internal_start = false, internal_stop = false;
    bool generator_on = s_.spill_mode && s_.spill_period != 0;
    if (generator_on && spill_origin_ >= 0) {
      uint64_t position = (cycle_ - uint64_t(spill_origin_)) % s_.spill_period;
      internal_start = s_.spill_length != 0 && position == 0;
      internal_stop = s_.spill_length < s_.spill_period && position == s_.spill_length;
    }
    bool start_event = s_.spill_mode ? internal_start : edge_start;
    bool stop_event = s_.spill_mode ? internal_stop : edge_stop;
    bool take_start = !active_ && start_event;
    bool take_stop = active_ && stop_event;

    // Periodic compare: elapsed is 0 in the cycle after the spill start pulse
    std::array<bool, 2> periodic_hit{false, false};
    if (active_ && spill_pulse_cycle_ >= 0 && cycle_ > uint64_t(spill_pulse_cycle_)) {
      uint64_t elapsed = cycle_ - uint64_t(spill_pulse_cycle_) - 1;
      for (int k = 0; k < 2; ++k) {
        if (s_.period[k] == 0 || elapsed < s_.start[k]) continue;
        periodic_hit[k] = (elapsed - s_.start[k]) % s_.period[k] == 0 && elapsed < s_.stop[k];
      }
    }

    // Random and period ticks, counted in cycles of the run
    bool random_hit = random_state_ <= s_.threshold && s_.threshold != 0;
    bool calib_tick = s_.calib_period != 0 && cycles_since_ != 0 && cycles_since_ % s_.calib_period == 0;
    bool scaler_tick =
        s_.scaler_period != 0 && cycles_since_ != 0 && cycles_since_ % s_.scaler_period == 0;

    // Commit the cycle
    cycle_++;
    sync_start_ = {in.spill_start, sync_start_[0], sync_start_[1]};
    sync_stop_ = {in.spill_stop, sync_stop_[0], sync_stop_[1]};
    choke_q_ = in.choke;
    error_q_ = in.error;
    if (run_start) {
      restart(false);
      spill_origin_ = int64_t(cycle_);
      spill_pulse_cycle_ = -1;
      return;
    }
    pending_ = next_pending;
    announced_choke_ = next_announced_choke;
    announced_error_ = next_announced_error;
    merged_out_ = merged;
    suppressed_out_ = suppressed;
    flight_ = next_flight;
    pulse_at_ = out.calib_pulse ? -1 : next_pulse_at;
    if (take_start) spill_pulse_cycle_ = int64_t(cycle_);
    active_ = take_start || (active_ && !take_stop);
    spill_start_out_ = take_start;
    spill_stop_out_ = take_stop;
    periodic_fire_ = periodic_hit;
    random_fire_ = random_hit;
    random_state_ = random_cycle(random_state_);
    tick_fire_calib_ = calib_tick;
    tick_fire_scaler_ = scaler_tick;
    cycles_since_++;
  }

  // Reset held through the edge of the current cycle.
  void reset() {
    cycle_++;
    restart(true);
    spill_origin_ = int64_t(cycle_);
    spill_pulse_cycle_ = -1;
  }

  uint64_t cycle() const { return cycle_; }
  uint16_t pending() const { return pending_; }
  bool flight() const { return flight_; }

 private:
  static uint16_t bit(unsigned type) { return uint16_t(1u << type); }
  bool has(unsigned type) const { return (pending_ >> type) & 1u; }

  const Settings& s_;
  uint64_t cycle_ = 0;
  bool started_ = false;
  uint16_t pending_ = 0;
  bool flight_ = false;
  int64_t pulse_at_ = -1;
  bool choke_q_ = false, error_q_ = false;
  bool announced_choke_ = false, announced_error_ = false;
  std::array<bool, 3> sync_start_{}, sync_stop_{};
  bool active_ = false;
  bool spill_start_out_ = false, spill_stop_out_ = false;
  int64_t spill_origin_ = -1;
  int64_t spill_pulse_cycle_ = -1;
  uint16_t merged_out_ = 0, suppressed_out_ = 0;
  std::array<bool, 2> periodic_fire_{false, false};
  bool random_fire_ = false;
  uint32_t random_state_ = kSeed;
  bool tick_fire_calib_ = false, tick_fire_scaler_ = false;
  uint64_t cycles_since_ = 0;
};

}  // namespace special_ref
