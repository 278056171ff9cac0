#pragma once

#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

class Vspt_top_reduced;

namespace tb {

// ports of every cycle and the model's beats of a reduced-build run, for dv/netlist/tb_netlist_replay.sv
class Recorder {
 public:
  explicit Recorder(const std::string& prefix);
  ~Recorder();
  bool open() const { return cycles_ && beats_; }
  void cycle(const Vspt_top_reduced& top);
  void element(int tenant, uint32_t user, const std::vector<uint8_t>& bytes);

 private:
  std::FILE* cycles_ = nullptr;
  std::FILE* beats_ = nullptr;
};

}  // namespace tb
