#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <string>

#include "bench.h"

namespace tb {

constexpr size_t kCountBins = 129;

// CTX_HELD of every tenant, read over AXI4-Lite at a fixed period while a run goes on
class ContextWatch {
 public:
  ContextWatch(Bench& bench, uint64_t period);

  // a read above the limit fails; the limit in force when a read is queued is the one applied
  void set_limit(int tenant, uint32_t limit);
  void poll();
  void clear();
  bool run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);

  uint32_t peak(int tenant) const { return peak_[size_t(tenant)]; }
  uint64_t reads(int tenant) const { return reads_[size_t(tenant)]; }
  uint64_t reads_at(int tenant, uint32_t value) const;
  void print(const std::string& title) const;

 private:
  Bench& bench_;
  uint64_t period_;
  uint64_t next_ = 0;
  int outstanding_ = 0;
  std::array<uint32_t, kTenants> limit_{};
  std::array<uint32_t, kTenants> peak_{};
  std::array<uint64_t, kTenants> reads_{};
  std::array<std::array<uint64_t, kCountBins>, kTenants> histogram_{};
};

}  // namespace tb
