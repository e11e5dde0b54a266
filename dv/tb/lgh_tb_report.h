// ----------------------------------------------------------------------------
// lgh_tb_report.h
// Failure collection and random numbers
// ----------------------------------------------------------------------------

#pragma once

#include <cstdint>
#include <cstdio>
#include <random>
#include <sstream>
#include <string>
#include <vector>

namespace lgh {

class Report {
 public:
  void Fail(uint64_t cycle, const std::string& text) {
    failures_++;
    if (messages_.size() < kKeep) {
      std::ostringstream line;
      line << "FAIL cycle " << cycle << ": " << text;
      messages_.push_back(line.str());
      if (verbose_) std::fprintf(stderr, "%s\n", messages_.back().c_str());
    }
  }

  bool Ok() const { return failures_ == 0; }
  uint64_t Failures() const { return failures_; }
  const std::vector<std::string>& Messages() const { return messages_; }
  void SetVerbose(bool verbose) { verbose_ = verbose; }

 private:
  static constexpr size_t kKeep = 20;

  uint64_t                 failures_ = 0;
  std::vector<std::string> messages_;
  bool                     verbose_ = true;
};

class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}

  uint64_t Next() { return engine_(); }
  // Uniform in [low, high]
  uint64_t Range(uint64_t low, uint64_t high) {
    if (high <= low) return low;
    return low + engine_() % (high - low + 1);
  }
  bool Chance(double probability) {
    return std::uniform_real_distribution<double>(0.0, 1.0)(engine_) < probability;
  }
  template <typename T>
  const T& Pick(const std::vector<T>& items) {
    return items.at(Range(0, items.size() - 1));
  }

 private:
  std::mt19937_64 engine_;
};

inline std::string Hex(uint64_t value) {
  std::ostringstream text;
  text << "0x" << std::hex << value;
  return text.str();
}

}  // namespace lgh
