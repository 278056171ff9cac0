#include "spt_job_model.h"

#include <algorithm>

namespace spt {

namespace {

Cplx code_pair(uint32_t word) {
  return Cplx{static_cast<int16_t>(word & 0xffff), static_cast<int16_t>(word >> 16)};
}

uint32_t field(const uint32_t* data, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    value |= uint64_t((data[bit >> 5] >> (bit & 31)) & 1) << i;
  }
  return static_cast<uint32_t>(value);
}

uint32_t group_count(const Descriptor& desc) { return (desc.elems + desc.group - 1) / desc.group; }

uint32_t group_size(const Descriptor& desc, int group) {
  return std::min(desc.group, desc.elems - static_cast<uint32_t>(group) * desc.group);
}

int element_bits(const Descriptor& desc) { return coded_bits(desc.qam, static_cast<int>(desc.layers)); }

}  // namespace

JobModel::JobModel(bool reduced) : reduced_(reduced) {}

void JobModel::set_enabled(int tenant, bool enabled) { tenants_[tenant].enabled = enabled; }

// counters keep counting through the reset and are cleared at its end
void JobModel::begin_reset(int tenant, bool keep_head) {
  Tenant& state = tenants_[tenant];
  Tenant fresh;
  fresh.next_tag = state.next_tag;
  fresh.counters = state.counters;
  if (keep_head && !state.expected.empty()) fresh.expected.push_back(state.expected.front());
  fresh.in_reset = true;
  state = fresh;
}

void JobModel::end_reset(int tenant) {
  Tenant& state = tenants_[tenant];
  state.in_reset = false;
  state.counters = TenantCounters{};
}

SubmitResult JobModel::submit(int tenant, const Descriptor& desc, int clip, int threshold, uint32_t budget_cap) {
  Tenant& state = tenants_[tenant];
  SubmitResult result;
  if (!state.enabled || state.in_reset || state.jobs.size() >= kQueueDepth) {
    ++state.counters.refused;
    return result;
  }

  Job job;
  job.job = job_constants(desc, clip, threshold, budget_cap);
  job.tag = state.next_tag;
  job.flagged = desc.apri;
  // an unflagged job is closed on the a-priori stream at submit
  job.streams[kApri].closed = !desc.apri;
  state.next_tag = (state.next_tag + 1) & 0xff;
  result.ok = true;
  result.tag = job.tag;
  result.fault = job.job.fault;

  state.jobs.push_back(std::move(job));
  Job& queued = state.jobs.back();
  if (queued.job.fault != kFaultNone) {
    queued.malformed = true;
    for (StreamState& stream : queued.streams) stream.closed = true;
    fault(tenant, queued, queued.job.fault);
  }
  advance(tenant);
  return result;
}

void JobModel::ant_beat(int tenant, int tag, bool last, const uint32_t* data, bool ready) {
  if (!reduced_) beat(tenant, kAnt, tag, last, data, ready);
}

void JobModel::chan_beat(int tenant, int tag, bool last, const uint32_t* data, bool ready) {
  if (!reduced_) beat(tenant, kChan, tag, last, data, ready);
}

void JobModel::fe_beat(int tenant, int tag, bool last, const uint32_t* data, bool ready) {
  if (reduced_) beat(tenant, kFe, tag, last, data, ready);
}

void JobModel::apri_beat(int tenant, int tag, bool last, const uint32_t* data, bool ready) {
  beat(tenant, kApri, tag, last, data, ready);
}

// beat classification

void JobModel::beat(int tenant, Stream stream, int tag, bool last, const uint32_t* data, bool ready) {
  Tenant& state = tenants_[tenant];
  tag &= 0xff;
  if (!state.enabled || state.in_reset) {
    drop(tenant, stream);
    return;
  }

  auto ingest = std::find_if(state.jobs.begin(), state.jobs.end(),
                             [&](const Job& job) { return !job.streams[stream].closed; });
  if (ingest == state.jobs.end()) {
    drop(tenant, stream);
    return;
  }
  Job& current = *ingest;
  if (current.tag == tag) {
    take(tenant, current, stream, last, data, ready);
    return;
  }

  // the next job of the a-priori stream is a flagged one, so an unflagged job's tag is unknown there
  auto next = std::find_if(ingest + 1, state.jobs.end(),
                           [&](const Job& job) { return !job.malformed && (stream != kApri || job.flagged); });
  if (next == state.jobs.end() || next->tag != tag) {
    drop(tenant, stream);
    return;
  }
  Job& following = *next;
  close(tenant, current, stream, kFaultCut);
  take(tenant, following, stream, last, data, ready);
}

void JobModel::drop(int tenant, Stream stream) {
  TenantCounters& counters = tenants_[tenant].counters;
  ++counters.dropped;
  if (stream == kApri) ++counters.apri_dropped;
}

uint32_t JobModel::apri_unit_beats(const Job& job) const {
  return static_cast<uint32_t>(apri_beats(job.job.desc.qam, static_cast<int>(job.job.desc.layers)));
}

uint32_t JobModel::expected_beats(const Job& job, Stream stream) const {
  const Descriptor& desc = job.job.desc;
  switch (stream) {
    case kAnt: return 4 * desc.elems;
    case kChan: return 8 * desc.layers * group_count(desc);
    case kApri: return apri_unit_beats(job) * desc.elems;
    default: return group_count(desc) * (1 + desc.layers) + desc.elems;
  }
}

bool JobModel::unit_start(const Job& job, Stream stream) const {
  const uint32_t beats = job.streams[stream].beats;
  switch (stream) {
    case kAnt: return beats % 4 == 0;
    case kChan: return beats % (8 * job.job.desc.layers) == 0;
    case kApri: return beats % apri_unit_beats(job) == 0;
    default: return job.fe_position == 0 || job.fe_position > static_cast<int>(job.job.desc.layers);
  }
}

bool JobModel::take(int tenant, Job& job, Stream stream, bool last, const uint32_t* data, bool ready) {
  Tenant& state = tenants_[tenant];
  const Descriptor& desc = job.job.desc;
  const int n = static_cast<int>(desc.layers);
  StreamState& input = job.streams[stream];

  // Past vector A of a flagged job that closed short on the a-priori stream, the job's beats are
  // taken unparsed and unjudged, and only a TLAST closes it.
  if (stream == kFe && job.fe_discarding) {
    ++input.beats;
    if (last) close(tenant, job, stream, kFaultNone);
    return true;
  }

  if (unit_start(job, stream) && !ready) {
    drop(tenant, stream);
    close(tenant, job, stream, kFaultOverrun);
    return false;
  }

  // store the beat
  if (stream == kApri) {
    const uint32_t beats = apri_unit_beats(job);
    const uint32_t within = input.beats % beats;
    std::copy(data, data + 4, job.apri_words.begin() + 4 * within);
    if (within == beats - 1) job.apri_units.push_back(apri_unit(job.apri_words.data(), element_bits(desc)));
    ++state.counters.apri_in;
  } else if (stream == kAnt) {
    const uint32_t element = input.beats / 4;
    const int part = static_cast<int>(input.beats % 4);
    if (part == 0) job.elements.resize(element + 1);
    for (int m = 0; m < 16; ++m) job.elements[element][16 * part + m] = code_pair(data[m]);
  } else if (stream == kChan) {
    const uint32_t within = input.beats % (8 * desc.layers);
    const int column = static_cast<int>(within / 8);
    const int row_beat = static_cast<int>(within % 8);
    for (int m = 0; m < 8; ++m) job.channel[8 * row_beat + m][column] = code_pair(data[m]);
    if (within == 8 * desc.layers - 1) {
      Group group;
      group.qr = qrd_group(job.channel, n, job.job.sigma);
      group.slot = slot_record(job.job, job.tag, group.qr);
      job.groups.push_back(group);
    }
  } else {
    const int position = job.fe_position;
    if (position <= n) {
      // a bad order or diagonal closes the job on its own beat, ahead of any TLAST
      bool format_ok = true;
      if (position == 0) {
        std::array<bool, kMaxLayers> seen{};
        for (int k = 0; k < n; ++k) {
          const uint32_t layer = field(data, 3 * k, 3);
          if (layer >= static_cast<uint32_t>(n) || seen[layer]) format_ok = false;
          if (layer < static_cast<uint32_t>(n)) seen[layer] = true;
        }
      } else {
        const int row = position - 1;
        if (code_pair(data[row]).re <= 0) format_ok = false;
      }
      if (!format_ok) {
        ++input.beats;
        close(tenant, job, stream, kFaultFormat);
        return true;
      }

      if (position == 0) job.record.assign(1 + n, Word{});
      std::copy(data, data + kWordInts, job.record[position].begin());
      if (position == n) {
        std::array<int, kMaxLayers> perm{};
        for (int k = 0; k < n; ++k) perm[k] = static_cast<int>(field(job.record[0].data(), 3 * k, 3));
        const uint64_t w = field(job.record[0].data(), 32, 28);
        std::array<std::array<Cplx, kMaxLayers>, kMaxLayers> r{};
        for (int k = 0; k < n; ++k) {
          for (int m = k; m < n; ++m) {
            const Cplx code = code_pair(job.record[1 + k][m]);
            r[k][m] = Cplx{code.re * 16, m == k ? 0 : code.im * 16};
          }
        }
        Group group;
        group.slot = slot_record(job.job, job.tag, perm, r, w);
        job.groups.push_back(group);
      }
    } else {
      std::array<Cplx, kMaxLayers> ybar{};
      for (int k = 0; k < n; ++k) {
        const Cplx code = code_pair(data[k]);
        ybar[k] = Cplx{code.re * 16, code.im * 16};
      }
      job.fe_discarding = job.flagged && job.streams[kApri].closed && job.vectors.size() == job.apri_units.size();
      job.vectors.push_back(ybar);
      job.vector_group.push_back(job.fe_group);
    }
    ++job.fe_position;
    if (job.fe_position == 1 + n + static_cast<int>(group_size(desc, job.fe_group))) {
      ++job.fe_group;
      job.fe_position = 0;
    }
  }
  ++input.beats;
  accept(tenant, job);

  // closes
  if (input.beats == expected_beats(job, stream))
    close(tenant, job, stream, last ? kFaultNone : kFaultLateLast);
  else if (last)
    close(tenant, job, stream, kFaultEarlyLast);
  return true;
}

void JobModel::fault(int tenant, Job& job, int code) {
  if (job.fault != kFaultNone) return;
  Tenant& state = tenants_[tenant];
  job.fault = code;
  state.faults.push_back(FaultEvent{job.tag, code});
  ++state.counters.faults;
}

void JobModel::close(int tenant, Job& job, Stream stream, int code) {
  job.streams[stream].closed = true;
  if (code != kFaultNone) fault(tenant, job, code);
  advance(tenant);
}

bool JobModel::ingest_complete(const Job& job) const {
  if (!job.streams[kApri].closed) return false;
  if (reduced_) return job.streams[kFe].closed;
  return job.streams[kAnt].closed && job.streams[kChan].closed;
}

// accepted elements in order

void JobModel::accept(int tenant, Job& job) {
  const Descriptor& desc = job.job.desc;
  uint32_t accepted = 0;
  if (reduced_) {
    accepted = static_cast<uint32_t>(job.vectors.size());
  } else {
    accepted = std::min<uint32_t>(job.streams[kAnt].beats / 4,
                                  static_cast<uint32_t>(job.groups.size()) * desc.group);
    accepted = std::min(accepted, desc.elems);
  }
  // the other streams stop waiting once the job closes on the a-priori stream, and its later
  // elements are taken and discarded
  if (job.flagged) accepted = std::min(accepted, static_cast<uint32_t>(job.apri_units.size()));

  Tenant& state = tenants_[tenant];
  for (uint32_t e = job.appended; e < accepted; ++e) {
    if (reduced_) {
      const Group& group = job.groups[job.vector_group[e]];
      state.expected.push_back(detect(tenant, job, group.slot, job.vectors[e], e));
    } else {
      const Group& group = job.groups[e / desc.group];
      state.expected.push_back(detect(tenant, job, group.slot, rotate(group.qr, job.elements[e]), e));
    }
    ++state.counters.elems_in;
  }
  job.appended = std::max(job.appended, accepted);
}

ExpectedElement JobModel::detect(int tenant, const Job& job, const SlotRecord& slot,
                                 const std::array<Cplx, kMaxLayers>& ybar, uint32_t index) const {
  LoadRecord load;
  load.tenant = tenant;
  load.elem_tag = job.tag;
  load.index = static_cast<int>(index & 0xffff);
  load.last_of_job = index + 1 == job.job.desc.elems;
  load.slot = slot;
  load.ybar = ybar;
  if (job.flagged) set_apri(load, job.apri_units[index]);
  const ElementResult result = search_element(parse_load(pack_load(load)));

  ExpectedElement element;
  element.flagged = job.flagged;
  element.tag = job.tag;
  element.index = static_cast<int>(index);
  element.last_of_job = load.last_of_job;
  element.exhausted = result.exhausted;
  element.nodes = result.nodes;
  element.bytes = result.llr;
  return element;
}

// completion

ExpectedElement JobModel::pop_expected(int tenant) {
  Tenant& state = tenants_[tenant];
  if (state.expected.empty()) return ExpectedElement{};
  ExpectedElement element = state.expected.front();
  state.expected.pop_front();
  for (Job& job : state.jobs) {
    if (job.tag == element.tag && job.sent < job.appended) {
      ++job.sent;
      break;
    }
  }
  // an element sent during the reset was started before it and is not counted
  if (!state.in_reset) {
    ++state.counters.elems_out;
    state.counters.exhausted += element.exhausted ? 1 : 0;
  }
  state.counters.nodes += element.nodes;
  advance(tenant);
  return element;
}

void JobModel::advance(int tenant) {
  Tenant& state = tenants_[tenant];
  while (!state.jobs.empty()) {
    const Job& job = state.jobs.front();
    if (!ingest_complete(job) || job.sent < job.appended) break;
    state.completions.push_back(Completion{job.tag, job.fault, job.appended});
    state.jobs.pop_front();
  }
}

}  // namespace spt
