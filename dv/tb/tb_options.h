// Test arguments of the form --key=value
#pragma once

#include <cstdint>
#include <cstdlib>
#include <map>
#include <string>
#include <vector>

namespace tb {

class Options {
 public:
  void parse(int argc, char** argv) {
    for (int i = 1; i < argc; i++) {
      std::string arg = argv[i];
      if (arg.rfind("+verilator", 0) == 0) continue;
      if (arg.rfind("--", 0) != 0) {
        bad.push_back(arg);
        continue;
      }
      size_t eq = arg.find('=');
      if (eq == std::string::npos)
        values_[arg.substr(2)] = "1";
      else
        values_[arg.substr(2, eq - 2)] = arg.substr(eq + 1);
    }
  }
  bool has(const std::string& key) const { return values_.count(key) > 0; }
  std::string str(const std::string& key, const std::string& fallback) const {
    used_[key] = true;
    auto it = values_.find(key);
    return it == values_.end() ? fallback : it->second;
  }
  int64_t num(const std::string& key, int64_t fallback) const {
    used_[key] = true;
    auto it = values_.find(key);
    return it == values_.end() ? fallback : std::strtoll(it->second.c_str(), nullptr, 0);
  }
  double real(const std::string& key, double fallback) const {
    used_[key] = true;
    auto it = values_.find(key);
    return it == values_.end() ? fallback : std::strtod(it->second.c_str(), nullptr);
  }
  std::vector<int64_t> list(const std::string& key) const {
    used_[key] = true;
    std::vector<int64_t> out;
    auto it = values_.find(key);
    if (it == values_.end()) return out;
    const char* p = it->second.c_str();
    while (*p) {
      char* end;
      out.push_back(std::strtoll(p, &end, 0));
      p = *end ? end + 1 : end;
    }
    return out;
  }
  // Arguments no test read, so that a misspelt option fails the run
  std::vector<std::string> unused() const {
    std::vector<std::string> out;
    for (auto& [key, value] : values_)
      if (!used_.count(key)) out.push_back(key);
    return out;
  }
  std::vector<std::string> bad;

 private:
  std::map<std::string, std::string> values_;
  mutable std::map<std::string, bool> used_;
};

}  // namespace tb
