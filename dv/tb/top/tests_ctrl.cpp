// Register-level tests of the throttle and special registers, commit rules and the statistics bank.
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

const TestRegistrar kCtrlTests({
    {"ctrl_registers", test_ctrl_registers},
    {"ctrl_commit", test_ctrl_commit},
    {"ctrl_bank", test_ctrl_bank},
});

}  // namespace
}  // namespace sgt_top
