#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "bench.h"
#include "options.h"

namespace tb {

namespace {

constexpr uint32_t kAllTenants = 0xF;
constexpr uint32_t kQuotaAll = 128;
constexpr uint64_t kResetBound = 2048;
constexpr uint64_t kReadSlack = 16;
constexpr uint64_t kPlaceTimeout = 40000;
constexpr uint64_t kResetHang = 20000;
constexpr uint64_t kPollPeriod = 64;
constexpr int kErrorLimit = 200;
constexpr int kRetries = 3;

enum Place { anytime, front_end, store, engines, reorder, output_fifo, presented, kPlaces };

const char* const kPlaceNames[kPlaces] = {"any cycle",      "front end",   "store", "engines",
                                          "reorder buffer", "output FIFO", "output port, TREADY low"};

struct Setting {
  int weight = 1;
  int quota = 32;
  int clip = 64;
  int threshold = 8;
  uint32_t cap = 0xFFFFF;
};

enum class Flow { free, bursty, stalled };

struct TenantState {
  Setting setting;
  Flow flow = Flow::free;
  uint64_t flow_until = 0;
  bool low = false;
  bool pinned = false;
  bool resetting = false;
  size_t first_job = 0;
  size_t first_open = 0;
  Job* first_after_reset = nullptr;
};

struct PlaceCount {
  int tried = 0;
  int reached = 0;
  uint64_t longest = 0;
};

class ResetRun {
 public:
  explicit ResetRun(Bench& bench) : bench_(bench), opt_(bench.options()), gen_(bench.gen()) {}
  int run();

 private:
  void tick();
  bool advance(uint64_t limit, const std::function<bool()>& done);
  void steps(uint64_t cycles) { advance(cycles, [] { return false; }); }
  bool failed() const { return bench_.errors() > kErrorLimit; }

  JobSpec random_spec();
  JobSpec engine_spec();
  Setting random_setting();
  void apply(int tenant);
  Job& add(int tenant, const JobSpec& spec);
  void feed(int tenant);
  size_t open_jobs(int tenant);
  bool input_started(int tenant) const;
  void pin(int tenant, bool low);
  void hold(bool on);
  void unpin_all();
  int pick_victim();

  bool prepare(int victim, Place place);
  void reset(int victim, Place place, bool reached, bool global_inside);
  void recover(int victim);
  void global_reset();

  Bench& bench_;
  const Options& opt_;
  Generator& gen_;
  std::array<TenantState, kTenants> tenants_;
  std::array<PlaceCount, kPlaces> places_{};
  bool feeding_ = true;
  bool holding_ = false;
  double drop_ = 0.0;
  uint64_t drop_until_ = 0;
  int victim_ = -1;
  uint64_t victim_stall_ = 0;
  int lender_ = -1;
  int global_resets_ = 0;
  int resets_done_ = 0;
  std::vector<Job*> after_reset_;
};

// output flow and new jobs, once a cycle
void ResetRun::tick() {
  uint64_t now = bench_.now();
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    TenantState& state = tenants_[size_t(tenant)];
    if (!state.pinned) {
      if (now >= state.flow_until) {
        uint32_t pick = gen_.below(10);
        state.flow = pick < 5 ? Flow::free : pick < 8 ? Flow::bursty : Flow::stalled;
        state.flow_until = now + 300 + gen_.below(state.flow == Flow::stalled ? 2500 : 5000);
        state.low = state.flow == Flow::stalled;
      }
      if (state.flow == Flow::bursty && gen_.below(24) == 0) state.low = !state.low;
      if (state.flow == Flow::free) state.low = false;
    }
    bench_.set_stall(tenant, state.low);
    if (feeding_ && !state.resetting && !bench_.in_reset()) feed(tenant);
  }

  // drop TREADY here rather than by --backpressure, because that also delays BREADY, and the
  // harness then sees a TENANT_EN write some cycles after the block has taken it
  if (now >= drop_until_) {
    const double drops[] = {0.0, 0.1, 0.3, 0.6};
    drop_ = drops[gen_.below(4)];
    drop_until_ = now + 2000 + gen_.below(4000);
  }
  if (!holding_) bench_.hold_output(drop_ > 0.0 && gen_.uniform() < drop_);
}

bool ResetRun::advance(uint64_t limit, const std::function<bool()>& done) {
  for (uint64_t cycle = 0;; ++cycle) {
    tick();
    if (done()) return true;
    if (cycle >= limit || failed()) return false;
    bench_.step();
    if (victim_ >= 0 && bench_.output_waiting(victim_)) ++victim_stall_;
  }
}

JobSpec ResetRun::random_spec() {
  JobSpec spec = base_spec(opt_);
  Descriptor& desc = spec.desc;
  int largest = std::clamp(opt_.layers, 1, kMaxLayers);
  desc.layers = 1 + gen_.below(uint32_t(largest));
  uint32_t group = uint32_t(spt::min_group(int(desc.layers)));
  desc.group = group + gen_.below(group + 1);
  desc.elems = 1 + gen_.below(uint32_t(std::max(opt_.elems, 1)));
  desc.qam = 0;
  for (uint32_t layer = 0; layer < desc.layers; ++layer) desc.qam |= gen_.below(4) << (2 * layer);
  double snr_db = double(gen_.below(26));
  desc.nvar = noise_code(snr_db);
  spec.channel.snr_db = snr_db;
  desc.list = 1 + gen_.below(16);
  desc.sparse = gen_.below(17);
  desc.budget = 2 * desc.layers + gen_.below(std::max<uint32_t>(opt_.budget, 1));
  return spec;
}

// few elements whose searches run for thousands of cycles, so the tenant sits in the engines
JobSpec ResetRun::engine_spec() {
  JobSpec spec = random_spec();
  Descriptor& desc = spec.desc;
  desc.layers = 4 + gen_.below(5);
  desc.group = uint32_t(spt::min_group(int(desc.layers)));
  desc.elems = 4 + gen_.below(8);
  desc.qam = 0;
  for (uint32_t layer = 0; layer < desc.layers; ++layer) desc.qam |= (2 + gen_.below(2)) << (2 * layer);
  desc.nvar = noise_code(0.0);
  spec.channel.snr_db = 0.0;
  desc.list = 16;
  desc.sparse = 16;
  desc.budget = 3000 + gen_.below(5000);
  return spec;
}

Setting ResetRun::random_setting() {
  Setting setting;
  setting.weight = 1 + int(gen_.below(8));
  setting.quota = 4 + int(gen_.below(45));
  setting.clip = 1 + int(gen_.below(127));
  setting.threshold = int(gen_.below(128));
  setting.cap = gen_.below(4) == 0 ? 6 + gen_.below(200) : 0xFFFFF;
  return setting;
}

void ResetRun::apply(int tenant) {
  const Setting& setting = tenants_[size_t(tenant)].setting;
  bench_.configure(tenant, setting.weight, setting.quota, setting.clip, setting.threshold, setting.cap);
}

Job& ResetRun::add(int tenant, const JobSpec& spec) {
  Job& job = bench_.add_job(tenant, spec);
  const Descriptor& desc = spec.desc;
  char text[160];
  std::snprintf(text, sizeof text, "tenant %d job %d: N %u, G %u, n %u, QAM 0x%X, nvar %u, L %u, K %u, budget %u",
                tenant, job.index, desc.elems, desc.group, desc.layers, desc.qam, desc.nvar, desc.list, desc.sparse,
                desc.budget);
  bench_.note(text);
  return job;
}

size_t ResetRun::open_jobs(int tenant) {
  const auto& jobs = bench_.jobs(tenant);
  TenantState& state = tenants_[size_t(tenant)];
  state.first_open = std::max(state.first_open, state.first_job);
  while (state.first_open < jobs.size() && (jobs[state.first_open]->done || jobs[state.first_open]->refused ||
                                            jobs[state.first_open]->abandoned)) {
    ++state.first_open;
  }
  size_t open = 0;
  for (size_t index = state.first_open; index < jobs.size(); ++index) {
    const Job& job = *jobs[index];
    open += !job.done && !job.refused && !job.abandoned;
  }
  return open;
}

void ResetRun::feed(int tenant) {
  if (open_jobs(tenant) < 2) add(tenant, random_spec());
}

// a job of the tenant whose input has begun and whose elements are not all out
bool ResetRun::input_started(int tenant) const {
  const auto& jobs = bench_.jobs(tenant);
  for (size_t index = tenants_[size_t(tenant)].first_job; index < jobs.size(); ++index) {
    const Job& job = *jobs[index];
    if (job.submitted && !job.done && job.first_beat_cycle && job.received < job.spec.desc.elems) return true;
  }
  return false;
}

void ResetRun::pin(int tenant, bool low) {
  TenantState& state = tenants_[size_t(tenant)];
  state.pinned = true;
  state.low = low;
}

void ResetRun::hold(bool on) {
  holding_ = on;
  bench_.hold_output(on);
}

void ResetRun::unpin_all() {
  for (auto& state : tenants_) {
    state.pinned = false;
    state.flow_until = 0;
  }
}

// a tenant whose first job after its last reset has completed
int ResetRun::pick_victim() {
  std::vector<int> ready;
  auto eligible = [&] {
    ready.clear();
    for (int tenant = 0; tenant < kTenants; ++tenant) {
      const Job* job = tenants_[size_t(tenant)].first_after_reset;
      if (!job || job->done || job->abandoned) ready.push_back(tenant);
    }
    return !ready.empty();
  };
  if (!advance(kPlaceTimeout, eligible)) {
    bench_.fail("watchdog: no tenant finished its first job after its reset within " +
                std::to_string(kPlaceTimeout) + " cycles");
    return -1;
  }
  return ready[gen_.below(uint32_t(ready.size()))];
}

// drive the victim's elements to the place, true when it got there
bool ResetRun::prepare(int victim, Place place) {
  auto waiting_other = [this, victim] {
    for (int tenant = 0; tenant < kTenants; ++tenant) {
      if (tenant != victim && bench_.output_waiting(tenant)) return true;
    }
    return false;
  };

  switch (place) {
    case anytime:
      steps(gen_.below(3000));
      return true;

    case front_end: {
      pin(victim, false);
      auto fresh = [this, victim] {
        const auto& jobs = bench_.jobs(victim);
        for (size_t index = tenants_[size_t(victim)].first_job; index < jobs.size(); ++index) {
          const Job& job = *jobs[index];
          if (job.first_beat_cycle && job.received == 0 && bench_.now() - job.first_beat_cycle < 4) return true;
        }
        return false;
      };
      if (!advance(kPlaceTimeout, fresh)) return false;
      steps(gen_.below(600));
      return input_started(victim);
    }

    // the victim gets no context, with its own quota at 0 and another at 128 to empty the pool
    case store: {
      pin(victim, false);
      lender_ = (victim + 1 + int(gen_.below(kTenants - 1))) % kTenants;
      bench_.write(reg::ctx_quota(victim), 0);
      bench_.write(reg::ctx_quota(lender_), kQuotaAll);
      steps(1500 + gen_.below(3000));
      advance(kPlaceTimeout, [this, victim] { return input_started(victim); });
      return input_started(victim);
    }

    case engines: {
      pin(victim, false);
      if (tenants_[size_t(victim)].setting.cap != 0xFFFFF) {
        tenants_[size_t(victim)].setting.cap = 0xFFFFF;
        bench_.write(reg::budget_cap(victim), 0xFFFFF);
      }
      Job& job = add(victim, engine_spec());
      Job* heavy = &job;
      auto held = std::make_shared<uint32_t>(0);
      auto outstanding = std::make_shared<bool>(false);
      uint64_t next_read = 0;
      bool found = advance(kPlaceTimeout, [&] {
        if (heavy->first_beat_cycle && *held > 0 && heavy->received == 0) return true;
        if (!*outstanding && bench_.now() >= next_read && heavy->first_beat_cycle) {
          *outstanding = true;
          next_read = bench_.now() + kPollPeriod;
          bench_.read(reg::page(victim) + reg::ctx_held, [held, outstanding](uint32_t, uint32_t value) {
            *held = value;
            *outstanding = false;
          });
        }
        return false;
      });
      if (!found) return false;
      steps(gen_.below(64));
      return heavy->received < heavy->spec.desc.elems;
    }

    case reorder:
      pin(victim, true);
      steps(1500 + gen_.below(4000));
      advance(kPlaceTimeout, [this, victim] { return input_started(victim); });
      return input_started(victim) && !bench_.output_waiting(victim);

    // another tenant's element held on the port, the victim's free to follow it into the FIFO
    case output_fifo: {
      pin(victim, false);
      advance(kPlaceTimeout, [this, victim] { return input_started(victim); });
      for (int attempt = 0; attempt < 64; ++attempt) {
        hold(true);
        auto waiting_any = [this] {
          for (int tenant = 0; tenant < kTenants; ++tenant) {
            if (bench_.output_waiting(tenant)) return true;
          }
          return false;
        };
        if (!advance(kPlaceTimeout / 8, waiting_any)) break;
        if (waiting_other()) {
          steps(1 + gen_.below(32));
          return input_started(victim);
        }
        hold(false);
        steps(1 + gen_.below(16));
      }
      hold(false);
      return false;
    }

    case presented: {
      for (int tenant = 0; tenant < kTenants; ++tenant) pin(tenant, tenant != victim);
      steps(64);
      advance(kPlaceTimeout, [this, victim] { return input_started(victim); });
      bool partway = gen_.below(2) == 0;
      uint64_t deadline = bench_.now() + kPlaceTimeout;
      while (bench_.now() < deadline && !failed()) {
        hold(true);
        if (!advance(deadline - bench_.now(), [&] { return bench_.output_waiting(victim) || waiting_other(); })) break;
        if (bench_.output_waiting(victim)) {
          // one beat goes first, so a longer element is caught part way through
          if (partway) {
            partway = false;
            bench_.hold_output(false);
            bench_.step();
            bench_.hold_output(true);
            if (!advance(16, [&] { return bench_.output_waiting(victim); })) continue;
          }
          steps(gen_.below(8));
          return true;
        }
        hold(false);
        steps(1);
      }
      hold(false);
      return false;
    }

    default:
      return false;
  }
}

void ResetRun::reset(int victim, Place place, bool reached, bool global_inside) {
  TenantState& state = tenants_[size_t(victim)];
  uint32_t page = reg::page(victim);
  uint64_t issued = bench_.now();
  bool presented_now = bench_.output_waiting(victim);
  state.resetting = true;
  victim_ = victim;
  victim_stall_ = 0;
  ++resets_done_;
  bool probe = gen_.below(4) == 0;
  bench_.reset_tenant(victim, probe);

  // a submit right behind the reset write finds the tenant in reset or, once the reset is over,
  // disabled, so it is refused either way. it is left out when the harness probes the tenant after
  // the reset, because the probe makes a refused submit of its own
  bool refuse = !probe && gen_.below(2) == 0;
  if (refuse) {
    bench_.write(page + reg::submit, 1, [this, victim](uint32_t resp) {
      if (resp != kSlverr) bench_.fail("submit to tenant " + std::to_string(victim) + " during its reset taken");
    });
  }

  // the marker read returns after the reset write has been answered
  auto marker = std::make_shared<uint64_t>(0);
  auto busy_at_marker = std::make_shared<bool>(false);
  bench_.read(reg::tenant_rst, [this, marker, busy_at_marker, victim](uint32_t, uint32_t value) {
    *marker = bench_.now();
    *busy_at_marker = (value >> victim) & 1u;
  });
  if (!advance(5000, [&] { return *marker != 0; })) {
    bench_.fail("watchdog: the TENANT_RST write of tenant " + std::to_string(victim) + " not answered");
    return;
  }
  uint64_t out_at_marker = bench_.stats(victim).elements;

  if (global_inside) {
    std::printf("global reset at cycle %llu, inside the reset of tenant %d\n", (unsigned long long)bench_.now(),
                victim);
    global_reset();
    return;
  }

  // the held element must finish once TREADY comes back
  if (place == output_fifo || place == presented) {
    steps(gen_.below(300));
    hold(false);
  }
  unpin_all();

  struct Poll {
    bool over = false;
    uint64_t last_busy = 0;
    bool sampled = false;
    uint32_t done_count = 0;
    uint32_t last_done = 0;
  };
  auto poll = std::make_shared<Poll>();
  auto next = std::make_shared<std::function<void()>>();
  *next = [this, poll, next, page, victim] {
    auto count = std::make_shared<uint32_t>(0);
    auto last = std::make_shared<uint32_t>(0);
    bench_.read(page + reg::done_count, [count](uint32_t, uint32_t value) { *count = value; });
    bench_.read(page + reg::last_done, [last](uint32_t, uint32_t value) { *last = value; });
    bench_.read(reg::tenant_rst, [this, poll, next, count, last, victim](uint32_t, uint32_t value) {
      if ((value >> victim) & 1u) {
        poll->last_busy = bench_.now();
        if (!poll->sampled) {
          poll->sampled = true;
          poll->done_count = *count;
          poll->last_done = *last;
        } else if (*count != poll->done_count || *last != poll->last_done) {
          bench_.fail("tenant " + std::to_string(victim) + " reported a completion during its reset: DONE_COUNT " +
                      std::to_string(poll->done_count) + " to " + std::to_string(*count) + ", LAST_DONE " +
                      std::to_string(poll->last_done) + " to " + std::to_string(*last));
          poll->done_count = *count;
          poll->last_done = *last;
        }
        (*next)();
        return;
      }
      // one more read, so the harness's own checks at the end of the reset are queued ahead
      bench_.read(reg::tenant_rst, [poll](uint32_t, uint32_t) { poll->over = true; });
    });
  };
  (*next)();
  if (!advance(kResetHang + victim_stall_, [&] { return poll->over || failed(); })) {
    bench_.fail("watchdog: reset of tenant " + std::to_string(victim) + " still in progress after " +
                std::to_string(bench_.now() - issued) + " cycles");
    *next = [] {};
    return;
  }
  *next = [] {};

  // the reset lasted at least from the answer to the write until the last read that saw it
  uint64_t lasted = poll->last_busy > *marker + kReadSlack ? poll->last_busy - kReadSlack - *marker : 0;
  if (lasted > kResetBound + victim_stall_) {
    bench_.fail("reset of tenant " + std::to_string(victim) + " lasted at least " + std::to_string(lasted) +
                " cycles, with " + std::to_string(victim_stall_) + " cycles of its element stalled by TREADY");
  }
  uint64_t within = bench_.now() - issued;
  PlaceCount& count = places_[size_t(place)];
  count.longest = std::max(count.longest, within);

  uint64_t finished = bench_.stats(victim).elements - out_at_marker;
  if (finished > 1) {
    bench_.fail("tenant " + std::to_string(victim) + " sent " + std::to_string(finished) +
                " elements after its reset was answered; only one already started may finish");
  }
  if (place == presented && reached && presented_now && finished != 1) {
    bench_.fail("the element of tenant " + std::to_string(victim) +
                " presented with TREADY low when its reset began did not finish");
  }
  bench_.expect_read(page + reg::ctx_held, 0, "CTX_HELD of tenant " + std::to_string(victim) + " after its reset");
  if (refuse && *busy_at_marker) {
    bench_.expect_read(page + reg::refused, 0,
                       "REFUSED of tenant " + std::to_string(victim) + " after a submit refused during its reset");
  } else if (refuse) {
    bench_.write(page + reg::refused, 0);
  }

  std::printf("reset %d: tenant %d, %s%s, cycle %llu, lasted %llu to %llu cycles, %llu element%s finished%s%s\n",
              resets_done_, victim, kPlaceNames[place], reached ? "" : " (not reached)",
              (unsigned long long)issued, (unsigned long long)lasted, (unsigned long long)within,
              (unsigned long long)finished, finished == 1 ? "" : "s", refuse ? ", submit in the reset" : "",
              probe ? ", access after the reset" : "");
  victim_ = -1;
  recover(victim);
}

// reconfigure or restore the victim, maybe replay an old tag, then enable it with a new job
void ResetRun::recover(int victim) {
  TenantState& state = tenants_[size_t(victim)];
  if (lender_ >= 0) {
    bench_.write(reg::ctx_quota(lender_), uint32_t(tenants_[size_t(lender_)].setting.quota));
    lender_ = -1;
  }
  bool reconfigure = gen_.below(2) == 0;
  if (reconfigure) state.setting = random_setting();
  apply(victim);
  if (gen_.below(3) == 0) {
    int stale = int((bench_.next_tag(victim) + 255) & 0xFF);
    bench_.send_raw(bench_.reduced() ? Stream::frontend : Stream::antenna, victim, stale, 4);
    if (!bench_.reduced()) bench_.send_raw(Stream::channel, victim, stale, 2);
  }
  bench_.set_enables(kAllTenants);
  state.first_job = bench_.jobs(victim).size();
  state.first_after_reset = &add(victim, random_spec());
  after_reset_.push_back(state.first_after_reset);
  state.resetting = false;
  if (reconfigure) {
    std::printf("  tenant %d reconfigured: weight %d, quota %d, clip %d, threshold %d, cap %u\n", victim,
                state.setting.weight, state.setting.quota, state.setting.clip, state.setting.threshold,
                state.setting.cap);
  }
}

// rst_n in mid-traffic, an access and a beat in the first cycle after it, then a fresh start
void ResetRun::global_reset() {
  ++global_resets_;
  bench_.hold_reset(3 + int(gen_.below(6)));
  bench_.probe_first_cycle();
  bench_.expect_read(reg::id, 0x5350544D, "ID in the first cycle after the global reset");
  bench_.send_raw(bench_.reduced() ? Stream::frontend : Stream::antenna, 0, 0, 1);
  hold(false);
  victim_ = -1;
  lender_ = -1;
  unpin_all();
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    TenantState& state = tenants_[size_t(tenant)];
    state.resetting = false;
    state.first_job = bench_.jobs(tenant).size();
    state.first_after_reset = nullptr;
  }
  feeding_ = false;
  bench_.run_until([this] { return !bench_.in_reset(); }, 100, "release of the global reset");
  feeding_ = true;

  bench_.expect_read(reg::tenant_en, 0, "TENANT_EN after the global reset");
  bench_.expect_read(reg::tenant_rst, 0, "TENANT_RST after the global reset");
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    uint32_t page = reg::page(tenant);
    std::string who = " of tenant " + std::to_string(tenant) + " after the global reset";
    bench_.expect_read(page + reg::next_tag, 0, "NEXT_TAG" + who);
    bench_.expect_read(page + reg::queue, 0, "QUEUE" + who);
    bench_.expect_read(page + reg::done_count, 0, "DONE_COUNT" + who);
    bench_.expect_read(page + reg::ctx_held, 0, "CTX_HELD" + who);
    tenants_[size_t(tenant)].setting = random_setting();
    apply(tenant);
  }
  bench_.set_enables(kAllTenants);
}

int ResetRun::run() {
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    tenants_[size_t(tenant)].setting = random_setting();
    apply(tenant);
  }
  bench_.set_enables(kAllTenants);
  steps(2000 + gen_.below(2000));

  // every place once in a random order, then random places
  int resets = std::max(opt_.jobs, int(kPlaces));
  std::vector<Place> plan;
  for (int place = 0; place < kPlaces; ++place) plan.push_back(Place(place));
  std::shuffle(plan.begin(), plan.end(), gen_.rng());
  while (int(plan.size()) < resets) plan.push_back(Place(gen_.below(kPlaces)));
  int global_at = resets / 2;
  bool global_inside = gen_.below(2) == 0;

  int retries = 0;
  for (int index = 0; index < int(plan.size()) && !failed(); ++index) {
    if (index == global_at && !global_inside) {
      steps(gen_.below(2000));
      std::printf("global reset at cycle %llu, between tenant resets\n", (unsigned long long)bench_.now());
      global_reset();
      steps(2000);
    }
    int victim = pick_victim();
    if (victim < 0) break;
    Place place = plan[size_t(index)];
    PlaceCount& count = places_[size_t(place)];
    ++count.tried;
    bool reached = prepare(victim, place);
    count.reached += reached;
    if (!reached && retries < kRetries) {
      plan.insert(plan.begin() + index + 1, place);
      ++retries;
    }
    reset(victim, place, reached, index == global_at && global_inside);
    steps(500 + gen_.below(3000));
  }

  // let everything out and judge the whole run
  feeding_ = false;
  unpin_all();
  for (auto& state : tenants_) {
    state.pinned = true;
    state.low = false;
  }
  drop_ = 0.0;
  drop_until_ = ~uint64_t(0);
  hold(false);
  tick();
  bench_.drain(opt_.max_cycles);
  bench_.final_checks();
  bench_.report("tenant and global resets under random traffic");

  int finished = 0;
  for (const Job* job : after_reset_) {
    if (job->abandoned) continue;
    if (!job->submitted || !job->done) {
      bench_.fail("the first job of tenant " + std::to_string(job->tenant) + " after its reset (job " +
                  std::to_string(job->index) + ") did not complete");
    } else {
      ++finished;
    }
  }
  std::printf("  %-28s %6s %8s %18s\n", "place", "resets", "reached", "longest, at most");
  for (int place = 0; place < kPlaces; ++place) {
    const PlaceCount& count = places_[size_t(place)];
    std::printf("  %-28s %6d %8d %18llu\n", kPlaceNames[place], count.tried, count.reached,
                (unsigned long long)count.longest);
    if (!count.reached) bench_.fail(std::string("no tenant reset reached its place: ") + kPlaceNames[place]);
  }
  std::printf("first jobs after a tenant reset completed: %d, global resets: %d\n", finished, global_resets_);
  if (!global_resets_) bench_.fail("the run made no global reset");
  return bench_.errors();
}

}  // namespace

int test_reset_random(Bench& bench) {
  ResetRun run(bench);
  return run.run();
}

}  // namespace tb
