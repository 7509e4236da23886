// Testbench cover points
#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

// A testbench cover point counts one event that the bench observed at the ports or in its
// reference, and only while the case that the test plan names for it runs. It is named
// bench.case.event. Every point is declared before the cases run, so that a point whose event
// never happened is still written, with a count of zero.
class KnCover {
 public:
  struct Point {
    uint32_t count = 0;
    std::string file;
    int line = 0;
  };

  static KnCover &get() {
    static KnCover cover;
    return cover;
  }

  // Declare the points of a bench, each as a case and an event
  void declare(const std::string &bench, const std::vector<std::vector<std::string>> &points,
               const char *file, int line) {
    bench_ = bench;
    for (const auto &point : points) {
      for (size_t index = 1; index < point.size(); index++) {
        Point &entry = points_[point[0] + "." + point[index]];
        entry.file = file;
        entry.line = line;
      }
    }
  }

  // Name the case that runs from now on
  void begin_case(const std::string &name) { case_ = name; }
  const std::string &current_case() const { return case_; }

  // Count an event of the running case, if the case declares it, and of the case "any", whose
  // points count over every case of the bench
  void hit(const std::string &event, uint32_t times = 1) {
    const auto found = points_.find(case_ + "." + event);
    if (found != points_.end()) found->second.count += times;
    const auto any = points_.find("any." + event);
    if (any != points_.end()) any->second.count += times;
  }

  const std::string &bench() const { return bench_; }
  std::map<std::string, Point> &points() { return points_; }

 private:
  std::string bench_;
  std::string case_;
  std::map<std::string, Point> points_;
};

#define KN_COVER_DECLARE(bench, ...) KnCover::get().declare(bench, __VA_ARGS__, __FILE__, __LINE__)

inline void kn_cover_case(const std::string &name) { KnCover::get().begin_case(name); }
inline void kn_cover(const std::string &event, uint32_t times = 1) { KnCover::get().hit(event, times); }
