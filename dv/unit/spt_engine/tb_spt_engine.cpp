#include <algorithm>
#include <cmath>
#include <cstdint>
#include <random>
#include <vector>

#include "../../model/spt_model.h"
#include "svdpi.h"

namespace {

enum Kind { kRayleigh = 0, kZeroVector = 1, kIdenticalColumns = 2, kWeakLayers = 3 };

// channel gain of the weak kind, whose layers sit near -2.5 dB at 30 dB
constexpr double kWeakGain = 0.003;

// a-priori bytes of a flagged element: all zero, uniform over the byte, small, the extreme
// values, or drawn from the sent bits like a decoder's output
enum ApriKind { kApriZero = 0, kApriUniform = 1, kApriSmall = 2, kApriExtreme = 3, kApriConsistent = 4 };

struct Element {
  std::vector<spt::Word> words;
  spt::ElementResult expected;
  int bits = 0;
};

std::mt19937_64 rng(1);
std::vector<Element> elements;

double gauss(double variance) {
  std::normal_distribution<double> dist(0.0, std::sqrt(variance));
  return dist(rng);
}

int16_t code(double value) {
  const double scaled = std::round(value * 2048.0);
  return static_cast<int16_t>(std::max(-32768.0, std::min(32767.0, scaled)));
}

// odd integer symbol of one real dimension, uniform over the constellation
int pam_level(int qam) {
  const int amax = spt::qam_amax(qam);
  std::uniform_int_distribution<int> pick(0, amax);
  return 2 * pick(rng) - amax;
}

int uniform(int low, int high) {
  std::uniform_int_distribution<int> pick(low, high);
  return pick(rng);
}

int8_t saturate_byte(double value) {
  const double rounded = value < 0 ? -std::floor(-value + 0.5) : std::floor(value + 0.5);
  return static_cast<int8_t>(std::max(-128.0, std::min(127.0, rounded)));
}

// stream-order a-priori bytes; the consistent kind centres each byte on its sent label, mean in LSBs
spt::ApriBytes draw_apri(int kind, const std::vector<int>& sent_bits, double mean) {
  static const int kExtremes[] = {-128, -127, -1, 0, 1, 127};
  spt::ApriBytes bytes{};
  for (size_t i = 0; i < sent_bits.size(); ++i) {
    switch (kind) {
      case kApriUniform: bytes[i] = static_cast<int8_t>(uniform(-128, 127)); break;
      case kApriSmall: bytes[i] = static_cast<int8_t>(uniform(-8, 8)); break;
      case kApriExtreme: bytes[i] = static_cast<int8_t>(kExtremes[uniform(0, 5)]); break;
      case kApriConsistent: {
        const double nats = mean / 4.0;
        const double llr = nats * (1 - 2 * sent_bits[i]) + gauss(2.0 * nats);
        bytes[i] = saturate_byte(4.0 * llr);
        break;
      }
      default: bytes[i] = 0; break;
    }
  }
  return bytes;
}

Element finish(const spt::LoadRecord& record) {
  Element element;
  element.words = spt::pack_load(record);
  element.expected = spt::search_element(record);
  element.bits = static_cast<int>(element.expected.llr.size());
  return element;
}

int keep(const Element& element) {
  elements.push_back(element);
  return static_cast<int>(elements.size()) - 1;
}

// one element's load record, with the labels of the sent symbols in output order
spt::LoadRecord make_record(int layers, int qam_field, int kind, double snr_db, int list, int sparse,
                            int budget, int clip, int threshold, int tenant, int rob, int tag, int index,
                            bool apri, std::vector<int>& sent_bits) {
  const int n = layers;
  spt::Descriptor desc;
  desc.elems = 1;
  desc.group = spt::min_group(n);
  desc.layers = n;
  for (int l = 0; l < spt::kMaxLayers; ++l) desc.qam[l] = (qam_field >> (2 * l)) & 3;
  const double noise = std::pow(10.0, -snr_db / 10.0);
  desc.nvar = static_cast<uint32_t>(std::max(1.0, std::round(noise * 2048.0 * 2048.0)));
  desc.list = list;
  desc.sparse = sparse;
  desc.budget = budget;
  desc.apri = apri;
  const spt::JobConst job = spt::job_constants(desc, clip, threshold, (1u << 20) - 1);

  // channel and received codes
  spt::Channel h{};
  spt::Received y{};
  for (int i = 0; i < spt::kPorts; ++i) {
    for (int j = 0; j < n; ++j) {
      const int source = (kind == kIdenticalColumns && j == 1) ? 0 : j;
      if (source != j) {
        h[i][j] = h[i][source];
        continue;
      }
      const double gain = kind == kWeakLayers ? kWeakGain : 1.0;
      h[i][j].re = code(gain * gauss(0.5 / n));
      h[i][j].im = code(gain * gauss(0.5 / n));
    }
  }
  std::vector<double> sym_re(n), sym_im(n);
  sent_bits.clear();
  for (int j = 0; j < n; ++j) {
    const int qam = desc.qam[j];
    const double scale = spt::qam_scale(qam) / 65536.0;
    const int level_re = pam_level(qam);
    const int level_im = pam_level(qam);
    sym_re[j] = level_re * scale;
    sym_im[j] = level_im * scale;
    for (int b = 0; b < spt::qam_bits(qam); ++b) {
      sent_bits.push_back(spt::label(qam, b >> 1, (b & 1) ? level_im : level_re));
    }
  }
  for (int i = 0; i < spt::kPorts; ++i) {
    double re = 0.0;
    double im = 0.0;
    for (int j = 0; j < n; ++j) {
      const double hr = h[i][j].re / 2048.0;
      const double hi = h[i][j].im / 2048.0;
      re += hr * sym_re[j] - hi * sym_im[j];
      im += hr * sym_im[j] + hi * sym_re[j];
    }
    re += gauss(noise / 2);
    im += gauss(noise / 2);
    if (kind == kZeroVector) {
      re = 0.0;
      im = 0.0;
    }
    y[i].re = code(re);
    y[i].im = code(im);
  }

  const spt::QrdResult qr = spt::qrd_group(h, n, job.sigma);
  spt::LoadRecord record;
  record.tenant = tenant & 3;
  record.elem_tag = tag & 0xff;
  record.index = index & 0xffff;
  record.last_of_job = (index & 1) != 0;
  record.rob = rob & 0xff;
  record.slot = spt::slot_record(job, tag, qr);
  record.ybar = spt::rotate(qr, y);
  return record;
}

}  // namespace

extern "C" void tb_seed(int seed) { rng.seed(static_cast<uint64_t>(seed)); }

// builds one element and its expected result; returns its handle
extern "C" int tb_make_element(int layers, int qam_field, int kind, double snr_db, int list, int sparse,
                               int budget, int clip, int threshold, int tenant, int rob, int tag,
                               int index) {
  std::vector<int> sent_bits;
  return keep(finish(make_record(layers, qam_field, kind, snr_db, list, sparse, budget, clip, threshold,
                                 tenant, rob, tag, index, false, sent_bits)));
}

// the same, as an element of a flagged job with a-priori bytes of the given kind
extern "C" int tb_make_flagged(int layers, int qam_field, int kind, double snr_db, int list, int sparse,
                               int budget, int clip, int threshold, int tenant, int rob, int tag,
                               int index, int apri_kind, double apri_mean) {
  std::vector<int> sent_bits;
  spt::LoadRecord record = make_record(layers, qam_field, kind, snr_db, list, sparse, budget, clip,
                                       threshold, tenant, rob, tag, index, true, sent_bits);
  spt::set_apri(record, draw_apri(apri_kind, sent_bits, apri_mean));
  return keep(finish(record));
}

// the same element with another budget, for cuts placed from its full node count
extern "C" int tb_rebudget(int handle, int budget) {
  spt::LoadRecord record = spt::parse_load(elements[handle].words);
  record.slot.budget = static_cast<uint32_t>(budget);
  return keep(finish(record));
}

extern "C" int tb_word_count(int handle) { return static_cast<int>(elements[handle].words.size()); }

extern "C" void tb_word(int handle, int word, svBitVecVal* data) {
  const spt::Word& w = elements[handle].words[word];
  for (int i = 0; i < spt::kWordInts; ++i) data[i] = w[i];
}

extern "C" int tb_bits(int handle) { return elements[handle].bits; }

extern "C" int tb_llr(int handle, int bit) { return elements[handle].expected.llr[bit] & 0xff; }

extern "C" int tb_exhausted(int handle) { return elements[handle].expected.exhausted ? 1 : 0; }

extern "C" int tb_nodes(int handle) { return static_cast<int>(elements[handle].expected.nodes); }

// the list phase ran to its end, so a cut budget ran out in a constrained search
extern "C" int tb_list_complete(int handle) { return elements[handle].expected.list_complete ? 1 : 0; }

// posterior of a bit past the clip level, so its byte is set by the extrinsic rule alone
extern "C" int tb_posterior_beyond_clip(int handle, int bit, int clip) {
  const int posterior = elements[handle].expected.posterior[bit];
  return posterior > clip || posterior < -clip ? 1 : 0;
}
