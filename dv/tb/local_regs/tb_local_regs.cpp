// Register map bench of the Local build: mapped and unmapped registers and counters, spill settings.
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "coverage_write.h"
#include "Vtb.h"
#include "sgt_regs.h"
#include "verilated.h"

#include "../common/reset_sync.h"
#include "../common/tb_main.h"

namespace {

constexpr int kLocalSources = 8;
constexpr int kAllSources = 16;
constexpr int kConditions = 16;
constexpr int kSourceCounters = 11;
constexpr uint64_t kWatchdog = 200000;

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

struct Failure {};

struct ApbResult {
  uint32_t data = 0;
  bool error = false;
};

struct Bench {
  std::unique_ptr<Vtb> top;
  std::string test;
  std::string stimulus;
  uint64_t cycle = 0;
  bool spill_start = false;
  bool spill_stop = false;

  Bench(VerilatedContext* context, const std::string& name) : top(new Vtb(context)), test(name) {
    sgt_tb::release_reset_syncs(context, 1);
  }

  [[noreturn]] void fail(const std::string& what, const std::string& expected, const std::string& observed) {
    std::printf("FAIL %s: %s | expected %s | observed %s (cycle %" PRIu64 ")\n", test.c_str(), what.c_str(),
                expected.c_str(), observed.c_str(), cycle);
    throw Failure{};
  }

  void pass() { std::printf("PASS %s (%" PRIu64 " cycles)\n", test.c_str(), cycle); }

  void drive_idle() {
    top->link_valid_i = 0;
    top->link_ctrl_i = 0;
    for (int s = 0; s < kLocalSources; ++s) top->link_data_i[s] = 0;
    top->spill_start_i = spill_start;
    top->spill_stop_i = spill_stop;
    top->pprot_i = 0;
  }

  void step() {
    if (++cycle > kWatchdog) fail(stimulus, "test done within " + std::to_string(kWatchdog) + " cycles", "watchdog");
    top->clk_i = 0;
    top->eval();
    top->clk_i = 1;
    top->eval();
  }

  // rst_ni starts high so that its fall is an edge for the asynchronous resets.
  void reset() {
    top->rst_ni = 1;
    top->clk_i = 0;
    top->eval();
    top->rst_ni = 0;
    top->run_start_i = 0;
    top->psel_i = 0;
    top->penable_i = 0;
    top->pwrite_i = 0;
    top->paddr_i = 0;
    top->pwdata_i = 0;
    top->pstrb_i = 0;
    drive_idle();
    for (int k = 0; k < 4; ++k) step();
    top->rst_ni = 1;
    for (int k = 0; k < 4; ++k) step();
  }

  void run(int cycles) {
    for (int k = 0; k < cycles; ++k) step();
  }

  // One APB4 access: setup cycle, then access cycles until PREADY.
  ApbResult apb(bool write, uint32_t addr, uint32_t data = 0, uint32_t strobe = 0xF) {
    top->psel_i = 1;
    top->penable_i = 0;
    top->pwrite_i = write;
    top->paddr_i = static_cast<uint16_t>(addr);
    top->pwdata_i = data;
    top->pstrb_i = strobe;
    step();
    top->penable_i = 1;
    ApbResult result;
    for (int wait = 0;; ++wait) {
      top->clk_i = 0;
      top->eval();
      if (top->pready_o) {
        result.data = top->prdata_o;
        result.error = top->pslverr_o;
        step();
        break;
      }
      if (top->pslverr_o) fail("APB " + hex(addr), "PSLVERR only with PREADY", "PSLVERR without PREADY");
      if (wait > 16) fail("APB " + std::string(write ? "write " : "read ") + hex(addr), "PREADY", "none in 16 cycles");
      step();
    }
    top->psel_i = 0;
    top->penable_i = 0;
    return result;
  }

  uint32_t read(uint32_t addr) {
    ApbResult result = apb(false, addr);
    if (result.error) fail(stimulus + ", read " + hex(addr), "no PSLVERR", "PSLVERR");
    return result.data;
  }

  void write(uint32_t addr, uint32_t data) {
    ApbResult result = apb(true, addr, data);
    if (result.error) fail(stimulus + ", write " + hex(addr) + " = " + hex(data), "no PSLVERR", "PSLVERR");
  }

  void expect_value(const std::string& what, uint32_t addr, uint32_t expected) {
    const uint32_t value = read(addr);
    if (value != expected) fail(stimulus + ", " + what + ": read " + hex(addr), hex(expected), hex(value));
  }

  void expect_error(const std::string& what, bool write, uint32_t addr, uint32_t data, bool error) {
    ApbResult result = apb(write, addr, data);
    if (result.error != error)
      fail(stimulus + ", " + what + ": " + (write ? "write " + hex(addr) + " = " + hex(data) : "read " + hex(addr)),
           error ? "PSLVERR" : "no PSLVERR", error ? "no PSLVERR" : "PSLVERR");
  }

  void expect_unmapped(const std::string& what, uint32_t addr) {
    expect_error(what, false, addr, 0, true);
    expect_error(what, true, addr, 0xFFFFFFFFu, true);
  }
};

// The throttle and special registers of the Central build other than the spill registers.
std::vector<uint32_t> central_only_realtime() {
  std::vector<uint32_t> list = {SGT_CHOKE_ENABLE,      SGT_ERROR_ENABLE,     SGT_AUTOCHOKE_PERIOD, SGT_AUTOCHOKE_MARKS,
                                SGT_LOCK,              SGT_PERIODIC_A_PERIOD, SGT_PERIODIC_A_START, SGT_PERIODIC_A_STOP,
                                SGT_PERIODIC_B_PERIOD, SGT_PERIODIC_B_START, SGT_PERIODIC_B_STOP,  SGT_RANDOM_THRESHOLD,
                                SGT_CALIB_OFFSET,      SGT_CALIB_PERIOD,     SGT_SCALER_PERIOD};
  for (int k = 0; k < 4; ++k) {
    list.push_back(SGT_EMU_DEPTH(k));
    list.push_back(SGT_EMU_READOUT(k));
  }
  return list;
}

// Dead causes of the Local build
bool local_cause(int k) { return k == SGT_CAUSE_INHIBIT || k == SGT_CAUSE_FULL; }

// Every register and counter of the Central map, mapped or unmapped as the Local build section says.
void test_local_map(Bench& bench) {
  bench.reset();
  bench.stimulus = "Local build after reset";
  bench.expect_value("ID", SGT_ID, SGT_ID_VALUE);
  bench.expect_value("BUILD", SGT_BUILD, SGT_BUILD_LOCAL | kLocalSources);
  bench.expect_value("CONTROL", SGT_CONTROL, 0);
  bench.expect_value("COMMAND", SGT_COMMAND, 0);
  bench.expect_value("STATUS", SGT_STATUS, 0);
  bench.expect_value("PRESET_LO", SGT_PRESET_LO, 0);
  bench.expect_value("PRESET_HI", SGT_PRESET_HI, 0);
  bench.expect_value("REF_SOURCE", SGT_REF_SOURCE, 0);
  bench.expect_value("ARRIVAL_WINDOW", SGT_ARRIVAL_WINDOW, 16384);
  bench.expect_value("LINK_TIMEOUT", SGT_LINK_TIMEOUT, 4096);
  bench.expect_value("TX_SOURCE_ID", SGT_TX_SOURCE_ID, 0);
  bench.expect_value("SPILL_MODE", SGT_SPILL_MODE, 0);
  bench.expect_value("SPILL_PERIOD", SGT_SPILL_PERIOD, 0);
  bench.expect_value("SPILL_LENGTH", SGT_SPILL_LENGTH, 0);

  // global decision settings of the scheduler and record builder
  bench.expect_unmapped("LATENCY", SGT_LATENCY);
  bench.expect_unmapped("SPACING", SGT_SPACING);
  bench.expect_unmapped("RECORD_MARKS", SGT_RECORD_MARKS);
  for (uint32_t addr : central_only_realtime()) bench.expect_unmapped("throttle or special register", addr);

  // sources
  for (int s = 0; s < kAllSources; ++s) {
    const std::string source = "source " + std::to_string(s);
    if (s < kLocalSources) {
      bench.expect_value(source + " OFFSET", SGT_OFFSET(s), 0);
      bench.expect_value(source + " SOURCE_CFG", SGT_SOURCE_CFG(s), 0x10);
      bench.expect_value(source + " THRESHOLDS", SGT_THRESHOLDS(s), 0);
      bench.expect_value(source + " LATE_TIMEOUT", SGT_LATE_TIMEOUT(s), 4096);
      bench.expect_error(source + " SOURCE_STATUS", false, SGT_SOURCE_STATUS(s), 0, false);
      bench.expect_error(source + " SOURCE_STATUS is read-only", true, SGT_SOURCE_STATUS(s), 0, true);
      for (int k = 0; k < kSourceCounters; ++k) {
        bench.expect_value(source + " counter", SGT_SRC_COUNTER(s, k), 0);
        bench.expect_value(source + " counter in the bank", SGT_BANK(SGT_SRC_COUNTER(s, k)), 0);
      }
    } else {
      bench.expect_unmapped(source + " OFFSET", SGT_OFFSET(s));
      bench.expect_unmapped(source + " SOURCE_CFG", SGT_SOURCE_CFG(s));
      bench.expect_unmapped(source + " THRESHOLDS", SGT_THRESHOLDS(s));
      bench.expect_unmapped(source + " LATE_TIMEOUT", SGT_LATE_TIMEOUT(s));
      bench.expect_unmapped(source + " SOURCE_STATUS", SGT_SOURCE_STATUS(s));
      for (int k = 0; k < kSourceCounters; ++k) {
        bench.expect_unmapped(source + " counter", SGT_SRC_COUNTER(s, k));
        bench.expect_unmapped(source + " counter in the bank", SGT_BANK(SGT_SRC_COUNTER(s, k)));
      }
    }
  }

  // conditions
  for (int c = 0; c < kConditions; ++c) {
    bench.expect_value("COND_CFG", SGT_COND_CFG(c), 0);
    bench.expect_value("PRESCALE", SGT_PRESCALE(c), 1);
    for (int k = 0; k < 4; ++k) bench.expect_value("CODE", SGT_CODE(c, k), 0);
  }

  // outcome counters
  std::vector<std::pair<std::string, uint32_t>> mapped = {{"references", SGT_REFERENCES},
                                                           {"no match", SGT_NOMATCH},
                                                           {"prescaled", SGT_PRESCALED},
                                                           {"accepted", SGT_ACCEPTED},
                                                           {"skipped references", SGT_REF_SKIPPED}};
  std::vector<std::pair<std::string, uint32_t>> unmapped = {{"strobes", SGT_STROBES}, {"records", SGT_RECORDS}};
  for (int k = 0; k < SGT_NUM_CAUSES; ++k) {
    const std::string name = "dead by cause " + std::to_string(k);
    (local_cause(k) ? mapped : unmapped).push_back({name, SGT_DEAD(k)});
  }
  for (int c = 0; c < kConditions; ++c) {
    const std::string condition = "condition " + std::to_string(c);
    mapped.push_back({condition + " raw", SGT_COND_RAW(c)});
    mapped.push_back({condition + " prescaled", SGT_COND_PRESCALED(c)});
    mapped.push_back({condition + " accepted", SGT_COND_ACCEPTED(c)});
    for (int k = 0; k < SGT_NUM_CAUSES; ++k)
      (local_cause(k) ? mapped : unmapped).push_back({condition + " dead by cause " + std::to_string(k),
                                                     SGT_COND_DEAD(c, k)});
  }
  for (uint32_t t = 0; t < 16; ++t) {
    mapped.push_back({"specials sent", SGT_SPECIAL_SENT(t)});
    mapped.push_back({"specials merged", SGT_SPECIAL_MERGED(t)});
    mapped.push_back({"specials suppressed", SGT_SPECIAL_SUPPRESSED(t)});
    mapped.push_back({"specials dropped", SGT_SPECIAL_DROPPED(t)});
  }
  for (const auto& entry : mapped) {
    bench.expect_value(entry.first, entry.second, 0);
    bench.expect_value(entry.first + " in the bank", SGT_BANK(entry.second), 0);
    bench.expect_error(entry.first + " is read-only", true, entry.second, 1, true);
  }
  for (const auto& entry : unmapped) {
    bench.expect_unmapped(entry.first, entry.second);
    bench.expect_unmapped(entry.first + " in the bank", SGT_BANK(entry.second));
  }

  // the refused writes changed nothing that is mapped
  bench.stimulus = "Local build after the refused writes";
  bench.expect_value("SPILL_MODE", SGT_SPILL_MODE, 0);
  bench.expect_value("SPILL_PERIOD", SGT_SPILL_PERIOD, 0);
  bench.expect_value("SPILL_LENGTH", SGT_SPILL_LENGTH, 0);
  bench.expect_value("source 0 SOURCE_CFG", SGT_SOURCE_CFG(0), 0x10);
  bench.expect_value("STATUS", SGT_STATUS, 0);
  bench.pass();
}

// Spill registers: shadow writes read back, and a COMMIT while stopped starts the internal generator
// at the next run, active for SPILL_LENGTH cycles of every SPILL_PERIOD.
void test_local_spill(Bench& bench) {
  bench.reset();
  bench.stimulus = "Local build spill registers";
  bench.write(SGT_SPILL_MODE, 0xFFFFFFFFu);
  bench.expect_value("SPILL_MODE takes bit 0", SGT_SPILL_MODE, 1);
  bench.write(SGT_SPILL_PERIOD, 0xDEADBEEFu);
  bench.expect_value("SPILL_PERIOD", SGT_SPILL_PERIOD, 0xDEADBEEFu);
  bench.write(SGT_SPILL_LENGTH, 0x12345678u);
  bench.expect_value("SPILL_LENGTH", SGT_SPILL_LENGTH, 0x12345678u);

  constexpr uint32_t kPeriod = 400;
  constexpr uint32_t kLength = 100;
  bench.write(SGT_SPILL_PERIOD, kPeriod);
  bench.write(SGT_SPILL_LENGTH, kLength);

  bench.stimulus = "spill settings written, no COMMIT, run started";
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN);
  bench.write(SGT_COMMAND, SGT_COMMAND_RUN_START);
  for (int k = 0; k < 200; ++k)
    if (bench.read(SGT_STATUS) & SGT_STATUS_SPILL) bench.fail(bench.stimulus, "STATUS[2] low", "spill active");

  bench.stimulus = "COMMIT while stopped, then a run start";
  bench.write(SGT_CONTROL, 0);
  bench.write(SGT_COMMAND, SGT_COMMAND_COMMIT);
  if (bench.read(SGT_STATUS) & SGT_STATUS_COMMIT_PENDING)
    bench.fail(bench.stimulus, "no commit pending while stopped", "STATUS[1] set");
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN);
  bench.write(SGT_COMMAND, SGT_COMMAND_RUN_START);
  // STATUS is sampled once per read; the active share over whole periods is SPILL_LENGTH / SPILL_PERIOD.
  uint64_t start = bench.cycle;
  uint64_t active = 0;
  uint64_t samples = 0;
  bool previous = false;
  int starts = 0;
  while (bench.cycle - start < 10 * kPeriod) {
    const bool spill = bench.read(SGT_STATUS) & SGT_STATUS_SPILL;
    if (spill && !previous) ++starts;
    previous = spill;
    active += spill;
    ++samples;
  }
  const double share = static_cast<double>(active) / static_cast<double>(samples);
  const double expected = static_cast<double>(kLength) / kPeriod;
  if (starts < 9 || starts > 11 || share < expected - 0.03 || share > expected + 0.03)
    bench.fail(bench.stimulus + ", SPILL_PERIOD " + std::to_string(kPeriod) + ", SPILL_LENGTH " +
                   std::to_string(kLength) + ", " + std::to_string(10 * kPeriod) + " cycles",
               "about 10 spill starts and an active share of " + std::to_string(expected),
               std::to_string(starts) + " starts, share " + std::to_string(share));

  bench.stimulus = "spill generator running, RUN cleared";
  bench.write(SGT_CONTROL, 0);
  bench.expect_value("SPILL_MODE", SGT_SPILL_MODE, 1);
  bench.pass();
}

const std::map<std::string, std::function<void(Bench&)>> kTests = {
    {"local_map", test_local_map},
    {"local_spill", test_local_spill},
};

}  // namespace

int sgt_tb::run_test(VerilatedContext* context, const TestArgs& args) {
  const auto* test = find_test(kTests, args.test);
  if (test == nullptr) return 1;
  Bench bench(context, args.test);
  const CoverageWrite coverage_write(context);
  try {
    (*test)(bench);
  } catch (const Failure&) {
    bench.top->final();
    return 1;
  }
  bench.top->final();
  return 0;
}
