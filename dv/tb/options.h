#pragma once

#include <cstdio>
#include <cstdlib>
#include <map>
#include <set>
#include <string>

namespace mv {

class Options {
 public:
  void set(const std::string& key, const std::string& value) { values_[key] = value; }

  double number(const std::string& key, double fallback) {
    used_.insert(key);
    auto found = values_.find(key);
    return found == values_.end() ? fallback : std::atof(found->second.c_str());
  }
  int integer(const std::string& key, int fallback) { return static_cast<int>(number(key, fallback)); }
  std::string text(const std::string& key, const std::string& fallback) {
    used_.insert(key);
    auto found = values_.find(key);
    return found == values_.end() ? fallback : found->second;
  }

  // an option nobody reads is a typo in the case table
  bool all_used() const {
    bool ok = true;
    for (const auto& entry : values_)
      if (!used_.count(entry.first)) {
        std::printf("ERROR option %s is not used by this test\n", entry.first.c_str());
        ok = false;
      }
    return ok;
  }

 private:
  std::map<std::string, std::string> values_;
  std::set<std::string> used_;
};

}  // namespace mv
