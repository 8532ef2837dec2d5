// =============================================================================
// qld_ref_args.h : command-line errors and number parsing of qld_ref
// =============================================================================
#pragma once

#include <stdexcept>
#include <string>

namespace qld {

struct UsageError : std::runtime_error {
  using std::runtime_error::runtime_error;
};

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

}  // namespace qld
