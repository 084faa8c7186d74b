// Coordinator reference beside a platform
#pragma once

#include <cstdint>

#include "share_coord_ref.h"
#include "sockets.h"

namespace wk {

// Steps the coordinator reference at every edge of socket 0 and folds its findings into the verdict
class ShareCoordCheck {
 public:
  explicit ShareCoordCheck(Platform& p);

  ShareCoordRef ref;
  bool bound() const { return bound_; }
  // Reads SOCK_TARGET, SOCK_C, SHARE_SUM and SHARE_HELD_P at socket 0 against the reference; returns differences
  int compare_registers(bool targets);
  void finish();

 private:
  void edge();

  Platform& p_;
  bool bound_ = false;
  const uint8_t* grant_valid_ = nullptr;
  const uint64_t* grant_ = nullptr;
  const uint8_t* left_ = nullptr;
  const uint8_t* reclaimed_ = nullptr;
  const uint8_t* mismatch_ = nullptr;
  bool was_running_ = false;
  uint64_t start_cycle_ = 0;
  int64_t time_ = -1;
  bool finished_ = false;
};

}  // namespace wk
