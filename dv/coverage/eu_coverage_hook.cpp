#include <verilated.h>
#include <verilated_cov.h>

#include <sys/stat.h>
#include <unistd.h>

#include <cerrno>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <string>

extern "C" void __real__ZN13VerilatedSymsD2Ev(VerilatedSyms* syms);

namespace {

// COUNTS OF THIS PROCESS
std::map<std::string, uint64_t>& totals() {
  static auto* counts = new std::map<std::string, uint64_t>;  // never freed, outlives static models
  return *counts;
}

[[noreturn]] void fail(const std::string& what) {
  std::fprintf(stderr, "coverage: %s\n", what.c_str());
  std::abort();
}

std::string data_path(const char* suffix) {
  char exe[4096];
  const ssize_t length = readlink("/proc/self/exe", exe, sizeof(exe) - 1);
  if (length <= 0) fail("cannot find the program path");
  const std::string path(exe, size_t(length));
  const size_t slash = path.rfind('/');
  const std::string folder = path.substr(0, slash + 1) + "coverage";
  const std::string name = path.substr(slash + 1);
  return folder + "/" + name + "." + std::to_string(getpid()) + suffix;
}

bool read_points(const std::string& path) {
  std::ifstream in(path);
  if (!in) return false;
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    const size_t end = line.rfind("' ");
    if (line.compare(0, 3, "C '") != 0 || end == std::string::npos || end < 3) return false;
    totals()[line.substr(3, end - 3)] += std::stoull(line.substr(end + 2));
  }
  return true;
}

void write_totals(const std::string& path) {
  const std::string partial = path + ".tmp";
  std::ofstream out(partial);
  out << "# SystemC::Coverage-3\n";
  for (const auto& point : totals()) out << "C '" << point.first << "' " << point.second << "\n";
  out.close();
  if (!out || std::rename(partial.c_str(), path.c_str()) != 0) fail("cannot write " + path);
}

void collect(VerilatedContext* context) {
  const std::string path = data_path(".dat");
  const std::string folder = path.substr(0, path.rfind('/'));
  if (mkdir(folder.c_str(), 0777) != 0 && errno != EEXIST) fail("cannot create " + folder);

  // Drop the points once written, because they point into this model's counters
  const std::string snapshot = data_path(".part");
  context->coveragep()->write(snapshot);
  context->coveragep()->clear();
  if (!read_points(snapshot)) fail("cannot read " + snapshot);
  std::remove(snapshot.c_str());
  write_totals(path);
}

}  // namespace

// Every test program makes and drops a context per case, and the counters live
// in the model. The link wraps the base destructor of the symbol table, which
// still sees both, so each model adds its counts to the data file of its
// process (coverage/<program>.<pid>.dat beside the program) as it goes.
extern "C" void __wrap__ZN13VerilatedSymsD2Ev(VerilatedSyms* syms) {
  collect(syms->_vm_contextp__);
  __real__ZN13VerilatedSymsD2Ev(syms);
}
