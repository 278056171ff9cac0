#include "model_port.h"

#include "spt_job_model.h"
#include "spt_model.h"

namespace tb {

namespace {

int16_t code16(int64_t value) {
  int64_t rounded = spt::rnd(value, 4);
  return int16_t(spt::sat(rounded, 16));
}

uint32_t pair(int16_t re, int16_t im) { return uint32_t(uint16_t(re)) | (uint32_t(uint16_t(im)) << 16); }

}  // namespace

spt::Descriptor model_descriptor(const Descriptor& desc) {
  spt::Descriptor out;
  out.elems = desc.elems;
  out.group = desc.group;
  out.layers = desc.layers;
  for (int layer = 0; layer < spt::kMaxLayers; ++layer) out.qam[size_t(layer)] = layer_qam(desc.qam, layer);
  out.nvar = desc.nvar;
  out.list = desc.list;
  out.sparse = desc.sparse;
  out.budget = desc.budget;
  out.apri = (desc.flags & kDescFlagApri) != 0;
  return out;
}

struct ModelPort::Impl {
  explicit Impl(bool reduced) : model(reduced) {}
  spt::JobModel model;
};

ModelPort::ModelPort(bool reduced) : impl_(std::make_unique<Impl>(reduced)), reduced_(reduced) {}

ModelPort::~ModelPort() = default;

void ModelPort::reset() { impl_ = std::make_unique<Impl>(reduced_); }

void ModelPort::begin_reset(int tenant, bool keep_head) { impl_->model.begin_reset(tenant, keep_head); }

void ModelPort::end_reset(int tenant) { impl_->model.end_reset(tenant); }

void ModelPort::set_enabled(int tenant, bool enabled) { impl_->model.set_enabled(tenant, enabled); }

SubmitOutcome ModelPort::submit(int tenant, const Descriptor& desc, const Snapshot& snapshot) {
  spt::SubmitResult result =
      impl_->model.submit(tenant, model_descriptor(desc), snapshot.clip, snapshot.threshold, snapshot.cap);
  return {result.ok, result.tag, result.fault};
}

void ModelPort::beat(Stream stream, int tenant, int tag, bool last, const uint32_t* words, bool tenant_ready) {
  switch (stream) {
    case Stream::antenna: impl_->model.ant_beat(tenant, tag, last, words, tenant_ready); break;
    case Stream::channel: impl_->model.chan_beat(tenant, tag, last, words, tenant_ready); break;
    case Stream::frontend: impl_->model.fe_beat(tenant, tag, last, words, tenant_ready); break;
    case Stream::apri: impl_->model.apri_beat(tenant, tag, last, words, tenant_ready); break;
  }
}

bool ModelPort::pop_expected(int tenant, Expected& out) {
  if (impl_->model.expected(tenant).empty()) return false;
  spt::ExpectedElement element = impl_->model.pop_expected(tenant);
  out.tag = element.tag;
  out.last_of_job = element.last_of_job;
  out.exhausted = element.exhausted;
  out.nodes = element.nodes;
  out.bytes.clear();
  for (int byte : element.bytes) out.bytes.push_back(uint8_t(byte));
  return true;
}

// node counts of the elements still to come out, in output order
std::vector<uint32_t> ModelPort::expected_nodes(int tenant) const {
  std::vector<uint32_t> nodes;
  for (const auto& element : impl_->model.expected(tenant)) nodes.push_back(element.nodes);
  return nodes;
}

std::vector<JobFault> ModelPort::take_faults() {
  std::vector<JobFault> faults;
  for (int tenant = 0; tenant < spt::JobModel::kTenants; ++tenant) {
    auto& queue = impl_->model.faults(tenant);
    for (const auto& event : queue) faults.push_back({tenant, event.tag, event.code});
    queue.clear();
  }
  return faults;
}

std::vector<JobDone> ModelPort::take_completions(int tenant) {
  std::vector<JobDone> done;
  auto& queue = impl_->model.completions(tenant);
  for (const auto& completion : queue) done.push_back({completion.tag, completion.fault, completion.accepted});
  queue.clear();
  return done;
}

Counters ModelPort::counters(int tenant) const {
  const spt::TenantCounters& source = impl_->model.counters(tenant);
  Counters out;
  out.elems_in = source.elems_in;
  out.elems_out = source.elems_out;
  out.nodes = uint32_t(source.nodes);
  out.exhausted = source.exhausted;
  out.faults = source.faults;
  out.dropped = source.dropped;
  out.refused = source.refused;
  out.apri_in = source.apri_in;
  out.apri_dropped = source.apri_dropped;
  return out;
}

std::vector<Words8> frontend_group(const Descriptor& desc, const std::vector<Cplx16>& channel,
                                   const std::vector<std::vector<Cplx16>>& received, uint32_t first,
                                   uint32_t count) {
  int layers = int(desc.layers);
  spt::Channel h{};
  for (int column = 0; column < layers; ++column) {
    for (int row = 0; row < spt::kPorts; ++row) {
      const Cplx16& entry = channel[size_t(column) * spt::kPorts + size_t(row)];
      h[size_t(row)][size_t(column)] = spt::Cplx{entry[0], entry[1]};
    }
  }
  spt::JobConst job = spt::job_constants(model_descriptor(desc), 64, 8, 0xFFFFF);
  spt::QrdResult qr = spt::qrd_group(h, layers, job.sigma);

  std::vector<Words8> beats;
  Words8 header{};
  for (int k = 0; k < layers; ++k) header[0] |= uint32_t(qr.perm[size_t(k)] & 7) << (3 * k);
  header[1] = desc.nvar & 0x0FFFFFFFu;
  beats.push_back(header);
  for (int k = 0; k < layers; ++k) {
    Words8 row{};
    for (int j = k; j < layers; ++j) {
      const spt::Cplx& entry = qr.r[size_t(k)][size_t(j)];
      row[size_t(j)] = pair(code16(entry.re), j == k ? 0 : code16(entry.im));
    }
    beats.push_back(row);
  }
  for (uint32_t element = first; element < first + count; ++element) {
    spt::Received y{};
    for (int port = 0; port < spt::kPorts; ++port) {
      const Cplx16& sample = received[element][size_t(port)];
      y[size_t(port)] = spt::Cplx{sample[0], sample[1]};
    }
    auto ybar = spt::rotate(qr, y);
    Words8 vector{};
    for (int k = 0; k < layers; ++k) {
      vector[size_t(k)] = pair(code16(ybar[size_t(k)].re), code16(ybar[size_t(k)].im));
    }
    beats.push_back(vector);
  }
  return beats;
}

}  // namespace tb
