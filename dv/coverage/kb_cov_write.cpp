#include <unistd.h>

#include <atomic>
#include <cstdio>
#include <cstdlib>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// Called from the final block of the bound kb_cov_dump, before the model is
// deleted, because the coverage counters live inside the model.
extern "C" void kb_cov_write() {
  static std::atomic<int> sequence{0};
  const char* folder = std::getenv("KB_COVERAGE_DIR");
  if (folder == nullptr || *folder == '\0') {
    std::fprintf(stderr, "kb_cov_write: KB_COVERAGE_DIR is not set, coverage not written\n");
    return;
  }
  const VerilatedScope* scope = static_cast<const VerilatedScope*>(svGetScope());
  const std::string name = std::string(folder) + "/cov." + std::to_string(getpid()) + "." +
                           std::to_string(sequence++) + ".dat";
  scope->contextp()->coveragep()->write(name);
}
