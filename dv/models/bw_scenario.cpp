// Scenario file reader

#include "bw_scenario.h"

#include <cmath>
#include <fstream>
#include <sstream>

#include "bw_common.h"

namespace bw {

long long parse_integer(const std::string &word) {
  char *end = nullptr;
  const long long value = std::strtoll(word.c_str(), &end, 0);
  if (end == word.c_str() || *end != '\0') fatal("not an integer: '" + word + "'");
  return value;
}

double parse_real(const std::string &word) {
  if (word == "inf") return INFINITY;
  if (word == "-inf") return -INFINITY;
  char *end = nullptr;
  const double value = std::strtod(word.c_str(), &end);
  if (end == word.c_str() || *end != '\0') fatal("not a number: '" + word + "'");
  return value;
}

bool Scenario::load(const std::string &path) {
  std::ifstream file(path);
  if (!file) return false;
  path_ = path;
  std::string line;
  int number = 0;
  while (std::getline(file, line)) {
    ++number;
    const auto hash = line.find('#');
    if (hash != std::string::npos) line.erase(hash);
    const auto equals = line.find('=');
    if (equals == std::string::npos) {
      if (line.find_first_not_of(" \t\r") != std::string::npos)
        fatal(path + ":" + std::to_string(number) + ": expected 'key = value'");
      continue;
    }
    std::istringstream key_stream(line.substr(0, equals));
    std::string key;
    key_stream >> key;
    std::istringstream value_stream(line.substr(equals + 1));
    std::vector<std::string> values;
    std::string word;
    while (value_stream >> word) values.push_back(word);
    entries_[key].push_back(values);
  }
  return true;
}

// Override every earlier value of a key, used for plusargs
void Scenario::set(const std::string &key, const std::string &value) {
  std::istringstream value_stream(value);
  std::vector<std::string> values;
  std::string word;
  while (value_stream >> word) values.push_back(word);
  entries_[key] = {values};
}

// Append one more line of a key that may repeat
void Scenario::add(const std::string &key, const std::string &value) {
  std::istringstream value_stream(value);
  std::vector<std::string> values;
  std::string word;
  while (value_stream >> word) values.push_back(word);
  entries_[key].push_back(values);
}

// Every line in scenario-file form, keys in order, for a drawn scenario
std::string Scenario::text_form() const {
  std::string text;
  for (const auto &entry : entries_)
    for (const auto &values : entry.second) {
      text += entry.first + " =";
      for (const auto &word : values) text += " " + word;
      text += "\n";
    }
  return text;
}

const std::vector<std::vector<std::string>> &Scenario::all(const std::string &key) const {
  static const std::vector<std::vector<std::string>> empty;
  const auto found = entries_.find(key);
  return found == entries_.end() ? empty : found->second;
}

std::vector<std::string> Scenario::words(const std::string &key) const {
  const auto &lines = all(key);
  return lines.empty() ? std::vector<std::string>() : lines.back();
}

long long Scenario::integer(const std::string &key, long long fallback) const {
  const auto values = words(key);
  return values.empty() ? fallback : parse_integer(values[0]);
}

double Scenario::real(const std::string &key, double fallback) const {
  const auto values = words(key);
  return values.empty() ? fallback : parse_real(values[0]);
}

std::string Scenario::text(const std::string &key, const std::string &fallback) const {
  const auto values = words(key);
  return values.empty() ? fallback : values[0];
}

}  // namespace bw
