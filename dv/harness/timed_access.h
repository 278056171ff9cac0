#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "bench.h"

namespace tb {

struct Access {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint64_t not_before = 0;
  int64_t response = -1;
  uint32_t resp = 0;
  uint32_t rdata = 0;
};

// one access at a time, offered from a given cycle, with a hook that runs before every cycle up to
// the response or up to the cycle given, whichever is later
bool run_access(Bench& bench, Access& access, const std::function<void()>& each_cycle = nullptr,
                uint64_t until = 0);
uint32_t read_now(Bench& bench, uint32_t addr);
void steps(Bench& bench, int cycles);

// the outcome of each trial against the event's cycle less the cycle of the response: the old
// outcome while the event comes first, the new one from some offset on, and never back
// A trial in which a checker saw both in one cycle, marked with *, must end as the specification
// says for that cycle.
struct Trial {
  int64_t offset = 0;
  bool outcome = false;
  bool collided = false;
  bool operator<(const Trial& other) const { return offset < other.offset; }
};

void check_step(Bench& bench, std::vector<Trial> trials, const std::string& what, bool same_cycle_outcome);

}  // namespace tb
