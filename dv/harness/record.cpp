#include "record.h"

#include <algorithm>
#include <initializer_list>

#if defined(SPT_VARIANT_reduced)
#include "Vspt_top_reduced.h"
#endif

namespace tb {

namespace {

void put_port(std::FILE* file, uint64_t value) { std::fprintf(file, " %llx", (unsigned long long)value); }

void put_ports(std::FILE* file, std::initializer_list<uint64_t> values) {
  for (uint64_t value : values) put_port(file, value);
}

}  // namespace

Recorder::Recorder(const std::string& prefix) {
  cycles_ = std::fopen((prefix + ".cycles").c_str(), "w");
  beats_ = std::fopen((prefix + ".beats").c_str(), "w");
}

Recorder::~Recorder() {
  if (cycles_) std::fclose(cycles_);
  if (beats_) std::fclose(beats_);
}

#if defined(SPT_VARIANT_reduced)
void Recorder::cycle(const Vspt_top_reduced& top) {
  std::fputc('c', cycles_);

  // inputs
  put_ports(cycles_, {top.rst_n, top.s_axil_awvalid, top.s_axil_awaddr, top.s_axil_wvalid, top.s_axil_wdata,
                      top.s_axil_bready, top.s_axil_arvalid, top.s_axil_araddr, top.s_axil_rready});
  std::fputc(' ', cycles_);
  for (int word = 7; word >= 0; --word) std::fprintf(cycles_, "%08x", top.s_axis_fe_tdata[word]);
  put_ports(cycles_, {top.s_axis_fe_tuser, top.s_axis_fe_tlast, top.s_axis_fe_tvalid});
  std::fputc(' ', cycles_);
  for (int word = 3; word >= 0; --word) std::fprintf(cycles_, "%08x", top.s_axis_apri_tdata[word]);
  put_ports(cycles_, {top.s_axis_apri_tkeep, top.s_axis_apri_tuser, top.s_axis_apri_tlast, top.s_axis_apri_tvalid,
                      top.m_axis_llr_tready, top.llr_tenant_ready});

  // outputs
  put_ports(cycles_, {top.s_axil_awready, top.s_axil_wready, top.s_axil_bvalid, top.s_axil_bresp,
                      top.s_axil_arready, top.s_axil_rvalid, top.s_axil_rdata, top.s_axil_rresp,
                      top.s_axis_fe_tready, top.fe_tenant_ready, top.s_axis_apri_tready, top.apri_tenant_ready});
  std::fputc(' ', cycles_);
  for (int word = 3; word >= 0; --word) std::fprintf(cycles_, "%08x", top.m_axis_llr_tdata[word]);
  put_ports(cycles_, {top.m_axis_llr_tkeep, top.m_axis_llr_tdest, top.m_axis_llr_tuser, top.m_axis_llr_tlast,
                      top.m_axis_llr_tvalid, top.irq});
  std::fputc('\n', cycles_);
}
#else
void Recorder::cycle(const Vspt_top_reduced&) {}
#endif

// one line a beat: tenant, TUSER, TKEEP, TLAST and TDATA with byte 0 lowest
void Recorder::element(int tenant, uint32_t user, const std::vector<uint8_t>& bytes) {
  for (size_t start = 0; start < bytes.size(); start += 16) {
    size_t held = std::min<size_t>(16, bytes.size() - start);
    uint32_t keep = held == 16 ? 0xFFFFu : (1u << held) - 1;
    std::fprintf(beats_, "b %x %x %x %d ", tenant, user, keep, int(start + 16 >= bytes.size()));
    for (size_t byte = 16; byte-- > 0;) std::fprintf(beats_, "%02x", byte < held ? bytes[start + byte] : 0);
    std::fputc('\n', beats_);
  }
}

}  // namespace tb
