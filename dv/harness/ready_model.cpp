#include "ready_model.h"

#include <algorithm>
#include <bitset>
#include <cstdio>

#include "verilated.h"

#if defined(SPT_VARIANT_reduced)
#include "Vspt_top_reduced.h"
#else
#include "Vspt_top_array.h"
#endif

namespace tb {

namespace {

constexpr uint32_t kTenantEn = 0x008;
constexpr uint32_t kTenantRst = 0x00C;
constexpr uint32_t kOkayResp = 0;

constexpr int kAntennaElements = 32;
constexpr int kChannelMatrices = 2;
constexpr int kVectorCredits = 64;
constexpr int kApriUnits = 32;
constexpr size_t kApri = size_t(Stream::apri);
constexpr size_t kFrontend = size_t(Stream::frontend);

const char* stream_label(Stream stream) {
  switch (stream) {
    case Stream::antenna: return "ant_tenant_ready";
    case Stream::channel: return "chan_tenant_ready";
    case Stream::apri: return "apri_tenant_ready";
    default: return "fe_tenant_ready";
  }
}

int capacity(Stream stream) { return stream == Stream::antenna ? kAntennaElements : kChannelMatrices; }

bool has(uint32_t mask, int tenant) { return (mask >> tenant) & 1u; }

ReadyModel* probe_sink = nullptr;

}  // namespace

void attach_ready_probe(ReadyModel* model) { probe_sink = model; }

const char* ready_case_name(ReadyCase item) {
  switch (item) {
    case ReadyCase::block_reset: return "block in reset";
    case ReadyCase::tenant_reset: return "tenant in reset";
    case ReadyCase::disabled: return "tenant disabled";
    case ReadyCase::room: return "room, no unit in progress";
    case ReadyCase::partial: return "room, a unit in progress";
    case ReadyCase::full: return "no room (U at the capacity)";
    case ReadyCase::freed: return "room given back by a release event";
    case ReadyCase::started: return "arriving-beat term, unit started";
    case ReadyCase::held_tag: return "arriving-beat term, beat dropped for its tag";
    case ReadyCase::held_cut: return "partial unit removed a cycle before U shows it";
    case ReadyCase::first_last: return "TLAST on a first beat (event)";
    case ReadyCase::wrong_tag: return "first beat dropped for its tag (event)";
    case ReadyCase::cut: return "cut by the next job (event)";
    case ReadyCase::overrun: return "overrun (event)";
    case ReadyCase::reset_mid_unit: return "tenant reset in mid-unit (event)";
    case ReadyCase::enabled_after_reset: return "first enable after a tenant reset (event)";
    case ReadyCase::header_room: return "header or row phase, slot and credit";
    case ReadyCase::header_no_slot: return "header or row phase, no R slot";
    case ReadyCase::header_no_credit: return "header or row phase, no credit";
    case ReadyCase::rows: return "row phase, bit high";
    case ReadyCase::record_pending: return "record pending";
    case ReadyCase::release_pending: return "release entry pending";
    case ReadyCase::vector_room: return "vector phase, two credits";
    case ReadyCase::vector_reserve: return "vector phase, one credit short";
    case ReadyCase::last_vector: return "vector phase, last vector on one credit";
    case ReadyCase::record_cancelled: return "record cancelled in the vector phase (event)";
    case ReadyCase::group_left_open: return "group left open, release entry (event)";
    case ReadyCase::apri_wait: return "vector phase, a-priori unit not yet taken";
    case ReadyCase::apri_discard: return "vector past the a-priori units discarded (event)";
    default: return "?";
  }
}

ReadyModel::ReadyModel(bool reduced, Failure fail) : reduced_(reduced), fail_(std::move(fail)) { clear(); }

void ReadyModel::clear() {
  for (auto& tenant : tenants_) {
    clear_tenant(tenant);
    tenant.enabled = false;
    tenant.resetting = false;
    tenant.after_reset = false;
  }
  for (auto& beat : beats_) beat = Beat();
  expected_.fill(0);
  aw_seen_ = false;
  w_seen_ = false;
  ar_seen_ = false;
  b_active_ = false;
}

void ReadyModel::clear_tenant(Tenant& tenant) {
  tenant.jobs.clear();
  for (auto& lane : tenant.lanes) lane = Lane();
  tenant.apri = ApriLane();
  tenant.parser = Parser();
}

// control port

void ReadyModel::begin_cycle(const ReadyTop& top, bool in_reset) {
  in_reset_ = in_reset;
  if (in_reset) {
    clear();
    return;
  }
  if (top.s_axil_bvalid && !b_active_) {
    b_active_ = true;
    if (aw_seen_ && w_seen_ && top.s_axil_bresp == kOkayResp) write_taken(aw_addr_ & 0xFFFC, w_data_);
    aw_seen_ = false;
    w_seen_ = false;
  }
}

void ReadyModel::write_taken(uint32_t addr, uint32_t data) {
  if (addr == kTenantEn) {
    for (int index = 0; index < 4; ++index) {
      Tenant& tenant = tenants_[size_t(index)];
      bool on = has(data, index);
      if (tenant.resetting && on) {
        fail_("TENANT_EN enables tenant " + std::to_string(index) +
              " while its reset may still be in progress, so its ready bits cannot be predicted");
      }
      if (on && !tenant.enabled && tenant.after_reset) {
        for (size_t stream = 0; stream < 4; ++stream) ++cases_[stream][size_t(ReadyCase::enabled_after_reset)];
      }
      if (on) tenant.after_reset = false;
      tenant.enabled = on;
    }
  } else if (addr == kTenantRst) {
    for (int index = 0; index < 4; ++index) {
      Tenant& tenant = tenants_[size_t(index)];
      if (!has(data, index) || tenant.resetting) continue;
      for (size_t stream = 0; stream < 2; ++stream) {
        const Lane& lane = tenant.lanes[stream];
        if (lane.moved ? lane.partial_after : lane.partial) {
          ++cases_[stream][size_t(ReadyCase::reset_mid_unit)];
        }
      }
      if (tenant.parser.phase != Phase::header) ++cases_[2][size_t(ReadyCase::reset_mid_unit)];
      if (tenant.apri.partial) ++cases_[kApri][size_t(ReadyCase::reset_mid_unit)];
      clear_tenant(tenant);
      tenant.resetting = true;
      tenant.enabled = false;
    }
  }
}

// the bits of a cycle

bool ReadyModel::bit(int index, Stream stream, ReadyCase& why) const {
  const Tenant& tenant = tenants_[size_t(index)];
  if (in_reset_) {
    why = ReadyCase::block_reset;
    return false;
  }
  if (tenant.resetting) {
    why = ReadyCase::tenant_reset;
    return false;
  }
  if (!tenant.enabled) {
    why = ReadyCase::disabled;
    return false;
  }
  if (stream == Stream::frontend) return frontend_bit(index, why);
  if (stream == Stream::apri) return apri_bit(tenant.apri, why);
  return array_bit(tenant.lanes[size_t(stream)], stream, why);
}

bool ReadyModel::apri_bit(const ApriLane& lane, ReadyCase& why) const {
  if (lane.units >= kApriUnits) {
    why = ReadyCase::full;
    return false;
  }
  why = lane.freed ? ReadyCase::freed : lane.partial ? ReadyCase::partial : ReadyCase::room;
  return true;
}

// the job whose group the front-end parser is in
const ReadyModel::Job* ReadyModel::frontend_job(const Tenant& tenant) const {
  for (const Job& job : tenant.jobs) {
    if (!job.closed[kFrontend]) return &job;
  }
  return nullptr;
}

bool ReadyModel::array_bit(const Lane& lane, Stream stream, ReadyCase& why) const {
  int limit = capacity(stream);
  if (lane.units >= limit) {
    why = lane.removed ? ReadyCase::held_cut : ReadyCase::full;
    return false;
  }
  bool term = lane.beat_open && lane.high && !lane.partial && lane.units == limit - 1;
  if (term) {
    why = lane.dropped_tag ? ReadyCase::held_tag : ReadyCase::started;
    return false;
  }
  why = lane.freed ? ReadyCase::freed : lane.partial ? ReadyCase::partial : ReadyCase::room;
  return true;
}

bool ReadyModel::frontend_bit(int index, ReadyCase& why) const {
  const Parser& parser = tenants_[size_t(index)].parser;
  bool entry = has(now_.release_entry, index);
  int credits = parser.credits - int(entry);
  if (parser.record_pending) {
    why = ReadyCase::record_pending;
    return false;
  }
  if (parser.release_pending && !entry) {
    why = ReadyCase::release_pending;
    return false;
  }
  if (parser.phase == Phase::vectors) {
    int needed = parser.next_last ? 1 : 2;
    if (credits < needed) {
      why = ReadyCase::vector_reserve;
      return false;
    }
    // while a flagged job is open on the a-priori stream, a vector needs its unit taken first
    const Job* job = frontend_job(tenants_[size_t(index)]);
    if (job && job->flagged && !job->closed[kApri] && job->apri_units <= job->vectors) {
      why = ReadyCase::apri_wait;
      return false;
    }
    why = parser.short_of_room ? ReadyCase::freed : parser.next_last ? ReadyCase::last_vector : ReadyCase::vector_room;
    return true;
  }
  if (credits < 1) {
    why = ReadyCase::header_no_credit;
    return false;
  }
  if (!parser.slot_avail) {
    why = ReadyCase::header_no_slot;
    return false;
  }
  why = parser.short_of_room ? ReadyCase::freed : parser.phase == Phase::rows ? ReadyCase::rows : ReadyCase::header_room;
  return true;
}

// port activity

void ReadyModel::sample(const ReadyTop& top) {
  // the probe reports again at the clock edge, with the next cycle's levels
  now_ = levels_;
  for (auto& beat : beats_) beat = Beat();
  std::array<uint32_t, 4> seen{};
#if defined(SPT_VARIANT_reduced)
  seen[size_t(Stream::frontend)] = top.fe_tenant_ready;
#else
  seen[size_t(Stream::antenna)] = top.ant_tenant_ready;
  seen[size_t(Stream::channel)] = top.chan_tenant_ready;
#endif
  seen[kApri] = top.apri_tenant_ready;

  for (int stream = 0; stream < 4; ++stream) {
    bool present = Stream(stream) == Stream::apri || reduced_ == (Stream(stream) == Stream::frontend);
    uint32_t bits = 0;
    for (int tenant = 0; tenant < 4 && present; ++tenant) {
      ReadyCase why = ReadyCase::room;
      if (bit(tenant, Stream(stream), why)) bits |= 1u << tenant;
      count(Stream(stream), why);
    }
    expected_[size_t(stream)] = bits;
    uint32_t wrong = powered_ ? seen[size_t(stream)] ^ bits : 0;
    for (int tenant = 0; tenant < 4 && wrong; ++tenant) {
      if (!has(wrong, tenant) || ++mismatches_ > 10) continue;
      ReadyCase why = ReadyCase::room;
      bit(tenant, Stream(stream), why);
      std::string detail = ready_case_name(why);
      if (Stream(stream) == Stream::frontend) {
        const Parser& parser = tenants_[size_t(tenant)].parser;
        detail += ", credits " + std::to_string(parser.credits) + ", phase " +
                  std::to_string(int(parser.phase)) + ", slot " + std::to_string(int(parser.slot_avail));
      } else if (Stream(stream) == Stream::apri) {
        const ApriLane& lane = tenants_[size_t(tenant)].apri;
        detail += ", U " + std::to_string(lane.units) + ", partial " + std::to_string(int(lane.partial));
      } else {
        const Lane& lane = tenants_[size_t(tenant)].lanes[size_t(stream)];
        detail += ", U " + std::to_string(lane.units) + ", partial " + std::to_string(int(lane.partial));
      }
      fail_(std::string(stream_label(Stream(stream))) + " of tenant " + std::to_string(tenant) + " is " +
            std::to_string(int(has(seen[size_t(stream)], tenant))) + ", the model expects " +
            std::to_string(int(has(bits, tenant))) + " (" + detail + ")");
    }
  }
  // The ready flops can still hold their random start value in the first cycle after power-up,
  // before the first clock edge, as the bench allows for every output in reset, so that one cycle
  // is not compared.
  powered_ = true;
  if (in_reset_) return;

  // control port handshakes
  if (top.s_axil_awvalid && top.s_axil_awready) {
    aw_seen_ = true;
    aw_addr_ = top.s_axil_awaddr;
  }
  if (top.s_axil_wvalid && top.s_axil_wready) {
    w_seen_ = true;
    w_data_ = top.s_axil_wdata;
  }
  if (top.s_axil_bvalid && top.s_axil_bready) b_active_ = false;
  if (top.s_axil_arvalid && top.s_axil_arready) {
    ar_seen_ = true;
    ar_addr_ = top.s_axil_araddr;
  }
  if (top.s_axil_rvalid && top.s_axil_rready && ar_seen_) {
    ar_seen_ = false;
    if ((ar_addr_ & 0xFFFC) == kTenantRst && top.s_axil_rresp == kOkayResp) {
      for (int index = 0; index < 4; ++index) {
        Tenant& tenant = tenants_[size_t(index)];
        if (tenant.resetting && !has(top.s_axil_rdata, index)) {
          tenant.resetting = false;
          tenant.after_reset = true;
        }
      }
    }
  }

  // input beats; TREADY is high out of reset, which the bench checks
#if defined(SPT_VARIANT_reduced)
  Beat& frontend = beats_[size_t(Stream::frontend)];
  frontend.valid = top.s_axis_fe_tvalid;
  frontend.tenant = int((top.s_axis_fe_tuser >> 8) & 3u);
  frontend.tag = int(top.s_axis_fe_tuser & 0xFFu);
  frontend.last = top.s_axis_fe_tlast;
  for (int word = 0; word < 8; ++word) frontend.words[size_t(word)] = top.s_axis_fe_tdata[word];
#else
  Beat& antenna = beats_[size_t(Stream::antenna)];
  antenna.valid = top.s_axis_ant_tvalid;
  antenna.tenant = int((top.s_axis_ant_tuser >> 8) & 3u);
  antenna.tag = int(top.s_axis_ant_tuser & 0xFFu);
  antenna.last = top.s_axis_ant_tlast;
  Beat& channel = beats_[size_t(Stream::channel)];
  channel.valid = top.s_axis_chan_tvalid;
  channel.tenant = int((top.s_axis_chan_tuser >> 8) & 3u);
  channel.tag = int(top.s_axis_chan_tuser & 0xFFu);
  channel.last = top.s_axis_chan_tlast;
#endif
  Beat& apri = beats_[kApri];
  apri.valid = top.s_axis_apri_tvalid;
  apri.tenant = int((top.s_axis_apri_tuser >> 8) & 3u);
  apri.tag = int(top.s_axis_apri_tuser & 0xFFu);
  apri.last = top.s_axis_apri_tlast;
}

void ReadyModel::submit(int tenant, int tag, const Descriptor& desc, bool malformed) {
  Job job;
  job.tag = tag & 0xFF;
  job.desc = desc;
  job.malformed = malformed;
  job.flagged = (desc.flags & kDescFlagApri) != 0;
  if (malformed) job.closed.fill(true);
  // streams of the other build, and the a-priori stream of an unflagged job, are closed at submit
  job.closed[kFrontend] = job.closed[kFrontend] || !reduced_;
  job.closed[size_t(Stream::antenna)] = job.closed[size_t(Stream::antenna)] || reduced_;
  job.closed[size_t(Stream::channel)] = job.closed[size_t(Stream::channel)] || reduced_;
  job.closed[kApri] = job.closed[kApri] || !job.flagged;
  tenants_[size_t(tenant)].jobs.push_back(job);
}

// clock edge

void ReadyModel::clock() {
  if (in_reset_) return;
  for (int index = 0; index < 4; ++index) {
    Tenant& tenant = tenants_[size_t(index)];
    if (tenant.resetting) continue;

    // antenna and channel: last cycle's beat reaches U, then this cycle's releases
    for (int stream = 0; stream < 2 && !reduced_; ++stream) {
      Lane& lane = tenant.lanes[size_t(stream)];
      lane.high = has(expected_[size_t(stream)], index);
      if (lane.moved) {
        lane.units += lane.step;
        lane.partial = lane.partial_after;
      }
      int released = stream == 0 ? int(has(now_.ant_pop, index)) + int(has(now_.ant_discard, index))
                                 : int(has(now_.chan_pop, index));
      if (stream == 0) discards_[size_t(index)] += has(now_.ant_discard, index);
      lane.units -= released;
      lane.freed = released > 0 && !lane.high;
      if (lane.units < 0) {
        fail_(std::string(stream_label(Stream(stream))) + ": a release event of tenant " + std::to_string(index) +
              " with no unit counted");
        lane.units = 0;
      }
      lane.moved = false;
      lane.step = 0;
      lane.beat_open = false;
      lane.removed = false;
      lane.dropped_tag = false;
    }

    // a-priori: this cycle's releases; its beat follows below
    ApriLane& apri = tenant.apri;
    bool apri_high = has(expected_[kApri], index);
    int apri_released = int(has(now_.apri_release, index));
    apri.units -= apri_released;
    apri.freed = apri_released > 0 && !apri_high;
    if (apri.units < 0) {
      fail_("apri_tenant_ready: a release event of tenant " + std::to_string(index) + " with no unit counted");
      apri.units = 0;
    }

    // front end: events of this cycle
    if (reduced_) {
      Parser& parser = tenant.parser;
      ReadyCase why = ReadyCase::room;
      bit(index, Stream::frontend, why);
      parser.short_of_room = why == ReadyCase::vector_reserve || why == ReadyCase::header_no_credit ||
                             why == ReadyCase::header_no_slot;
      if (has(now_.record_done, index)) parser.record_pending = false;
      if (has(now_.vec_pop, index)) ++parser.credits;
      if (has(now_.release_entry, index)) {
        --parser.credits;
        parser.release_pending = false;
      }
      parser.slot_avail = has(now_.slot_avail, index);
      if (parser.credits > kVectorCredits || parser.credits < 0) {
        fail_("fe_tenant_ready: the credit count of tenant " + std::to_string(index) + " left 0 to 64 (" +
              std::to_string(parser.credits) + ")");
        parser.credits = std::clamp(parser.credits, 0, kVectorCredits);
      }
    }
  }

  // the a-priori beat goes first, because the front-end bit of the next cycle counts its unit
  if (beats_[kApri].valid) apri_beat(beats_[kApri]);
  for (int stream = 0; stream < 3; ++stream) {
    const Beat& beat = beats_[size_t(stream)];
    if (!beat.valid) continue;
    if (Stream(stream) == Stream::frontend) {
      frontend_beat(beat);
    } else {
      array_beat(Stream(stream), beat);
    }
  }

  for (auto& tenant : tenants_) {
    while (!tenant.jobs.empty() && tenant.jobs.front().closed[0] && tenant.jobs.front().closed[1] &&
           tenant.jobs.front().closed[2] && tenant.jobs.front().closed[kApri]) {
      tenant.jobs.pop_front();
    }
  }
}

// beat handling under Jobs

ReadyModel::Job* ReadyModel::ingest_job(Tenant& tenant, Stream stream, const Beat& beat, Job** cut) {
  *cut = nullptr;
  auto ingest = std::find_if(tenant.jobs.begin(), tenant.jobs.end(),
                             [&](const Job& job) { return !job.closed[size_t(stream)]; });
  if (ingest == tenant.jobs.end()) return nullptr;
  if (ingest->tag == beat.tag) return &*ingest;
  bool apri = stream == Stream::apri;
  auto next = std::find_if(ingest + 1, tenant.jobs.end(),
                           [apri](const Job& job) { return !job.malformed && (!apri || job.flagged); });
  if (next == tenant.jobs.end() || next->tag != beat.tag) return nullptr;
  *cut = &*ingest;
  return &*next;
}

void ReadyModel::array_beat(Stream stream, const Beat& beat) {
  Tenant& tenant = tenants_[size_t(beat.tenant)];
  Lane& lane = tenant.lanes[size_t(stream)];
  bool ready = has(expected_[size_t(stream)], beat.tenant);
  lane.beat_open = !beat.last;
  if (!tenant.enabled || tenant.resetting) return;

  bool open = lane.moved ? lane.partial_after : lane.partial;
  int step = 0;
  Job* cut = nullptr;
  Job* job = ingest_job(tenant, stream, beat, &cut);
  if (!job) {
    if (!open) {
      count(stream, ReadyCase::wrong_tag);
      lane.dropped_tag = true;
    }
    return;
  }
  bool removed = false;
  if (cut) {
    count(stream, ReadyCase::cut);
    cut->closed[size_t(stream)] = true;
    if (open) {
      step -= 1;
      open = false;
      removed = true;
    }
  }

  uint32_t unit = stream == Stream::antenna ? 4 : 8 * job->desc.layers;
  bool first = job->beats[size_t(stream)] % unit == 0;
  if (first && !ready) {
    count(stream, ReadyCase::overrun);
    job->closed[size_t(stream)] = true;
  } else {
    uint32_t& beats = job->beats[size_t(stream)];
    ++beats;
    bool complete = beats % unit == 0;
    if (first && !complete && !beat.last) {
      step += 1;
      open = true;
      removed = false;
    } else if (first && !complete) {
      count(stream, ReadyCase::first_last);
    } else if (!complete && beat.last) {
      step -= 1;
      open = false;
      removed = true;
    } else if (complete) {
      open = false;
    }
    if (beats == job_beats(*job, stream) || beat.last) job->closed[size_t(stream)] = true;
  }
  lane.moved = true;
  lane.step = step;
  lane.partial_after = open;
  lane.removed = removed;
}

void ReadyModel::leave_group(int index) {
  Parser& parser = tenants_[size_t(index)].parser;
  if (parser.record_pending) {
    ++cases_[2][size_t(ReadyCase::record_cancelled)];
  } else {
    parser.release_pending = true;
    ++cases_[2][size_t(ReadyCase::group_left_open)];
  }
  parser.phase = Phase::header;
}

void ReadyModel::frontend_beat(const Beat& beat) {
  Tenant& tenant = tenants_[size_t(beat.tenant)];
  Parser& parser = tenant.parser;
  bool ready = has(expected_[size_t(Stream::frontend)], beat.tenant);
  if (!tenant.enabled || tenant.resetting) return;

  Job* cut = nullptr;
  Job* job = ingest_job(tenant, Stream::frontend, beat, &cut);
  if (!job) {
    if (parser.phase != Phase::rows) count(Stream::frontend, ReadyCase::wrong_tag);
    return;
  }
  if (cut) {
    count(Stream::frontend, ReadyCase::cut);
    cut->closed[2] = true;
    if (parser.phase == Phase::vectors) leave_group(beat.tenant);
    parser.phase = Phase::header;
  }

  const uint32_t layers = job->desc.layers;
  auto close = [&] { job->closed[2] = true; };
  if (job->discarding) {
    ++job->beats[2];
    if (beat.last) close();
    return;
  }
  if (job->position == 0) {
    if (!ready) {
      count(Stream::frontend, ReadyCase::overrun);
      close();
      return;
    }
    ++job->beats[2];
    if (format_fault(*job, beat) || beat.last) {
      if (beat.last && !format_fault(*job, beat)) count(Stream::frontend, ReadyCase::first_last);
      close();
      return;
    }
    job->position = 1;
    parser.phase = Phase::rows;
    return;
  }

  if (job->position <= layers) {
    ++job->beats[2];
    if (format_fault(*job, beat) || beat.last) {
      close();
      parser.phase = Phase::header;
      return;
    }
    if (++job->position == layers + 1) {
      parser.record_pending = true;
      parser.phase = Phase::vectors;
      parser.next_last = next_vector_last(*job);
    }
    return;
  }

  if (!ready) {
    count(Stream::frontend, ReadyCase::overrun);
    close();
    leave_group(beat.tenant);
    return;
  }
  ++job->beats[2];

  // Once a flagged job has closed short on the a-priori stream, its first vector without a unit
  // leaves its group open, and the job's later beats are taken unparsed under the header rule.
  if (!job->discarding && job->flagged && job->closed[kApri] && job->vectors >= job->apri_units) {
    count(Stream::frontend, ReadyCase::apri_discard);
    leave_group(beat.tenant);
    job->discarding = true;
  }
  if (!job->discarding) --parser.credits;
  ++job->vectors;
  bool group_done = ++job->position == layers + 1 + group_size(*job, job->group);
  if (group_done) {
    ++job->group;
    job->position = 0;
    parser.phase = Phase::header;
  } else if (!job->discarding) {
    parser.next_last = next_vector_last(*job);
  }
  if (job->beats[2] == job_beats(*job, Stream::frontend) || beat.last) {
    close();
    if (!group_done && !job->discarding) leave_group(beat.tenant);
  }
}

void ReadyModel::apri_beat(const Beat& beat) {
  Tenant& tenant = tenants_[size_t(beat.tenant)];
  ApriLane& lane = tenant.apri;
  bool ready = has(expected_[kApri], beat.tenant);
  if (!tenant.enabled || tenant.resetting) return;

  Job* cut = nullptr;
  Job* job = ingest_job(tenant, Stream::apri, beat, &cut);
  if (!job) {
    if (!lane.partial) count(Stream::apri, ReadyCase::wrong_tag);
    return;
  }
  if (cut) {
    count(Stream::apri, ReadyCase::cut);
    cut->closed[kApri] = true;
    if (lane.partial) {
      --lane.units;
      lane.partial = false;
    }
  }

  uint32_t unit = uint32_t(coded_bits(job->desc) + 15) / 16;
  uint32_t& beats = job->beats[kApri];
  bool first = beats % unit == 0;
  if (first && !ready) {
    count(Stream::apri, ReadyCase::overrun);
    job->closed[kApri] = true;
    return;
  }
  ++beats;
  bool complete = beats % unit == 0;
  if (first && (complete || !beat.last)) {
    ++lane.units;
    lane.partial = !complete;
  } else if (first) {
    count(Stream::apri, ReadyCase::first_last);
  } else if (!complete && beat.last) {
    --lane.units;
    lane.partial = false;
  } else if (complete) {
    lane.partial = false;
  }
  if (complete) ++job->apri_units;
  if (beats == unit * job->desc.elems || beat.last) job->closed[kApri] = true;
}

uint32_t ReadyModel::group_size(const Job& job, uint32_t group) const {
  uint32_t size = job.desc.group ? job.desc.group : job.desc.elems;
  uint32_t first = group * size;
  return first >= job.desc.elems ? 0 : std::min(size, job.desc.elems - first);
}

bool ReadyModel::next_vector_last(const Job& job) const {
  uint32_t within = job.position - (job.desc.layers + 1);
  return within + 1 == group_size(job, job.group);
}

uint32_t ReadyModel::job_beats(const Job& job, Stream stream) const {
  uint32_t size = job.desc.group ? job.desc.group : job.desc.elems;
  uint32_t groups = size ? (job.desc.elems + size - 1) / size : 0;
  switch (stream) {
    case Stream::antenna: return 4 * job.desc.elems;
    case Stream::channel: return 8 * job.desc.layers * groups;
    default: return groups * (1 + job.desc.layers) + job.desc.elems;
  }
}

// a record header whose order is no permutation, or an R row whose diagonal is not positive
bool ReadyModel::format_fault(const Job& job, const Beat& beat) const {
  uint32_t layers = job.desc.layers;
  if (job.position == 0) {
    std::bitset<8> seen;
    for (uint32_t k = 0; k < layers; ++k) {
      uint32_t layer = (beat.words[0] >> (3 * k)) & 7u;
      if (layer >= layers || seen[layer]) return true;
      seen[layer] = true;
    }
    return false;
  }
  if (job.position <= layers) return int16_t(beat.words[job.position - 1] & 0xFFFF) <= 0;
  return false;
}

uint32_t ReadyModel::units_used(Stream stream, int tenant) const {
  if (stream == Stream::frontend) return 0;
  if (stream == Stream::apri) return uint32_t(tenants_[size_t(tenant)].apri.units);
  const Lane& lane = tenants_[size_t(tenant)].lanes[size_t(stream)];
  return uint32_t(lane.units + (lane.moved ? lane.step : 0));
}

void ReadyModel::print_cases() const {
  const ReadyCase frontend_first = ReadyCase::header_room;
  std::printf("tenant-ready cases, in tenant cycles, or events where marked\n");
  if (reduced_) {
    std::printf("  %-50s %11s %11s\n", "case", "front end", "a-priori");
  } else {
    std::printf("  %-50s %11s %11s %11s\n", "case", "antenna", "channel", "a-priori");
  }
  for (size_t item = 0; item < size_t(ReadyCase::count); ++item) {
    ReadyCase which = ReadyCase(item);
    bool frontend_only = item >= size_t(frontend_first);
    bool array_only = which == ReadyCase::started || which == ReadyCase::held_tag || which == ReadyCase::held_cut ||
                      which == ReadyCase::room || which == ReadyCase::partial || which == ReadyCase::full;
    if (reduced_ && (!array_only || !frontend_only)) {
      std::printf("  %-50s %11llu %11llu\n", ready_case_name(which), (unsigned long long)cases_[2][item],
                  (unsigned long long)cases_[kApri][item]);
    } else if (!reduced_ && !frontend_only) {
      std::printf("  %-50s %11llu %11llu %11llu\n", ready_case_name(which), (unsigned long long)cases_[0][item],
                  (unsigned long long)cases_[1][item], (unsigned long long)cases_[kApri][item]);
    }
  }
}

}  // namespace tb

// called by the release probe bound into spt_ingress; a netlist build has no probe and never calls them
extern "C" void spt_ready_probe_attach() {
  if (tb::probe_sink) tb::probe_sink->set_probed();
}

extern "C" void spt_ready_levels(int ant_pop, int ant_discard, int chan_pop, int vec_pop, int record_done,
                                 int release_entry, int slot_avail, int apri_release) {
  if (!tb::probe_sink) return;
  tb::ReadyLevels levels;
  levels.ant_pop = uint32_t(ant_pop);
  levels.ant_discard = uint32_t(ant_discard);
  levels.chan_pop = uint32_t(chan_pop);
  levels.vec_pop = uint32_t(vec_pop);
  levels.record_done = uint32_t(record_done);
  levels.release_entry = uint32_t(release_entry);
  levels.slot_avail = uint32_t(slot_avail);
  levels.apri_release = uint32_t(apri_release);
  tb::probe_sink->set_levels(levels);
}
