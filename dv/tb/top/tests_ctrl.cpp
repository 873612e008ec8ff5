// Register-level tests of the global, throttle and special registers, commit rules and the statistics bank.
#include "top_bench.h"

namespace sgt_top {
namespace {

constexpr uint32_t kBankOffset = 0x2000;

void expect_access(Bench& bench, const std::string& what, bool write, uint32_t addr, uint32_t data, bool error) {
  ApbResult result = bench.apb(write, addr, data);
  if (result.error != error)
    bench.fail(what + ": " + (write ? "write " + hex(addr) + " = " + hex(data) : "read " + hex(addr)),
               error ? "PSLVERR" : "no PSLVERR", error ? "no PSLVERR" : "PSLVERR");
}

void expect_value(Bench& bench, const std::string& what, uint32_t addr, uint32_t expected) {
  const uint32_t value = bench.read(addr);
  if (value != expected) bench.fail(what + ": read " + hex(addr), hex(expected), hex(value));
}

void accepted(Bench& bench, const std::string& what, uint32_t addr, uint32_t data, uint32_t readback) {
  expect_access(bench, what, true, addr, data, false);
  expect_value(bench, what + ", read back", addr, readback);
}

void refused(Bench& bench, const std::string& what, uint32_t addr, uint32_t data) {
  const uint32_t before = bench.read(addr);
  expect_access(bench, what, true, addr, data, true);
  expect_value(bench, what + ", refused write leaves the register", addr, before);
}

void expect_status(Bench& bench, const std::string& what, uint32_t mask, uint32_t expected) {
  const uint32_t status = bench.read(SGT_STATUS);
  if ((status & mask) != expected)
    bench.fail(bench.stimulus + ", " + what, "STATUS & " + hex(mask) + " = " + hex(expected), "STATUS " + hex(status));
}

// Reset values, fields and ranges of the throttle and special registers.
void test_ctrl_registers(Bench& bench) {
  bench.reset();
  bench.stimulus = "throttle and special registers after reset, run stopped";
  struct Register {
    const char* name;
    uint32_t addr;
    uint32_t reset;
    uint32_t field;
  };
  std::vector<Register> registers = {
      {"CHOKE_ENABLE", SGT_CHOKE_ENABLE, 0, 0xFFFF},
      {"ERROR_ENABLE", SGT_ERROR_ENABLE, 0, 0xFFFF},
      {"AUTOCHOKE_PERIOD", SGT_AUTOCHOKE_PERIOD, 0, 0xFFFFFF},
      {"AUTOCHOKE_MARKS", SGT_AUTOCHOKE_MARKS, 0, 0xFFFF},
      {"LOCK", SGT_LOCK, 0, 0x1},
      {"PERIODIC_A_PERIOD", SGT_PERIODIC_A_PERIOD, 0, 0xFFFFFF},
      {"PERIODIC_A_START", SGT_PERIODIC_A_START, 0, 0xFFFFFFFF},
      {"PERIODIC_A_STOP", SGT_PERIODIC_A_STOP, 0, 0xFFFFFFFF},
      {"PERIODIC_B_PERIOD", SGT_PERIODIC_B_PERIOD, 0, 0xFFFFFF},
      {"PERIODIC_B_START", SGT_PERIODIC_B_START, 0, 0xFFFFFFFF},
      {"PERIODIC_B_STOP", SGT_PERIODIC_B_STOP, 0, 0xFFFFFFFF},
      {"RANDOM_THRESHOLD", SGT_RANDOM_THRESHOLD, 0, 0xFFFFFFFF},
      {"CALIB_PERIOD", SGT_CALIB_PERIOD, 0, 0xFFFFFF},
      {"SPILL_MODE", SGT_SPILL_MODE, 0, 0x1},
      {"SPILL_PERIOD", SGT_SPILL_PERIOD, 0, 0xFFFFFFFF},
      {"SPILL_LENGTH", SGT_SPILL_LENGTH, 0, 0xFFFFFFFF},
      {"SCALER_PERIOD", SGT_SCALER_PERIOD, 0, 0xFFFFFF},
  };
  for (int k = 0; k < 4; ++k) {
    registers.push_back({"EMU_DEPTH", SGT_EMU_DEPTH(k), 0, 0x7F});
    registers.push_back({"EMU_READOUT", SGT_EMU_READOUT(k), 1, 0xFFFF});
  }
  registers.push_back({"CALIB_OFFSET", SGT_CALIB_OFFSET, 0, 0xFFFF});
  for (const Register& r : registers) expect_value(bench, std::string(r.name) + " reset value", r.addr, r.reset);
  for (int s = 0; s < kSources; ++s) {
    expect_value(bench, "SOURCE_CFG reset value", SGT_SOURCE_CFG(s), 0x10);
    expect_value(bench, "LATE_TIMEOUT reset value", SGT_LATE_TIMEOUT(s), 4096);
  }
  for (int c = 0; c < kConditions; ++c) {
    expect_value(bench, "COND_CFG reset value", SGT_COND_CFG(c), 0);
    expect_value(bench, "PRESCALE reset value", SGT_PRESCALE(c), 1);
  }

  // every field bit of the registers without a range, upper bits ignored
  for (const Register& r : registers) {
    if (r.addr >= SGT_EMU_DEPTH(0) && r.addr <= SGT_EMU_READOUT(3)) continue;
    if (r.addr == SGT_CALIB_OFFSET) continue;
    accepted(bench, std::string(r.name) + " all ones", r.addr, 0xFFFFFFFFu, r.field);
    accepted(bench, std::string(r.name) + " 0x5A5A5A5A", r.addr, 0x5A5A5A5Au, 0x5A5A5A5Au & r.field);
  }

  // ranges
  for (int k = 0; k < 4; ++k) {
    const std::string emulator = " of emulator " + std::to_string(k);
    accepted(bench, "EMU_DEPTH 64" + emulator, SGT_EMU_DEPTH(k), 64, 64);
    refused(bench, "EMU_DEPTH 65" + emulator, SGT_EMU_DEPTH(k), 65);
    refused(bench, "EMU_DEPTH 0x80" + emulator, SGT_EMU_DEPTH(k), 0x80);
    accepted(bench, "EMU_DEPTH 0" + emulator, SGT_EMU_DEPTH(k), 0, 0);
    accepted(bench, "EMU_DEPTH 1" + emulator, SGT_EMU_DEPTH(k), 1, 1);
    refused(bench, "EMU_READOUT 0" + emulator, SGT_EMU_READOUT(k), 0);
    accepted(bench, "EMU_READOUT 65535" + emulator, SGT_EMU_READOUT(k), 65535, 65535);
    refused(bench, "EMU_READOUT 65536" + emulator, SGT_EMU_READOUT(k), 65536);
    accepted(bench, "EMU_READOUT 1" + emulator, SGT_EMU_READOUT(k), 1, 1);
  }
  accepted(bench, "CALIB_OFFSET 65535", SGT_CALIB_OFFSET, 65535, 65535);
  refused(bench, "CALIB_OFFSET 65536", SGT_CALIB_OFFSET, 65536);
  accepted(bench, "CALIB_OFFSET 0", SGT_CALIB_OFFSET, 0, 0);

  // holes of the block, partial strobes and alignment
  for (uint32_t addr : {0x414u, 0x418u, 0x41Cu, 0x440u, 0x47Cu, 0x48Cu, 0x49Cu, 0x4BCu, 0x4FCu}) {
    expect_access(bench, "unmapped throttle address", false, addr, 0, true);
    expect_access(bench, "unmapped throttle address", true, addr, 1, true);
  }
  expect_access(bench, "unaligned CHOKE_ENABLE", true, SGT_CHOKE_ENABLE + 2, 1, true);
  expect_value(bench, "CHOKE_ENABLE after an unaligned write", SGT_CHOKE_ENABLE, 0x5A5A);
  {
    const uint32_t before = bench.read(SGT_LOCK);
    ApbResult result = bench.apb(true, SGT_LOCK, before ^ 1u, 0x1);
    if (!result.error) bench.fail("LOCK written with strobes 0x1", "PSLVERR", "no PSLVERR");
    expect_value(bench, "LOCK after a partial-strobe write", SGT_LOCK, before);
  }

  // commands, status and the counter map
  for (uint32_t bit : {SGT_COMMAND_LOCK_RELEASE, SGT_COMMAND_CALIBRATE, SGT_COMMAND_SCALER})
    expect_access(bench, "COMMAND " + hex(bit), true, SGT_COMMAND, bit, false);
  expect_value(bench, "COMMAND", SGT_COMMAND, 0);
  expect_status(bench, "no run start since reset", SGT_STATUS_SPILL | SGT_STATUS_BANK_READY |
                SGT_STATUS_BANK_OVERWRITE | SGT_STATUS_COMMIT_PENDING, 0);
  for (uint32_t t = 0; t < 16; ++t) {
    for (uint32_t addr : {SGT_SPECIAL_SENT(t), SGT_SPECIAL_MERGED(t), SGT_SPECIAL_SUPPRESSED(t),
                          SGT_SPECIAL_DROPPED(t)}) {
      expect_value(bench, "special counter", addr, 0);
      expect_value(bench, "special counter in the bank", addr + kBankOffset, 0);
      expect_access(bench, "special counter is read-only", true, addr, 1, true);
    }
  }
  expect_access(bench, "below the bank", false, 0x2000, 0, true);
  expect_access(bench, "below the bank", false, 0x2FFC, 0, true);
  expect_access(bench, "bank outcome counter", false, SGT_REFERENCES + kBankOffset, 0, false);
  expect_access(bench, "bank past the outcome counters", false, SGT_RECORDS + 4 + kBankOffset, 0, true);
  expect_access(bench, "bank condition counter 14", false, SGT_COND_RAW(0) + 56 + kBankOffset, 0, true);
  expect_access(bench, "bank counter is read-only", true, SGT_STROBES + kBankOffset, 0, true);
  bench.pass();
}

// COMMIT while stopped applies at once; while running it stays pending without a spill start, shadow
// writes are still taken, and a run stop applies it.
void test_ctrl_commit(Bench& bench) {
  bench.reset();
  bench.stimulus = "COMMIT while stopped";
  bench.write(SGT_CHOKE_ENABLE, 0x00FF);
  bench.write(SGT_COMMAND, SGT_COMMAND_COMMIT);
  expect_status(bench, "after the COMMIT", SGT_STATUS_COMMIT_PENDING, 0);

  bench.stimulus = "COMMIT while running, no spill start";
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN);
  bench.write(SGT_EMU_DEPTH(2), 12);
  bench.write(SGT_LATENCY, 500);
  bench.write(SGT_COMMAND, SGT_COMMAND_COMMIT);
  for (int k = 0; k < 5; ++k) {
    expect_status(bench, std::to_string(k * 2000) + " cycles after the COMMIT", SGT_STATUS_COMMIT_PENDING,
                  SGT_STATUS_COMMIT_PENDING);
    bench.run(2000);
  }
  accepted(bench, "shadow write while a commit is pending", SGT_EMU_DEPTH(2), 13, 13);
  accepted(bench, "shadow write while a commit is pending", SGT_SPACING, 40, 40);
  bench.write(SGT_COMMAND, SGT_COMMAND_COMMIT);
  expect_status(bench, "second COMMIT merged", SGT_STATUS_COMMIT_PENDING, SGT_STATUS_COMMIT_PENDING);
  bench.write(SGT_CONTROL, 0);
  expect_status(bench, "RUN cleared with the commit pending", SGT_STATUS_COMMIT_PENDING, 0);
  expect_value(bench, "LATENCY shadow", SGT_LATENCY, 500);
  expect_value(bench, "EMU_DEPTH shadow", SGT_EMU_DEPTH(2), 13);

  bench.stimulus = "COMMIT and RUN_START in one write while running";
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN);
  bench.write(SGT_COMMAND, SGT_COMMAND_COMMIT | SGT_COMMAND_RUN_START);
  expect_status(bench, "after the write", SGT_STATUS_COMMIT_PENDING | SGT_STATUS_RUN,
                SGT_STATUS_COMMIT_PENDING | SGT_STATUS_RUN);
  bench.write(SGT_CONTROL, 0);
  expect_status(bench, "RUN cleared", SGT_STATUS_COMMIT_PENDING | SGT_STATUS_RUN, 0);
  bench.pass();
}

// A run start latches the live counters into the bank and sets the ready flag; a second latch of an
// unread bank sets the overwritten flag, and a bank read clears it.
void test_ctrl_bank(Bench& bench) {
  TrafficOptions options;
  options.cycles = 40000;
  options.tweak = [](Settings& set) {
    set.spacing = 23;
    for (int c = 0; c < kConditions; ++c) {
      set.cond[c].enable = true;
      if (c >= 8) set.cond[c].prescale = 1 + static_cast<uint32_t>(c % 5);
    }
  };
  Settings set = traffic_start(bench, options);
  bench.stimulus = "traffic at 10 MHz, conditions 8 to 15 prescaled";
  expect_status(bench, "after the run start of the traffic", SGT_STATUS_BANK_READY, SGT_STATUS_BANK_READY);
  bench.run(options.cycles);
  bench.drain();
  traffic_check(bench, false);

  // live values with the run quiet
  const uint32_t references = bench.read(SGT_REFERENCES);
  if (references == 0) bench.fail(bench.stimulus, "references counted", "0");
  std::vector<uint32_t> addresses = {SGT_REFERENCES, SGT_NOMATCH, SGT_PRESCALED, SGT_ACCEPTED, SGT_REF_SKIPPED,
                                     SGT_STROBES, SGT_RECORDS};
  for (int k = 0; k < sched::kNumCauses; ++k) addresses.push_back(SGT_DEAD(k));
  for (int c = 0; c < kConditions; ++c)
    for (uint32_t k = 0; k < 3 + sched::kNumCauses; ++k) addresses.push_back(SGT_COND_RAW(c) + 4 * k);
  const size_t outcome_addresses = addresses.size();
  for (int s = 0; s < kSources; ++s)
    for (uint32_t k = 0; k <= SGT_SRC_DISCARD; ++k) addresses.push_back(SGT_SRC_COUNTER(s, k));
  std::vector<uint32_t> live;
  for (uint32_t addr : addresses) live.push_back(bench.read(addr));

  bench.stimulus += ", RUN_START command after the drain";
  bench.write(SGT_COMMAND, SGT_COMMAND_RUN_START);
  expect_status(bench, "bank latched at run start", SGT_STATUS_BANK_READY | SGT_STATUS_BANK_OVERWRITE,
                SGT_STATUS_BANK_READY | SGT_STATUS_BANK_OVERWRITE);
  for (size_t i = 0; i < addresses.size(); ++i) {
    expect_value(bench, "bank copy of the live counter", addresses[i] + kBankOffset, live[i]);
    // Frames cut by the run start may count as link errors in the new run.
    if (i < outcome_addresses) expect_value(bench, "live counter after the run start", addresses[i], 0);
  }
  expect_status(bench, "after the bank was read", SGT_STATUS_BANK_READY | SGT_STATUS_BANK_OVERWRITE,
                SGT_STATUS_BANK_READY);
  for (int c = 0; c < kConditions; ++c) {
    uint64_t sum = bench.read(SGT_COND_PRESCALED(c) + kBankOffset) + bench.read(SGT_COND_ACCEPTED(c) + kBankOffset);
    for (int k = 0; k < sched::kNumCauses; ++k) sum += bench.read(SGT_COND_DEAD(c, k) + kBankOffset);
    const uint32_t raw = bench.read(SGT_COND_RAW(c) + kBankOffset);
    if (sum != raw)
      bench.fail(bench.stimulus + ", condition " + std::to_string(c) + " in the bank",
                 "raw = prescaled + accepted + dead", "raw " + std::to_string(raw) + ", sum " + std::to_string(sum));
  }

  bench.stimulus = "run start after the bank was read";
  bench.write(SGT_COMMAND, SGT_COMMAND_RUN_START);
  expect_status(bench, "read bank replaced", SGT_STATUS_BANK_READY | SGT_STATUS_BANK_OVERWRITE,
                SGT_STATUS_BANK_READY);
  bench.write(SGT_COMMAND, SGT_COMMAND_RUN_START);
  expect_status(bench, "unread bank replaced", SGT_STATUS_BANK_READY | SGT_STATUS_BANK_OVERWRITE,
                SGT_STATUS_BANK_READY | SGT_STATUS_BANK_OVERWRITE);
  expect_value(bench, "bank references after an empty run", SGT_REFERENCES + kBankOffset, 0);
  expect_status(bench, "after the bank was read", SGT_STATUS_BANK_OVERWRITE, 0);
  (void)set;
  bench.pass();
}

// Reset values, refusals and fields of the global registers, and NOW_HI as captured by NOW_LO reads
// around a carry into now[39:32].
void test_global_registers(Bench& bench) {
  bench.reset();
  bench.stimulus = "global registers after reset, run stopped";
  const uint32_t build = kSources;  // Central build
  struct Static {
    const char* name;
    uint32_t addr;
    uint32_t reset;
    uint32_t field;
  };
  const std::vector<Static> statics = {
      {"PRESET_LO", SGT_PRESET_LO, 0, 0xFFFFFFFFu},
      {"PRESET_HI", SGT_PRESET_HI, 0, 0xFFu},
      {"REF_SOURCE", SGT_REF_SOURCE, 0, 0xFu},
      {"ARRIVAL_WINDOW", SGT_ARRIVAL_WINDOW, 16384, 0xFFFFFFu},
      {"LINK_TIMEOUT", SGT_LINK_TIMEOUT, 4096, 0xFFFFFFu},
      {"TX_SOURCE_ID", SGT_TX_SOURCE_ID, 0, 0xFFu},
  };

  // The interface gives the cycle in which a write takes effect but not the cycle of the access whose now
  // a read returns. A NOW_LO read is therefore judged against the now of its setup cycle through that of
  // its PREADY cycle, and the captured byte is now[39:32] of the one time in that span it matches.
  uint32_t captured = 0;
  uint64_t carry_reads = 0;
  auto read_now_low = [&](const std::string& when) {
    const uint64_t first = bench.now;
    const uint32_t low = bench.read(SGT_NOW_LO);
    const uint64_t last = (bench.now - 1) & kCoarseMask;
    const uint64_t span = (last - first) & kCoarseMask;
    const uint64_t into = static_cast<uint32_t>(low - static_cast<uint32_t>(first));
    if (into > span)
      bench.fail(bench.stimulus + ", NOW_LO " + when,
                 "now[31:0] of a cycle of the access, " + hex(first & 0xFFFFFFFFu) + " to " + hex(last & 0xFFFFFFFFu),
                 hex(low));
    const uint64_t value = (first + into) & kCoarseMask;
    captured = static_cast<uint32_t>(value >> 32) & 0xFFu;
    if ((first >> 32) != (last >> 32)) ++carry_reads;
  };
  auto expect_now_high = [&](const std::string& when) {
    expect_value(bench, bench.stimulus + ", NOW_HI " + when, SGT_NOW_HI, captured);
  };
  auto expect_control = [&](const std::string& what, uint32_t bits) {
    expect_value(bench, what, SGT_CONTROL, bits);
    expect_status(bench, what, SGT_STATUS_RUN, bits & SGT_CONTROL_RUN);
  };

  // RESET VALUES
  expect_value(bench, "ID", SGT_ID, SGT_ID_VALUE);
  expect_value(bench, "BUILD", SGT_BUILD, build);
  expect_value(bench, "CONTROL", SGT_CONTROL, 0);
  expect_value(bench, "COMMAND", SGT_COMMAND, 0);
  expect_value(bench, "STATUS", SGT_STATUS, 0);
  expect_value(bench, "NOW_HI before any NOW_LO read", SGT_NOW_HI, 0);
  for (const Static& r : statics) expect_value(bench, std::string(r.name) + " reset value", r.addr, r.reset);

  // CONTROL
  for (uint32_t bits = 0; bits < 4; ++bits) {
    accepted(bench, "CONTROL " + hex(bits), SGT_CONTROL, bits, bits);
    expect_control("CONTROL " + hex(bits), bits);
    accepted(bench, "CONTROL " + hex(bits) + " with every bit above the fields", SGT_CONTROL, bits | 0xFFFFFFFCu,
             bits);
    expect_control("CONTROL " + hex(bits) + " with every bit above the fields", bits);
  }
  for (uint32_t bits = 0; bits < 4; ++bits) {
    bench.write(SGT_CONTROL, bits);
    const uint32_t flipped = bits ^ (SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
    for (uint32_t strobe : {0x0u, 0x1u, 0x3u, 0x7u, 0xEu}) {
      const std::string what = "CONTROL " + hex(bits) + " written with " + hex(flipped) + " and strobes " + hex(strobe);
      if (!bench.apb(true, SGT_CONTROL, flipped, strobe).error) bench.fail(what, "PSLVERR", "no PSLVERR");
      expect_control(what + ", refused", bits);
    }
    for (uint32_t addr : {SGT_CONTROL + 1, SGT_CONTROL + 2, SGT_CONTROL + 3}) {
      const std::string what = "CONTROL " + hex(bits) + ", unaligned write of " + hex(flipped) + " to " + hex(addr);
      expect_access(bench, what, true, addr, flipped, true);
      expect_control(what + ", refused", bits);
    }
  }
  bench.write(SGT_CONTROL, 0);

  // STATIC SETTINGS
  for (const Static& r : statics) {
    const std::string name = r.name;
    if (r.addr == SGT_REF_SOURCE) {
      accepted(bench, "REF_SOURCE 15", r.addr, 15, 15);
      for (uint32_t word : {16u, 0x13u, 0x100u, 0x80000003u, 0xFFFFFFFFu})
        refused(bench, "REF_SOURCE " + hex(word) + ", range of the whole word", r.addr, word);
      accepted(bench, "REF_SOURCE 6", r.addr, 6, 6);
      continue;
    }
    for (uint32_t word : {0xFFFFFFFFu, 0x5A5A5A5Au, 0xA5A5A5A5u})
      accepted(bench, name + " " + hex(word) + " while stopped", r.addr, word, word & r.field);
  }
  auto static_value = [](const Static& r, uint32_t k) {
    return r.addr == SGT_REF_SOURCE ? (6 + k) % 16 : (0x3C691E87u * (k + 1)) & r.field;
  };
  for (const Static& r : statics) bench.write(r.addr, static_value(r, 0));
  for (uint32_t bits : {SGT_CONTROL_RUN, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN}) {
    bench.write(SGT_CONTROL, bits);
    for (const Static& r : statics) {
      const std::string what = std::string(r.name) + " with CONTROL " + hex(bits);
      refused(bench, what, r.addr, static_value(r, 1));
      refused(bench, what, r.addr, 0);
      expect_value(bench, what + ", value kept", r.addr, static_value(r, 0));
    }
  }
  bench.write(SGT_CONTROL, SGT_CONTROL_TRIGGER_EN);
  for (const Static& r : statics)
    accepted(bench, std::string(r.name) + " with only TRIGGER_ENABLE set", r.addr, static_value(r, 2),
             static_value(r, 2));
  bench.write(SGT_CONTROL, 0);

  // NOW_HI AS CAPTURED
  bench.reset();
  const uint64_t below = 300 + bench.rng() % 301;  // cycles from the preset to the carry into now[39:32]
  const uint32_t high = 1 + static_cast<uint32_t>(bench.rng() % 0xFE);
  const uint64_t preset = (uint64_t{high} << 32) | ((uint64_t{1} << 32) - below);
  bool by_pin = (bench.rng() & 1) != 0;
  auto start_run = [&]() {
    if (by_pin)
      bench.run_start(preset);
    else
      bench.run_start_command(preset);
    by_pin = !by_pin;
  };
  auto to_carry = [&]() { return (uint64_t{1} << 32) - (bench.now & 0xFFFFFFFFu); };
  bench.stimulus = "PRESET " + hex(preset) + ", " + std::to_string(below) + " cycles below a carry into now[39:32]";
  bench.write(SGT_PRESET_LO, static_cast<uint32_t>(preset));
  bench.write(SGT_PRESET_HI, 0xC3C3C300u | high);
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
  refused(bench, "PRESET_LO while running", SGT_PRESET_LO, static_cast<uint32_t>(preset) + 0x1000);
  refused(bench, "PRESET_HI while running", SGT_PRESET_HI, high ^ 0x40u);
  bench.stimulus += ", first run start " + std::string(by_pin ? "on run_start_i" : "by the RUN_START command");
  start_run();
  expect_now_high("after the run start, no NOW_LO read since reset");
  expect_access(bench, bench.stimulus + ", write of NOW_LO", true, SGT_NOW_LO, 0, true);
  expect_access(bench, bench.stimulus + ", write of NOW_HI", true, SGT_NOW_HI, high, true);
  expect_now_high("after refused writes of NOW_LO and NOW_HI");
  read_now_low("first read after the run start");
  if (captured != high)
    bench.fail(bench.stimulus + ", first NOW_LO read", "now[39:32] " + hex(high) + " in the bench", hex(captured));
  expect_now_high("after the first NOW_LO read");
  bench.run(to_carry() + 16);
  bench.stimulus += ", now[39:32] at " + hex(high + 1);
  expect_now_high("read again after the carry");
  expect_value(bench, bench.stimulus + ", ID", SGT_ID, SGT_ID_VALUE);
  expect_value(bench, bench.stimulus + ", BUILD", SGT_BUILD, build);
  expect_value(bench, bench.stimulus + ", COMMAND", SGT_COMMAND, 0);
  expect_now_high("after reads of other registers");
  expect_access(bench, bench.stimulus + ", write of NOW_LO", true, SGT_NOW_LO, 0xFFFFFFFFu, true);
  expect_now_high("after a refused write of NOW_LO");
  read_now_low("read after the carry");
  if (captured != high + 1)
    bench.fail(bench.stimulus + ", NOW_LO read after the carry", "now[39:32] " + hex(high + 1) + " in the bench",
               hex(captured));
  expect_now_high("after the NOW_LO read that follows the carry");

  // READ-ONLY REGISTERS AND COMMAND
  for (uint32_t bits : {SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN, 0u}) {
    bench.write(SGT_CONTROL, bits);
    const std::string state = bits != 0 ? "run active" : "run stopped";
    const uint32_t status = bench.read(SGT_STATUS);
    if ((status & SGT_STATUS_RUN) != (bits & SGT_CONTROL_RUN))
      bench.fail(bench.stimulus + ", " + state, "STATUS[0] " + hex(bits & SGT_CONTROL_RUN), "STATUS " + hex(status));
    struct Fixed {
      const char* name;
      uint32_t addr;
      uint32_t value;
    };
    for (const Fixed& r : {Fixed{"ID", SGT_ID, SGT_ID_VALUE}, Fixed{"BUILD", SGT_BUILD, build},
                           Fixed{"STATUS", SGT_STATUS, status}}) {
      for (uint32_t word : {0u, ~r.value, 0xFFFFFFFFu}) {
        const std::string what = state + ", write of " + hex(word) + " to " + r.name;
        expect_access(bench, what, true, r.addr, word, true);
        expect_value(bench, what + ", refused", r.addr, r.value);
      }
    }
    for (uint32_t word : {0u, ~captured, 0xFFFFFFFFu}) {
      const std::string what = state + ", write of " + hex(word);
      expect_access(bench, what + " to NOW_LO", true, SGT_NOW_LO, word, true);
      expect_now_high(what + " to NOW_LO");
      read_now_low(what + " to NOW_LO, now unchanged");
      expect_access(bench, what + " to NOW_HI", true, SGT_NOW_HI, word, true);
      expect_now_high(what + " to NOW_HI");
    }
    expect_value(bench, state + ", COMMAND", SGT_COMMAND, 0);
    for (uint32_t word : {0u, 0xFFFFFFE0u}) {
      const std::string what = state + ", COMMAND " + hex(word);
      expect_access(bench, what, true, SGT_COMMAND, word, false);
      read_now_low(what + ", no run start");
      expect_value(bench, what, SGT_COMMAND, 0);
    }
    for (uint32_t strobe : {0x1u, 0xEu, 0x0u}) {
      const std::string what = state + ", RUN_START written with strobes " + hex(strobe);
      if (!bench.apb(true, SGT_COMMAND, SGT_COMMAND_RUN_START, strobe).error) bench.fail(what, "PSLVERR", "no PSLVERR");
      read_now_low(what + ", no run start");
    }
    for (uint32_t addr : {SGT_COMMAND + 1, SGT_COMMAND + 2}) {
      const std::string what = state + ", RUN_START written to " + hex(addr);
      expect_access(bench, what, true, addr, SGT_COMMAND_RUN_START, true);
      read_now_low(what + ", no run start");
    }
    expect_value(bench, state + ", COMMAND after the refused writes", SGT_COMMAND, 0);
    expect_control(state + ", CONTROL after the writes", bits);
  }

  // CARRY IN EVERY CYCLE OF THE ACCESSES
  std::vector<uint64_t> phases = {0, 1, 2, 3, 4, 5, 6, 7};
  std::shuffle(phases.begin(), phases.end(), bench.rng);
  for (uint64_t phase : phases) {
    bench.stimulus = "PRESET " + hex(preset) + ", run start " +
                     (by_pin ? "on run_start_i" : "by the RUN_START command") +
                     ", NOW_LO and NOW_HI read in turn from " + std::to_string(24 + phase) + " cycles before the carry";
    start_run();
    expect_now_high("after the run start, captured before it");
    bench.run(to_carry() - 24 - phase);
    for (int k = 0; k < 6; ++k) {
      read_now_low("read " + std::to_string(k));
      expect_now_high("after NOW_LO read " + std::to_string(k));
    }
    if (captured != high + 1)
      bench.fail(bench.stimulus, "now[39:32] " + hex(high + 1) + " in the bench at the last read", hex(captured));
  }
  bench.figure("NOW_LO reads whose access held the carry into now[39:32]", static_cast<double>(carry_reads), "> 0");
  if (carry_reads == 0)
    bench.fail(bench.stimulus, "NOW_LO reads whose access holds the carry", "none");
  bench.pass();
}

// A spill start seen inside the block while a commit is pending, from two cycles before the run start to the
// cycle after it. Seen before the run-start cycle, it opens the boundary and the run start switches the decision
// set at once. Seen in the run-start cycle or the first cycle of the run, it is lost with the spill state and the
// commit stays pending until the next spill start. In every case a shadow write of a decision setting some cycles
// into the new run is taken.
void test_spill_start_at_run_start(Bench& bench) {
  constexpr uint64_t kRunCycles = 6000;
  constexpr uint64_t kWriteAfter = 300;
  constexpr uint64_t kStatusWatch = 20000;
  constexpr uint64_t kApplyWatch = 3000;
  TrafficOptions options;
  const Settings set = traffic_start(bench, options);
  const std::string base = bench.stimulus;
  // Spill start seen in cycle x + 3 for an input edge in cycle x, run start inside the block in cycle c + 1
  // for run_start_i in cycle c, so a lead of 2 puts both in one cycle.
  for (uint64_t lead : {4u, 3u, 1u, 2u}) {
    bench.run(kRunCycles);
    bench.write(SGT_COMMAND, SGT_COMMAND_COMMIT);
    expect_status(bench, "COMMIT while running", SGT_STATUS_COMMIT_PENDING, SGT_STATUS_COMMIT_PENDING);
    bench.run(50);
    const int64_t seen = 2 - static_cast<int64_t>(lead);
    bench.stimulus = base + ", COMMIT while running, spill start seen " +
                     (seen == 0 ? std::string("in the cycle of the run start inside the block")
                                : std::to_string(seen < 0 ? -seen : seen) + " cycle(s) " +
                                      (seen < 0 ? "before" : "after") + " the run start inside the block") +
                     ", same preset after " + std::to_string(kRunCycles) + " cycles of run";
    bench.spill_pulse(true);
    bench.run(lead);
    bench.run_start(set.preset);
    bench.start_sources();
    bench.run(kWriteAfter);
    const uint32_t thresholds = bench.read(SGT_THRESHOLDS(set.ref_source));
    const ApbResult result = bench.apb(true, SGT_THRESHOLDS(set.ref_source), thresholds);
    if (result.error) {
      const uint32_t status = bench.read_quiet(SGT_STATUS);
      uint64_t waited = kWriteAfter;
      while (waited < kStatusWatch && (bench.read_quiet(SGT_STATUS) & SGT_STATUS_COMMIT_PENDING)) {
        bench.run(100);
        waited += 100;
      }
      bench.fail(bench.stimulus + ", THRESHOLDS of source " + std::to_string(set.ref_source) + " written " +
                     std::to_string(kWriteAfter) + " cycles after now equals the preset",
                 "no PSLVERR: a run start while the boundary is open switches the decision set at once, and a "
                 "commit still waiting for B stays pending with shadow writes taken",
                 "PSLVERR with STATUS " + hex(status) + ", STATUS[1] still set " +
                     (waited >= kStatusWatch ? "after " + std::to_string(kStatusWatch) + " cycles"
                                             : "until " + std::to_string(waited) + " cycles") +
                     " after the run start");
    }
    const bool pending = seen >= 0;
    expect_status(bench, "300 cycles into the new run", SGT_STATUS_COMMIT_PENDING | SGT_STATUS_SPILL,
                  pending ? SGT_STATUS_COMMIT_PENDING : 0);
    if (!pending) continue;
    bench.stimulus += ", then a spill start";
    bench.spill_pulse(true);
    uint64_t waited = 0;
    while (waited < kApplyWatch && (bench.read_quiet(SGT_STATUS) & SGT_STATUS_COMMIT_PENDING)) {
      bench.run(50);
      waited += 50;
    }
    expect_status(bench, "the commit applied within " + std::to_string(kApplyWatch) + " cycles",
                  SGT_STATUS_COMMIT_PENDING, 0);
    bench.spill_pulse(false);
    bench.run(20);
  }
  bench.pass();
}

// Unmapped addresses inside the bank range (0x3000 to 0x3FFF) give PSLVERR and are no counter reads, so they
// leave STATUS[4] and the read state of the bank alone.
void test_bank_unmapped_read(Bench& bench) {
  const std::vector<uint32_t> unmapped = {0x3400, 0x384C, 0x3A00, 0x3C38};
  bench.reset();
  bench.stimulus = "reset, two RUN_START commands with no counter read, then reads of unmapped bank addresses";
  bench.write(SGT_COMMAND, SGT_COMMAND_RUN_START);
  bench.write(SGT_COMMAND, SGT_COMMAND_RUN_START);
  expect_status(bench, "unread bank replaced", SGT_STATUS_BANK_READY | SGT_STATUS_BANK_OVERWRITE,
                SGT_STATUS_BANK_READY | SGT_STATUS_BANK_OVERWRITE);
  for (uint32_t addr : unmapped) {
    expect_access(bench, bench.stimulus, false, addr, 0, true);
    expect_status(bench, "after the read of unmapped " + hex(addr), SGT_STATUS_BANK_OVERWRITE,
                  SGT_STATUS_BANK_OVERWRITE);
  }

  bench.stimulus = "reset, one RUN_START command, a read of unmapped bank address 0x3400, a second RUN_START";
  bench.reset();
  bench.write(SGT_COMMAND, SGT_COMMAND_RUN_START);
  expect_access(bench, bench.stimulus, false, 0x3400, 0, true);
  bench.write(SGT_COMMAND, SGT_COMMAND_RUN_START);
  expect_status(bench, "bank replaced with no counter read", SGT_STATUS_BANK_OVERWRITE, SGT_STATUS_BANK_OVERWRITE);
  bench.pass();
}

const TestRegistrar kCtrlTests({
    {"ctrl_registers", test_ctrl_registers},
    {"global_registers", test_global_registers},
    {"ctrl_commit", test_ctrl_commit},
    {"ctrl_bank", test_ctrl_bank},
    {"spill_start_at_run_start", test_spill_start_at_run_start},
    {"bank_unmapped_read", test_bank_unmapped_read},
});

}  // namespace
}  // namespace sgt_top
