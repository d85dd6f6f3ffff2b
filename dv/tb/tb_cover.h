// Functional cover points, counted per run and merged by the runner
#pragma once

#include <cstdint>
#include <cstdio>
#include <map>
#include <string>

namespace tb {

class Cover {
 public:
  static Cover& get() {
    static Cover cover;
    return cover;
  }
  void hit(const std::string& point) { counts_[point]++; }
  bool write(const std::string& path) const {
    FILE* file = std::fopen(path.c_str(), "w");
    if (!file) return false;
    for (auto& [point, count] : counts_) std::fprintf(file, "%s %llu\n", point.c_str(), (unsigned long long)count);
    std::fclose(file);
    return true;
  }

 private:
  std::map<std::string, uint64_t> counts_;
};

inline void cover(const std::string& point) { Cover::get().hit(point); }

}  // namespace tb
