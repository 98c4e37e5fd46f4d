// Error log and message formatting

#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <string>

namespace tb {

inline std::string fmt(const char* format, ...) __attribute__((format(printf, 1, 2)));

inline std::string fmt(const char* format, ...) {
  char buffer[1024];
  va_list args;
  va_start(args, format);
  vsnprintf(buffer, sizeof buffer, format, args);
  va_end(args);
  return buffer;
}

class Log {
 public:
  static constexpr int kPrintLimit = 40;

  void set_cycle(uint64_t cycle) { cycle_ = cycle; }
  uint64_t cycle() const { return cycle_; }

  void error(const std::string& message) {
    if (errors_ == 0) {
      first_ = message;
    }
    ++errors_;
    if (errors_ <= kPrintLimit) {
      std::printf("[%9llu] ERROR %s\n", static_cast<unsigned long long>(cycle_), message.c_str());
    } else if (errors_ == kPrintLimit + 1) {
      std::printf("[%9llu] ERROR further errors are counted, not printed\n",
                  static_cast<unsigned long long>(cycle_));
    }
    std::fflush(stdout);
  }

  void info(const std::string& message) const {
    std::printf("[%9llu] %s\n", static_cast<unsigned long long>(cycle_), message.c_str());
    std::fflush(stdout);
  }

  int errors() const { return errors_; }
  const std::string& first() const { return first_; }

 private:
  uint64_t cycle_ = 0;
  int errors_ = 0;
  std::string first_;
};

}  // namespace tb
