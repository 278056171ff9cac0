#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <utility>

#include "bench.h"

namespace tb {

// run end and job outcomes
int finish(Bench& bench, const std::string& title);
void expect_whole(Bench& bench, const Job& job, const std::string& what);
void expect_close(Bench& bench, const Job& job, int code, uint32_t accepted, const std::string& what);
void expect_change(Bench& bench, uint32_t before, uint32_t after, uint32_t change, const std::string& what);

// throughput and isolation
int check_throughput(Bench& bench, uint32_t mask);
std::pair<uint64_t, uint64_t> backlogged_span(Bench& bench, uint32_t mask);
double worst_share(Bench& bench, uint32_t others, uint32_t enabled, uint64_t start, uint64_t stop);
std::array<double, kTenants> mean_latency(Bench& bench);
int judge_isolation(Bench& bench, double worst, uint32_t others, const std::array<double, kTenants>& idle,
                    const std::array<double, kTenants>& busy);
double hog_rob_full(Bench& bench, int hog, uint64_t start, uint64_t stop);

// vector reads that the store checker counts
std::array<uint64_t, 2> vector_reads(int tenant, int wait);

}  // namespace tb
