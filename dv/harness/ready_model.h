#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <string>

#include "model_port.h"
#include "stimulus.h"

#if defined(SPT_VARIANT_reduced)
class Vspt_top_reduced;
using ReadyTop = Vspt_top_reduced;
#else
class Vspt_top_array;
using ReadyTop = Vspt_top_array;
#endif

namespace tb {

// what decided a tenant-ready bit in a cycle, or an event of the rule seen in a cycle
enum class ReadyCase {
  block_reset,
  tenant_reset,
  disabled,
  room,
  partial,
  full,
  freed,
  started,
  held_tag,
  held_cut,
  first_last,
  wrong_tag,
  cut,
  overrun,
  reset_mid_unit,
  enabled_after_reset,
  header_room,
  header_no_slot,
  header_no_credit,
  rows,
  record_pending,
  release_pending,
  vector_room,
  vector_reserve,
  last_vector,
  record_cancelled,
  group_left_open,
  apri_wait,
  apri_discard,
  count
};

const char* ready_case_name(ReadyCase item);

// release events at the ingress in one cycle, a tenant mask each
struct ReadyLevels {
  uint32_t ant_pop = 0;
  uint32_t ant_discard = 0;
  uint32_t chan_pop = 0;
  uint32_t vec_pop = 0;
  uint32_t record_done = 0;
  uint32_t release_entry = 0;
  uint32_t slot_avail = 0;
  uint32_t apri_release = 0;
};

class ReadyModel {
 public:
  using Failure = std::function<void(const std::string&)>;

  ReadyModel(bool reduced, Failure fail);

  // before the evaluation of a cycle: a write whose BVALID rises now acts in this cycle
  void begin_cycle(const ReadyTop& top, bool in_reset);

  // after the evaluation: the bits of the cycle against the design, then the port activity
  void sample(const ReadyTop& top);
  uint32_t expected(Stream stream) const { return expected_[size_t(stream)]; }

  // at the clock edge
  void clock();

  void submit(int tenant, int tag, const Descriptor& desc, bool malformed);
  void set_levels(const ReadyLevels& levels) { levels_ = levels; }
  void set_probed() { probed_ = true; }
  bool probed() const { return probed_; }

  uint32_t units_used(Stream stream, int tenant) const;
  bool resetting(int tenant) const { return tenants_[size_t(tenant)].resetting; }
  uint64_t cases(Stream stream, ReadyCase item) const { return cases_[size_t(stream)][size_t(item)]; }
  // antenna elements of the tenant discarded at the ingress, seen on ing_ant_discard_o
  uint64_t discards(int tenant) const { return discards_[size_t(tenant)]; }
  void print_cases() const;

 private:
  enum class Phase { header, rows, vectors };

  struct Job {
    int tag = 0;
    bool malformed = false;
    bool flagged = false;
    Descriptor desc;
    std::array<bool, 4> closed{};
    std::array<uint32_t, 4> beats{};
    uint32_t group = 0;
    uint32_t position = 0;
    uint32_t vectors = 0;
    uint32_t apri_units = 0;
    bool discarding = false;
  };

  // one tenant on the antenna or channel stream; the count U runs one cycle behind the beats
  struct Lane {
    int units = 0;
    bool partial = false;
    bool moved = false;
    int step = 0;
    bool partial_after = false;
    bool beat_open = false;
    bool high = false;
    bool freed = false;
    bool removed = false;
    bool dropped_tag = false;
  };

  // one tenant on the front-end stream
  struct Parser {
    Phase phase = Phase::header;
    int credits = 64;
    bool record_pending = false;
    bool release_pending = false;
    bool slot_avail = false;
    bool next_last = false;
    bool short_of_room = false;
  };

  // one tenant on the a-priori stream, whose beats count from the cycle after they arrive
  struct ApriLane {
    int units = 0;
    bool partial = false;
    bool freed = false;
  };

  struct Tenant {
    bool enabled = false;
    bool resetting = false;
    bool after_reset = false;
    std::deque<Job> jobs;
    std::array<Lane, 2> lanes;
    ApriLane apri;
    Parser parser;
  };

  struct Beat {
    bool valid = false;
    int tenant = 0;
    int tag = 0;
    bool last = false;
    std::array<uint32_t, 8> words{};
  };

  void clear();
  void clear_tenant(Tenant& tenant);
  void write_taken(uint32_t addr, uint32_t data);
  bool bit(int tenant, Stream stream, ReadyCase& why) const;
  bool array_bit(const Lane& lane, Stream stream, ReadyCase& why) const;
  bool frontend_bit(int tenant, ReadyCase& why) const;
  bool apri_bit(const ApriLane& lane, ReadyCase& why) const;
  const Job* frontend_job(const Tenant& tenant) const;
  void count(Stream stream, ReadyCase item) { ++cases_[size_t(stream)][size_t(item)]; }

  void array_beat(Stream stream, const Beat& beat);
  void frontend_beat(const Beat& beat);
  void apri_beat(const Beat& beat);
  Job* ingest_job(Tenant& tenant, Stream stream, const Beat& beat, Job** cut);
  uint32_t job_beats(const Job& job, Stream stream) const;
  uint32_t group_size(const Job& job, uint32_t group) const;
  bool next_vector_last(const Job& job) const;
  bool format_fault(const Job& job, const Beat& beat) const;
  void leave_group(int tenant);

  bool reduced_;
  Failure fail_;
  bool probed_ = false;
  bool in_reset_ = true;
  bool powered_ = false;
  uint64_t mismatches_ = 0;

  std::array<Tenant, 4> tenants_;
  std::array<uint32_t, 4> expected_{};
  std::array<Beat, 4> beats_;
  ReadyLevels levels_;
  ReadyLevels now_;

  // control port, one access at a time
  bool aw_seen_ = false;
  bool w_seen_ = false;
  uint32_t aw_addr_ = 0;
  uint32_t w_data_ = 0;
  bool ar_seen_ = false;
  uint32_t ar_addr_ = 0;
  bool b_active_ = false;

  std::array<std::array<uint64_t, size_t(ReadyCase::count)>, 4> cases_{};
  std::array<uint64_t, 4> discards_{};
};

// the model that the release probe in the design reports to
void attach_ready_probe(ReadyModel* model);

}  // namespace tb
