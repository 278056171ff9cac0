#include "timed_access.h"

#include <algorithm>
#include <cstdio>

namespace tb {

namespace {

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%X", value);
  return text;
}

}  // namespace

bool run_access(Bench& bench, Access& access, const std::function<void()>& each_cycle, uint64_t until) {
  bool address = false;
  bool data = false;
  bool done = false;
  bench.axil_settle();
  bench.drive_axil_directly([&](AxilPins& pins, bool sampled) {
    uint64_t now = bench.now();
    if (!sampled) {
      bool go = now >= access.not_before;
      pins = AxilPins();
      pins.awvalid = go && access.write && !address;
      pins.wvalid = go && access.write && !data;
      pins.arvalid = go && !access.write && !address;
      pins.awaddr = access.addr;
      pins.araddr = access.addr;
      pins.wdata = access.data;
      pins.bready = true;
      pins.rready = true;
      return;
    }
    if (access.write) {
      address = address || (pins.awvalid && pins.awready);
      data = data || (pins.wvalid && pins.wready);
    } else {
      address = address || (pins.arvalid && pins.arready);
    }
    bool valid = access.write ? pins.bvalid : pins.rvalid;
    if (valid && access.response < 0) {
      access.response = int64_t(now);
      access.resp = access.write ? pins.bresp : pins.rresp;
      access.rdata = pins.rdata;
    }
    if (valid) done = true;
  });
  uint64_t limit = bench.now() + 20000;
  while (!done && bench.now() < limit) {
    if (each_cycle) each_cycle();
    bench.step();
  }
  bench.drive_axil_directly(nullptr);
  while (bench.now() <= until) {
    if (each_cycle) each_cycle();
    bench.step();
  }
  if (!done) bench.fail("timed access to " + hex(access.addr) + " not answered");
  return done;
}

uint32_t read_now(Bench& bench, uint32_t addr) {
  Access access;
  access.addr = addr;
  run_access(bench, access);
  return access.rdata;
}

void steps(Bench& bench, int cycles) {
  for (int cycle = 0; cycle < cycles; ++cycle) bench.step();
}

void check_step(Bench& bench, std::vector<Trial> trials, const std::string& what, bool same_cycle_outcome) {
  std::sort(trials.begin(), trials.end());
  std::string line;
  bool seen_new = false;
  bool seen_old = false;
  bool back = false;
  for (const auto& trial : trials) {
    line += " " + std::to_string(trial.offset) + (trial.outcome ? ":new" : ":old") + (trial.collided ? "*" : "");
    if (trial.outcome) seen_new = true;
    if (!trial.outcome) {
      seen_old = true;
      if (seen_new) back = true;
    }
    if (trial.collided && trial.outcome != same_cycle_outcome) {
      bench.fail(what + ": the trial at offset " + std::to_string(trial.offset) + " met in one cycle and ended " +
                 (trial.outcome ? "new" : "old") + ", the specification says " + (same_cycle_outcome ? "new" : "old"));
    }
  }
  std::printf("%s, event cycle less response cycle:%s\n", what.c_str(), line.c_str());
  if (back) bench.fail(what + ": the outcome goes back to the old one at a later offset");
  if (!seen_new || !seen_old) bench.fail(what + ": the offsets did not span the collision");
}

}  // namespace tb
