// Reference model binding
#pragma once

#if __has_include("../model/wk_model.h")
#include "../model/wk_model.h"
#define WK_HAVE_MODEL 1
#else
#include <cstdint>
#include <string>
#include <vector>

#include "ports.h"

namespace wk {

// Stand-in until the reference model is present; every scenario fails with it
class Model {
 public:
  explicit Model(uint64_t) {}
  void edge(const PortSample&) {}
  int errors() const { return 1; }
  const std::vector<std::string>& messages() const { return messages_; }

 private:
  std::vector<std::string> messages_{"the reference model is not compiled in"};
};

}  // namespace wk
#define WK_HAVE_MODEL 0
#endif
