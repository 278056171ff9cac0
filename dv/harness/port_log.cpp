#include "port_log.h"

#include <cinttypes>
#include <sstream>
#include <string>

#if defined(SPT_VARIANT_reduced)
#include "Vspt_top_reduced.h"
#else
#include "Vspt_top_array.h"
#endif

namespace tb {

namespace {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "%" PRIx64, value);
  return text;
}

template <typename Wide>
std::string hex_words(const Wide& words, int count) {
  std::string text;
  for (int word = count - 1; word >= 0; --word) {
    char part[12];
    std::snprintf(part, sizeof part, "%08x", unsigned(words[word]));
    text += part;
  }
  return text;
}

std::vector<std::string> split(const std::string& line) {
  std::vector<std::string> words;
  std::istringstream stream(line);
  std::string word;
  while (stream >> word) words.push_back(word);
  return words;
}

// field order of the record; a payload names the field of its VALID
constexpr int kAlways = -1;

enum : int {
  kAwready,
  kWready,
  kBvalid,
  kBresp,
  kArready,
  kRvalid,
  kRdata,
  kRresp,
  kApriTready,
  kApriBits,
  kLlrTvalid,
  kLlrTdata,
  kLlrTkeep,
  kLlrTdest,
  kLlrTuser,
  kLlrTlast,
  kIrq,
  kElementTready,
  kElementBits,
  kChannelTready,
  kChannelBits,
};

}  // namespace

PortLog::PortLog(const std::string& write_path, const std::string& compare_path) {
  fields_ = {
      {"s_axil_awready", kAlways},
      {"s_axil_wready", kAlways},
      {"s_axil_bvalid", kAlways},
      {"s_axil_bresp", kBvalid},
      {"s_axil_arready", kAlways},
      {"s_axil_rvalid", kAlways},
      {"s_axil_rdata", kRvalid},
      {"s_axil_rresp", kRvalid},
      {"s_axis_apri_tready", kAlways},
      {"apri_tenant_ready", kAlways},
      {"m_axis_llr_tvalid", kAlways},
      {"m_axis_llr_tdata", kLlrTvalid},
      {"m_axis_llr_tkeep", kLlrTvalid},
      {"m_axis_llr_tdest", kLlrTvalid},
      {"m_axis_llr_tuser", kLlrTvalid},
      {"m_axis_llr_tlast", kLlrTvalid},
      {"irq", kAlways},
  };
#if defined(SPT_VARIANT_reduced)
  fields_.push_back({"s_axis_fe_tready", kAlways});
  fields_.push_back({"fe_tenant_ready", kAlways});
#else
  fields_.push_back({"s_axis_ant_tready", kAlways});
  fields_.push_back({"ant_tenant_ready", kAlways});
  fields_.push_back({"s_axis_chan_tready", kAlways});
  fields_.push_back({"chan_tenant_ready", kAlways});
#endif

  free_payload_counts_.assign(fields_.size(), 0);
  std::string header = "ports";
  for (const Field& field : fields_) header += std::string(" ") + field.name;
  if (!write_path.empty()) {
    out_ = std::fopen(write_path.c_str(), "w");
    if (!out_) {
      problem_ = "cannot write the port log " + write_path;
      return;
    }
    std::fprintf(out_, "%s\n", header.c_str());
  }
  if (!compare_path.empty()) {
    reference_.open(compare_path);
    if (!reference_) {
      problem_ = "cannot read the reference port log " + compare_path;
      return;
    }
    comparing_ = true;
    std::string first;
    std::getline(reference_, first);
    if (first != header) {
      problem_ = "the reference port log " + compare_path + " does not hold this build's ports";
      return;
    }
    read_record();
  }
}

PortLog::~PortLog() {
  if (out_) std::fclose(out_);
}

// next change record, or the end line that gives the reference run's last cycle
void PortLog::read_record() {
  have_next_ = false;
  std::string text;
  std::getline(reference_, text);
  std::vector<std::string> words = split(text);
  if (words.size() == 2 && words[0] == "end") {
    reference_ended_ = true;
    reference_end_ = std::stoull(words[1]);
    return;
  }
  if (words.size() != fields_.size() + 1) return;
  next_cycle_ = std::stoull(words[0]);
  next_values_.assign(words.begin() + 1, words.end());
  have_next_ = true;
}

std::string PortLog::cycle(const PortTop& top, uint64_t cycle) {
  if (!top.rst_n && !started_) return "";
  started_ = true;
  std::vector<std::string> values(fields_.size());
  values[kAwready] = hex(top.s_axil_awready);
  values[kWready] = hex(top.s_axil_wready);
  values[kBvalid] = hex(top.s_axil_bvalid);
  values[kBresp] = hex(top.s_axil_bresp);
  values[kArready] = hex(top.s_axil_arready);
  values[kRvalid] = hex(top.s_axil_rvalid);
  values[kRdata] = hex(top.s_axil_rdata);
  values[kRresp] = hex(top.s_axil_rresp);
  values[kApriTready] = hex(top.s_axis_apri_tready);
  values[kApriBits] = hex(top.apri_tenant_ready);
  values[kLlrTvalid] = hex(top.m_axis_llr_tvalid);
  values[kLlrTdata] = hex_words(top.m_axis_llr_tdata, 4);
  values[kLlrTkeep] = hex(top.m_axis_llr_tkeep);
  values[kLlrTdest] = hex(top.m_axis_llr_tdest);
  values[kLlrTuser] = hex(top.m_axis_llr_tuser);
  values[kLlrTlast] = hex(top.m_axis_llr_tlast);
  values[kIrq] = hex(top.irq);
#if defined(SPT_VARIANT_reduced)
  values[kElementTready] = hex(top.s_axis_fe_tready);
  values[kElementBits] = hex(top.fe_tenant_ready);
#else
  values[kElementTready] = hex(top.s_axis_ant_tready);
  values[kElementBits] = hex(top.ant_tenant_ready);
  values[kChannelTready] = hex(top.s_axis_chan_tready);
  values[kChannelBits] = hex(top.chan_tenant_ready);
#endif

  if (out_) {
    std::string line;
    for (const std::string& value : values) line += " " + value;
    if (line != last_line_) std::fprintf(out_, "%" PRIu64 "%s\n", cycle, line.c_str());
    last_line_ = line;
  }
  if (!comparing_ || diverged_ || !problem_.empty()) return "";
  return compare(cycle, values);
}

std::string PortLog::compare(uint64_t cycle, const std::vector<std::string>& values) {
  while (have_next_ && next_cycle_ <= cycle) {
    expected_ = next_values_;
    read_record();
  }
  if (expected_.empty()) {
    diverged_ = true;
    return "the reference run has no ports for cycle " + std::to_string(cycle) + ", its first cycle out of reset";
  }
  std::string message;
  bool free_payload = false;
  for (size_t index = 0; index < fields_.size(); ++index) {
    const Field& field = fields_[index];
    if (values[index] == expected_[index]) continue;
    if (field.valid >= 0 && (values[size_t(field.valid)] == "0" || expected_[size_t(field.valid)] == "0")) {
      free_payload = true;
      ++free_payload_counts_[index];
      continue;
    }
    message += std::string(message.empty() ? "" : ", ") + field.name + " expected " + expected_[index] + " seen " +
               values[index];
  }
  free_payload_cycles_ += free_payload;
  ++compared_;
  if (message.empty()) return "";
  diverged_ = true;
  return "first port difference from the reference run at cycle " + std::to_string(cycle) + ": " + message;
}

std::string PortLog::finish(uint64_t cycle) {
  if (out_) {
    std::fprintf(out_, "end %" PRIu64 "\n", cycle);
    std::fflush(out_);
  }
  if (!comparing_) return "";
  while (have_next_) read_record();
  std::string payloads;
  for (size_t index = 0; index < fields_.size(); ++index) {
    if (!free_payload_counts_[index]) continue;
    payloads += std::string(payloads.empty() ? " (" : ", ") + fields_[index].name + " " +
                std::to_string(free_payload_counts_[index]);
  }
  if (!payloads.empty()) payloads += ")";
  std::printf("port log: %" PRIu64 " cycles compared, %" PRIu64 " with a payload that differs while its VALID is low%s\n",
              compared_, free_payload_cycles_, payloads.c_str());
  if (!reference_ended_) return "the reference port log has no end line";
  if (reference_end_ != cycle) {
    return "the reference run ended at cycle " + std::to_string(reference_end_) + " and this run at cycle " +
           std::to_string(cycle);
  }
  if (!compared_) return "no cycle was compared with the reference run";
  return "";
}

}  // namespace tb
