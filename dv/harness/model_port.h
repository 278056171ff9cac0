#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <vector>

#include "spt_model.h"
#include "stimulus.h"

namespace tb {

enum class Stream { antenna, channel, frontend, apri };

struct Snapshot {
  int clip = 64;
  int threshold = 8;
  uint32_t cap = 0xFFFFF;
};

struct SubmitOutcome {
  bool ok = false;
  int tag = 0;
  int fault = 0;
};

struct Expected {
  int tag = 0;
  bool last_of_job = false;
  bool exhausted = false;
  uint32_t nodes = 0;
  std::vector<uint8_t> bytes;
};

struct JobFault {
  int tenant = 0;
  int tag = 0;
  int code = 0;
};

struct JobDone {
  int tag = 0;
  int fault = 0;
  uint32_t accepted = 0;
};

struct Counters {
  uint32_t elems_in = 0;
  uint32_t elems_out = 0;
  uint32_t nodes = 0;
  uint32_t exhausted = 0;
  uint32_t faults = 0;
  uint32_t dropped = 0;
  uint32_t refused = 0;
  uint32_t apri_in = 0;
  uint32_t apri_dropped = 0;
};

using Words8 = std::array<uint32_t, 8>;

// the reference job model as the harness sees it
class ModelPort {
 public:
  explicit ModelPort(bool reduced);
  ~ModelPort();

  void reset();
  void begin_reset(int tenant, bool keep_head);
  void end_reset(int tenant);
  void set_enabled(int tenant, bool enabled);
  SubmitOutcome submit(int tenant, const Descriptor& desc, const Snapshot& snapshot);
  void beat(Stream stream, int tenant, int tag, bool last, const uint32_t* words, bool tenant_ready);

  bool pop_expected(int tenant, Expected& out);
  std::vector<uint32_t> expected_nodes(int tenant) const;
  std::vector<JobFault> take_faults();
  std::vector<JobDone> take_completions(int tenant);
  Counters counters(int tenant) const;

 private:
  struct Impl;
  std::unique_ptr<Impl> impl_;
  bool reduced_;
};

// the model's descriptor of a harness job
spt::Descriptor model_descriptor(const Descriptor& desc);

// front-end record and vector beats of one group, from the model's qr and rotation
std::vector<Words8> frontend_group(const Descriptor& desc, const std::vector<Cplx16>& channel,
                                   const std::vector<std::vector<Cplx16>>& received, uint32_t first,
                                   uint32_t count);

}  // namespace tb
