#pragma once

#include <array>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "bench.h"
#include "ldpc.h"
#include "link_source.h"
#include "options.h"

namespace tb {

struct LinkBlock {
  size_t first = 0;
  std::vector<uint8_t> info;
  bool float_error = false;
  bool decoded = false;
  bool error = false;
};

struct LinkJob {
  int bits_per_element = 0;
  bool with_float = false;
  std::vector<LinkBlock> blocks;
  std::vector<int8_t> llrs;
  // the decoder's extrinsic byte of every coded bit, zero for the filler
  std::vector<int8_t> extrinsic;
  size_t next_block = 0;
};

struct LinkCounts {
  uint64_t blocks_sent = 0;
  uint64_t blocks = 0;
  uint64_t errors = 0;
  uint64_t float_blocks = 0;
  uint64_t float_errors = 0;
  uint64_t iterations = 0;
  uint64_t info_bits = 0;
  uint64_t first_in = 0;
  uint64_t last_decoded = 0;
};

// One LDPC decoder per tenant, fed from the output at a set rate. Its ready bit is high while it
// holds credit for a whole element, and a stalled decoder holds it low.
class Decoders : public OutputConsumer {
 public:
  Decoders(const Options& opt, const LdpcCode& code);

  void set_profile(int tenant, const LinkProfile& profile) { tenants_[size_t(tenant)].profile = profile; }
  void stall(int tenant, bool stalled) { tenants_[size_t(tenant)].stalled = stalled; }
  const LinkCounts& counts(int tenant) const { return tenants_[size_t(tenant)].counts; }

  Job& add_job(Bench& bench, int tenant, JobSpec spec, bool with_float);
  // the same blocks, channel and samples as a job of an earlier pass, flagged, with that pass's
  // extrinsic bytes as a-priori LLRs
  Job& add_soft_job(Bench& bench, const Decoders& earlier, const Job& job);
  const LinkJob* find(const Job& job) const;

  bool ready(int tenant, uint64_t) override;
  void take(int tenant, const Job& job, uint32_t element, const std::vector<uint8_t>& bytes,
            uint64_t cycle) override;

  void report(const Bench& bench, const std::string& title) const;

 private:
  struct TenantLink {
    LinkProfile profile;
    std::unique_ptr<LinkSource> source;
    std::mt19937_64 bits;
    bool stalled = false;
    double credit = 0.0;
    LinkCounts counts;
  };

  DecodeResult decode(const LinkBlock& block, const std::vector<int8_t>& llrs) const;
  bool wrong(const LinkBlock& block, const DecodeResult& result) const;

  const Options& opt_;
  const LdpcCode& code_;
  LdpcDecoder decoder_;
  std::array<TenantLink, kTenants> tenants_;
  std::map<const Job*, LinkJob> jobs_;
};

// tenants of a link run at weight 1, a context quota of 32 and the run's clip and threshold
constexpr uint32_t kLinkQuota = 32;
void link_setup(Bench& bench, uint32_t mask);

void add_soft_link_tests(std::map<std::string, std::function<int(Bench&)>>& tests);

}  // namespace tb
