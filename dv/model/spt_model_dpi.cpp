#include "spt_model_dpi.h"

#include <algorithm>

#include "spt_model.h"

namespace {

spt::Cplx code_pair(uint32_t word) {
  return spt::Cplx{static_cast<int16_t>(word & 0xffff), static_cast<int16_t>(word >> 16)};
}

uint32_t pack_pair(const spt::Cplx& value) {
  return (static_cast<uint32_t>(value.im) & 0xffff) << 16 | (static_cast<uint32_t>(value.re) & 0xffff);
}

spt::Descriptor descriptor(int elems, int group, int layers, int qam_word, int nvar, int list, int sparse,
                           int budget) {
  spt::Descriptor desc;
  desc.elems = static_cast<uint32_t>(elems) & 0xffff;
  desc.group = static_cast<uint32_t>(group) & 0xffff;
  desc.layers = static_cast<uint32_t>(layers) & 0xf;
  for (int l = 0; l < spt::kMaxLayers; ++l) desc.qam[l] = (qam_word >> (2 * l)) & 3;
  desc.nvar = static_cast<uint32_t>(nvar) & 0xfffffff;
  desc.list = static_cast<uint32_t>(list) & 0x1f;
  desc.sparse = static_cast<uint32_t>(sparse) & 0x1f;
  desc.budget = static_cast<uint32_t>(budget) & 0xfffff;
  return desc;
}

std::vector<spt::Word> read_words(const uint32_t* words, int count) {
  std::vector<spt::Word> record(count);
  for (int w = 0; w < count; ++w) std::copy(words + 8 * w, words + 8 * w + 8, record[w].begin());
  return record;
}

// the record must fit the words given, a flagged one with its a-priori words
int search_words(const uint32_t* words, int count, int* llr, int* posterior, int* bytes, int* exhausted, int* nodes) {
  const spt::LoadRecord load = spt::parse_load(read_words(words, count));
  if (load.slot.layers < 1 || load.slot.layers > spt::kMaxLayers || load.slot.list < 1 ||
      load.slot.list > spt::kMaxList || spt::elem_load_words(load.slot.layers, load.slot.apri) > count)
    return 1;

  const spt::ElementResult result = spt::search_element(load);
  std::fill(llr, llr + spt::kMaxBits, 0);
  std::fill(posterior, posterior + spt::kMaxBits, 0);
  std::copy(result.llr.begin(), result.llr.end(), llr);
  std::copy(result.posterior.begin(), result.posterior.end(), posterior);
  *bytes = static_cast<int>(result.llr.size());
  *exhausted = result.exhausted ? 1 : 0;
  *nodes = static_cast<int>(result.nodes);
  return 0;
}

}  // namespace

extern "C" {

void spt_model_job(int elems, int group, int layers, int qam_word, int nvar, int list, int sparse, int budget, int clip,
                   int threshold, int budget_cap, int* fault, int* budget_eff, int* sigma, int* inv_mant,
                   int* inv_shift, long long* clip_radius, long long* thr_radius) {
  const spt::Descriptor desc = descriptor(elems, group, layers, qam_word, nvar, list, sparse, budget);
  const spt::JobConst job = spt::job_constants(desc, clip & 0x7f, threshold & 0x7f,
                                               static_cast<uint32_t>(budget_cap) & 0xfffff);
  *fault = job.fault;
  *budget_eff = static_cast<int>(job.budget_eff);
  *sigma = static_cast<int>(job.sigma);
  *inv_mant = static_cast<int>(job.inv_mant);
  *inv_shift = job.inv_shift;
  *clip_radius = static_cast<long long>(job.clip_radius);
  *thr_radius = static_cast<long long>(job.thr_radius);
}

void spt_model_qrd_group(int layers, int qam_word, int nvar, int tag, int list, int sparse, int budget, int clip,
                         int threshold, const uint32_t* chan, int* perm, uint32_t* q, int* r, uint32_t* slot,
                         int* slot_words) {
  const int n = std::min(std::max(layers, 1), spt::kMaxLayers);
  const spt::Descriptor desc = descriptor(1, 96, n, qam_word, nvar, list, sparse, budget);
  const spt::JobConst job = spt::job_constants(desc, clip & 0x7f, threshold & 0x7f, (1u << 20) - 1);

  spt::Channel h{};
  for (int j = 0; j < n; ++j) {
    for (int i = 0; i < spt::kPorts; ++i) h[i][j] = code_pair(chan[64 * j + i]);
  }
  const spt::QrdResult qr = spt::qrd_group(h, n, job.sigma);
  const spt::SlotRecord record = spt::slot_record(job, tag, qr);
  const std::vector<spt::Word> words = spt::pack_slot(record);

  std::fill(perm, perm + spt::kMaxLayers, 0);
  std::fill(q, q + spt::kMaxLayers * spt::kPorts, 0u);
  std::fill(r, r + 2 * spt::kMaxLayers * spt::kMaxLayers, 0);
  std::fill(slot, slot + spt::kMaxSlotWords * spt::kWordInts, 0u);
  for (int k = 0; k < n; ++k) {
    perm[k] = qr.perm[k];
    for (int i = 0; i < spt::kPorts; ++i) q[64 * k + i] = pack_pair(qr.q[k][i]);
    for (int m = k; m < n; ++m) {
      r[2 * (8 * k + m)] = static_cast<int>(qr.r[k][m].re);
      r[2 * (8 * k + m) + 1] = static_cast<int>(qr.r[k][m].im);
    }
  }
  for (size_t w = 0; w < words.size(); ++w) std::copy(words[w].begin(), words[w].end(), slot + 8 * w);
  *slot_words = static_cast<int>(words.size());
}

void spt_model_rotate(int layers, const uint32_t* q, const uint32_t* y, int* ybar) {
  const int n = std::min(std::max(layers, 1), spt::kMaxLayers);
  spt::QrdResult qr;
  qr.layers = n;
  for (int k = 0; k < n; ++k) {
    for (int i = 0; i < spt::kPorts; ++i) qr.q[k][i] = code_pair(q[64 * k + i]);
  }
  spt::Received received{};
  for (int i = 0; i < spt::kPorts; ++i) received[i] = code_pair(y[i]);
  const std::array<spt::Cplx, spt::kMaxLayers> result = spt::rotate(qr, received);
  std::fill(ybar, ybar + 2 * spt::kMaxLayers, 0);
  for (int k = 0; k < n; ++k) {
    ybar[2 * k] = static_cast<int>(result[k].re);
    ybar[2 * k + 1] = static_cast<int>(result[k].im);
  }
}

int spt_model_element(const uint32_t* words, int* llr, int* bytes, int* exhausted, int* nodes) {
  int posterior[spt::kMaxBits];
  return search_words(words, spt::kMaxLoadWords, llr, posterior, bytes, exhausted, nodes);
}

int spt_model_set_apri(const uint32_t* words, int flagged, const int* apri, uint32_t* out, int* word_count) {
  std::fill(out, out + spt::kMaxElemLoadWords * spt::kWordInts, 0u);
  *word_count = 0;
  spt::LoadRecord load = spt::parse_load(read_words(words, spt::kMaxElemLoadWords));
  if (load.slot.layers < 1 || load.slot.layers > spt::kMaxLayers) return 1;

  spt::ApriBytes stream{};
  for (int i = 0; i < spt::kMaxBits; ++i) stream[i] = static_cast<int8_t>(apri[i] & 0xff);
  load.apri = spt::ApriBytes{};
  load.slot.apri = false;
  if (flagged) spt::set_apri(load, stream);
  const std::vector<spt::Word> record = spt::pack_load(load);
  for (size_t w = 0; w < record.size(); ++w) std::copy(record[w].begin(), record[w].end(), out + 8 * w);
  *word_count = static_cast<int>(record.size());
  return 0;
}

int spt_model_search(const uint32_t* words, int* llr, int* posterior, int* bytes, int* exhausted, int* nodes) {
  return search_words(words, spt::kMaxElemLoadWords, llr, posterior, bytes, exhausted, nodes);
}

}  // extern "C"
