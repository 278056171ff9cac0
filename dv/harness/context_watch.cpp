#include "context_watch.h"

#include <algorithm>
#include <cstdio>

namespace tb {

ContextWatch::ContextWatch(Bench& bench, uint64_t period) : bench_(bench), period_(period) {
  limit_.fill(uint32_t(kCountBins - 1));
}

void ContextWatch::set_limit(int tenant, uint32_t limit) { limit_[size_t(tenant)] = limit; }

void ContextWatch::clear() {
  peak_.fill(0);
  reads_.fill(0);
  for (auto& bins : histogram_) bins.fill(0);
}

// one round of four reads at a time, so the reads never pile up behind a busy port
void ContextWatch::poll() {
  // a global reset drops queued accesses with their callbacks
  if (bench_.in_reset()) {
    outstanding_ = 0;
    return;
  }
  if (outstanding_ || bench_.now() < next_) return;
  next_ = bench_.now() + period_;
  outstanding_ = kTenants;
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    uint32_t limit = limit_[size_t(tenant)];
    bench_.read(reg::page(tenant) + reg::ctx_held, [this, tenant, limit](uint32_t resp, uint32_t value) {
      --outstanding_;
      size_t t = size_t(tenant);
      std::string who = "CTX_HELD of tenant " + std::to_string(tenant);
      if (resp != kOkay) {
        bench_.fail(who + " answered " + std::to_string(resp));
        return;
      }
      if (value >= kCountBins) {
        bench_.fail(who + " reads " + std::to_string(value) + ", more than the 128 contexts");
        return;
      }
      if (value > limit) {
        bench_.fail(who + " reads " + std::to_string(value) + ", above its limit of " + std::to_string(limit));
      }
      ++reads_[t];
      ++histogram_[t][value];
      peak_[t] = std::max(peak_[t], value);
    });
  }
}

bool ContextWatch::run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  return bench_.run_until(
      [this, &done] {
        poll();
        return done();
      },
      limit, what);
}

uint64_t ContextWatch::reads_at(int tenant, uint32_t value) const {
  return value < kCountBins ? histogram_[size_t(tenant)][value] : 0;
}

void ContextWatch::print(const std::string& title) const {
  std::printf("%s, CTX_HELD read every %llu cycles\n", title.c_str(), (unsigned long long)period_);
  std::printf("  %-6s %6s %6s %6s %9s\n", "tenant", "reads", "limit", "peak", "at peak");
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    size_t t = size_t(tenant);
    std::printf("  %-6d %6llu %6u %6u %9llu\n", tenant, (unsigned long long)reads_[t], limit_[t], peak_[t],
                (unsigned long long)histogram_[t][peak_[t]]);
  }
}

}  // namespace tb
