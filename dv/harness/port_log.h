#pragma once

#include <cstdint>
#include <cstdio>
#include <fstream>
#include <string>
#include <vector>

#if defined(SPT_VARIANT_reduced)
class Vspt_top_reduced;
#else
class Vspt_top_array;
#endif

namespace tb {

#if defined(SPT_VARIANT_reduced)
using PortTop = Vspt_top_reduced;
#else
using PortTop = Vspt_top_array;
#endif

// Output ports of every cycle from the first with rst_n high, written by one run and compared by
// a run of the same test under another initial-value seed. A payload is compared only while its
// VALID is high, because AXI leaves it free otherwise and datapath flops have no reset.
class PortLog {
 public:
  PortLog(const std::string& write_path, const std::string& compare_path);
  ~PortLog();
  const std::string& problem() const { return problem_; }
  // the first difference from the reference run, once, otherwise empty
  std::string cycle(const PortTop& top, uint64_t cycle);
  std::string finish(uint64_t cycle);

 private:
  struct Field {
    const char* name;
    int valid;
  };

  void read_record();
  std::string compare(uint64_t cycle, const std::vector<std::string>& values);

  std::vector<Field> fields_;
  std::FILE* out_ = nullptr;
  std::ifstream reference_;
  bool comparing_ = false;
  std::string problem_;
  std::string last_line_;
  bool started_ = false;
  bool diverged_ = false;
  uint64_t compared_ = 0;
  uint64_t free_payload_cycles_ = 0;
  std::vector<uint64_t> free_payload_counts_;

  std::vector<std::string> expected_;
  bool have_next_ = false;
  uint64_t next_cycle_ = 0;
  std::vector<std::string> next_values_;
  bool reference_ended_ = false;
  uint64_t reference_end_ = 0;
};

}  // namespace tb
