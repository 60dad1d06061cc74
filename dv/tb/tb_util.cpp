// =============================================================================
// tb_util.cpp : case files and plusargs
// =============================================================================
#include "tb_util.h"

#include <cstdlib>
#include <cstring>
#include <fstream>
#include <sstream>

namespace tb {

bool CaseFile::load(const std::string& path) {
  std::ifstream file(path);
  if (!file) return false;
  path_ = path;

  std::string line;
  while (std::getline(file, line)) {
    size_t hash = line.find('#');
    if (hash != std::string::npos) line.resize(hash);
    std::istringstream fields(line);
    std::string        key;
    if (!(fields >> key)) continue;
    std::string rest;
    std::getline(fields >> std::ws, rest);
    while (!rest.empty() && (rest.back() == ' ' || rest.back() == '\t' || rest.back() == '\r'))
      rest.pop_back();
    values_[key] = rest;
  }
  return true;
}

std::string CaseFile::text(const std::string& key, const std::string& fallback) const {
  auto found = values_.find(key);
  return found == values_.end() ? fallback : found->second;
}

int64_t CaseFile::number(const std::string& key, int64_t fallback) const {
  auto found = values_.find(key);
  if (found == values_.end()) return fallback;
  return std::strtoll(found->second.c_str(), nullptr, 0);
}

double CaseFile::real(const std::string& key, double fallback) const {
  auto found = values_.find(key);
  if (found == values_.end()) return fallback;
  return std::strtod(found->second.c_str(), nullptr);
}

std::vector<double> CaseFile::list(const std::string& key) const {
  // strtod, unlike the stream operator, also reads hexadecimal
  std::vector<double> result;
  std::istringstream  fields(text(key));
  std::string         token;
  while (fields >> token) result.push_back(std::strtod(token.c_str(), nullptr));
  return result;
}

std::string plusarg(int argc, char** argv, const std::string& name, const std::string& fallback) {
  std::string prefix = "+" + name + "=";
  for (int i = 1; i < argc; ++i)
    if (std::strncmp(argv[i], prefix.c_str(), prefix.size()) == 0) return argv[i] + prefix.size();
  return fallback;
}

bool has_plusarg(int argc, char** argv, const std::string& name) {
  std::string exact = "+" + name;
  std::string prefix = exact + "=";
  for (int i = 1; i < argc; ++i)
    if (exact == argv[i] || std::strncmp(argv[i], prefix.c_str(), prefix.size()) == 0) return true;
  return false;
}

}  // namespace tb
