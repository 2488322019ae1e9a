// Scenario file reader

#ifndef BW_SCENARIO_H
#define BW_SCENARIO_H

#include <map>
#include <string>
#include <vector>

namespace bw {

// A scenario is a list of "key = value ..." lines, and a key may repeat.
class Scenario {
 public:
  bool load(const std::string &path);
  void set(const std::string &key, const std::string &value);
  void add(const std::string &key, const std::string &value);
  std::string text_form() const;

  bool has(const std::string &key) const { return entries_.count(key) != 0; }
  const std::vector<std::vector<std::string>> &all(const std::string &key) const;
  std::vector<std::string> words(const std::string &key) const;

  long long integer(const std::string &key, long long fallback) const;
  double real(const std::string &key, double fallback) const;
  std::string text(const std::string &key, const std::string &fallback) const;

  const std::string &path() const { return path_; }

 private:
  std::map<std::string, std::vector<std::vector<std::string>>> entries_;
  std::string path_;
};

long long parse_integer(const std::string &word);
double parse_real(const std::string &word);

}  // namespace bw

#endif
