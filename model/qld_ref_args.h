// =============================================================================
// qld_ref_args.h : command-line errors and number parsing of qld_ref
// =============================================================================
#pragma once

#include <algorithm>
#include <iterator>
#include <stdexcept>
#include <string>

namespace qld {

struct UsageError : std::runtime_error {
  using std::runtime_error::runtime_error;
};

inline const char* const kSenseNames[] = {"hard", "soft1", "soft2", "soft3"};

// The value of an option, given as --name=value or as the next word
inline std::string option_value(std::string& option, int argc, char** argv, int& i) {
  const size_t equals = option.find('=');
  if (equals != std::string::npos) {
    const std::string value = option.substr(equals + 1);
    option = option.substr(0, equals);
    return value;
  }
  if (i + 1 < argc) return argv[++i];
  throw UsageError(option + " needs a value");
}

// A whole number in C syntax, checked against its range
inline long parse_long(const std::string& option, const std::string& text, long low, long high) {
  size_t used = 0;
  long value = 0;
  try {
    value = std::stol(text, &used, 0);
  } catch (const std::exception&) {
    throw UsageError(option + ": bad number '" + text + "'");
  }
  if (used != text.size()) throw UsageError(option + ": bad number '" + text + "'");
  if (value < low || value > high) {
    throw UsageError(option + " must lie in " + std::to_string(low) + " to " + std::to_string(high));
  }
  return value;
}

inline double parse_rate(const std::string& text) {
  size_t used = 0;
  double value = 0.0;
  try {
    value = std::stod(text, &used);
  } catch (const std::exception&) {
    throw UsageError("--rber: bad number '" + text + "'");
  }
  if (used != text.size() || !(value >= 0.0 && value < 0.5)) throw UsageError("--rber must lie in 0 to 0.5");
  return value;
}

inline int parse_sense(const std::string& text) {
  const auto name = std::find(std::begin(kSenseNames), std::end(kSenseNames), text);
  if (name == std::end(kSenseNames)) throw UsageError("--sense takes hard, soft1, soft2 or soft3");
  return static_cast<int>(name - std::begin(kSenseNames));
}

}  // namespace qld
