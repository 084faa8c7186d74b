// Sharing register errors
#include <cstdio>
#include <string>

#include "scenario_util.h"

namespace {

using namespace wk;

struct Straps {
  uint8_t id = 0;
  uint8_t count = 0;
  bool strap = false;
};

// Reset values and field widths of the sharing region table
constexpr uint32_t kFloorReset = 1000;  // SHARE_FLOOR_RESET at its default
constexpr uint32_t kPlatformField = (1u << 25) - 1;
constexpr uint32_t kValueField = (1u << 22) - 1;

constexpr uint16_t kCtrl = 0x000;
constexpr uint16_t kPlatform = 0x004;
constexpr uint16_t kFloor = 0x008;
constexpr uint16_t kWeight = 0x00C;
constexpr uint16_t kEpoch = 0x010;
constexpr uint16_t kTimeout = 0x014;
constexpr uint16_t kRetry = 0x018;
constexpr uint16_t kLoss = 0x01C;
constexpr uint16_t kStraps = 0x020;

const uint16_t kSettings[] = {kCtrl, kPlatform, kFloor, kWeight, kEpoch, kTimeout, kRetry, kLoss, kStraps};
const uint16_t kLocked[] = {kFloor, kEpoch, kTimeout, kRetry, kLoss};

const char* register_name(uint16_t offset) {
  switch (offset) {
    case kCtrl: return "SHARE_CTRL";
    case kPlatform: return "SHARE_PLATFORM";
    case kFloor: return "SHARE_FLOOR";
    case kWeight: return "SHARE_WEIGHT";
    case kEpoch: return "SHARE_EPOCH";
    case kTimeout: return "SHARE_TIMEOUT";
    case kRetry: return "SHARE_RETRY";
    case kLoss: return "SHARE_LOSS";
    case kStraps: return "SHARE_STRAPS";
  }
  return "?";
}

uint16_t address(uint16_t offset) { return static_cast<uint16_t>(WK_PCU_REGION_SHARE + offset); }

// Settings registers as the specification's register rules give them, kept apart from the reference model
class SpecRegs {
 public:
  void reset(const Straps& straps) {
    straps_ = straps;
    error_ = straps.count == 0 || straps.count > kNumSockets || straps.id >= straps.count;
    enable_ = straps.strap && !error_;
    platform_ = error_ ? 0 : straps.count * kFloorReset;
    floor_ = kFloorReset;
    weight_ = 1;
    epoch_ = 8;
    timeout_ = 16;
    retry_ = 4;
    loss_ = 12;
  }

  bool enabled() const { return enable_; }
  bool straps_error() const { return error_; }
  uint64_t least() const { return static_cast<uint64_t>(straps_.count) * floor_; }
  uint32_t floor_value() const { return floor_; }
  uint32_t platform() const { return platform_; }

  // PSLVERR of a write in the present state
  bool refused(uint16_t offset, uint32_t data) const {
    switch (offset) {
      case kCtrl: return (data & 1) != 0 && (error_ || platform_ < least());
      case kPlatform: return (data & kPlatformField) < least();
      case kFloor: return enable_;
      case kWeight: return false;
      case kEpoch:
      case kRetry:
      case kLoss: return enable_ || (data & 0xFF) == 0;
      case kTimeout: return enable_ || (data & 0x3F) == 0;
    }
    return true;
  }

  void apply(uint16_t offset, uint32_t data) {
    switch (offset) {
      case kCtrl: enable_ = (data & 1) != 0; break;
      case kPlatform: platform_ = data & kPlatformField; break;
      case kFloor: floor_ = data & kValueField; break;
      case kWeight: weight_ = data & 0xFF; break;
      case kEpoch: epoch_ = data & 0xFF; break;
      case kTimeout: timeout_ = data & 0x3F; break;
      case kRetry: retry_ = data & 0xFF; break;
      case kLoss: loss_ = data & 0xFF; break;
    }
  }

  uint32_t value(uint16_t offset) const {
    switch (offset) {
      case kCtrl: return enable_ ? 1u : 0u;
      case kPlatform: return platform_;
      case kFloor: return floor_;
      case kWeight: return weight_;
      case kEpoch: return epoch_;
      case kTimeout: return timeout_;
      case kRetry: return retry_;
      case kLoss: return loss_;
      case kStraps:
        return straps_.id | (static_cast<uint32_t>(straps_.count) << 4) | (straps_.strap ? 1u << 8 : 0u) |
               (error_ ? 1u << 9 : 0u) | (static_cast<uint32_t>(kNumSockets) << 16);
    }
    return 0;
  }

 private:
  Straps straps_;
  bool error_ = true;
  bool enable_ = false;
  uint32_t platform_ = 0;
  uint32_t floor_ = kFloorReset;
  uint32_t weight_ = 1;
  uint32_t epoch_ = 8;
  uint32_t timeout_ = 16;
  uint32_t retry_ = 4;
  uint32_t loss_ = 12;
};

struct Bench {
  explicit Bench(Context& context) : ctx(context) {}

  Context& ctx;
  Straps straps;
  SpecRegs spec;
  int cases = 0;
  int design_pslverr = 0;
  int design_value = 0;
  int model_pslverr = 0;
  int model_value = 0;
  int model_unchecked = 0;
};

std::string strap_text(const Straps& s) {
  char text[64];
  std::snprintf(text, sizeof text, "id %u, count %u, strap %d", s.id, s.count, s.strap ? 1 : 0);
  return text;
}

// Check that the reference model compares every bit of a register's read
void check_model_compares(Bench& b, uint16_t offset) {
  uint32_t care = 0, alternative = 0;
  bool has_alternative = false;
  b.ctx.model.share().read(offset, &care, &alternative, &has_alternative);
  const bool full = b.ctx.model.share().mapped(offset) && care == 0xFFFFFFFFu && !has_alternative;
  if (!full) ++b.model_unchecked;
  b.ctx.check(full, "%s: the reference model does not compare the whole read (care 0x%08x, alternative %d)",
              register_name(offset), care, has_alternative ? 1 : 0);
}

// Read one register against the specification, and the model's value against it too
void expect_value(Bench& b, uint16_t offset, const char* when) {
  const uint32_t want = b.spec.value(offset);
  const uint32_t seen = b.ctx.read(address(offset));
  uint32_t predicted = 0;
  b.ctx.model.read_prediction(address(offset), &predicted);
  if (seen != want) ++b.design_value;
  if (predicted != want) ++b.model_value;
  b.ctx.check(seen == want, "%s %s: the design reads 0x%08x, the specification gives 0x%08x", register_name(offset),
              when, seen, want);
  b.ctx.check(predicted == want, "%s %s: the reference model holds 0x%08x, the specification gives 0x%08x",
              register_name(offset), when, predicted, want);
}

// Read every settings register and SHARE_STRAPS
void expect_all(Bench& b, const char* when) {
  for (uint16_t offset : kSettings) {
    check_model_compares(b, offset);
    expect_value(b, offset, when);
  }
}

// One write: PSLVERR of the design and the model's prediction against the specification, then the value
void write_case(Bench& b, uint16_t offset, uint32_t data, const char* label) {
  Context& ctx = b.ctx;
  const bool enabled = b.spec.enabled();
  const bool want = b.spec.refused(offset, data);
  const bool predicted = ctx.model.share().write_error(offset, data);
  const int model_errors = ctx.model.errors();

  const bool seen = ctx.write(address(offset), data);
  if (!want) b.spec.apply(offset, data);
  ++b.cases;
  if (seen != want) ++b.design_pslverr;
  if (predicted != want) ++b.model_pslverr;

  const uint32_t value = ctx.read(address(offset));
  const uint32_t expected = b.spec.value(offset);
  uint32_t model_value = 0;
  ctx.model.read_prediction(address(offset), &model_value);
  if (value != expected) ++b.design_value;
  if (model_value != expected) ++b.model_value;

  ctx.info("%-14s <- 0x%08x %s (%s): PSLVERR %d, spec %d, model %d; reads 0x%08x, spec 0x%08x%s", register_name(offset),
           data, enabled ? "enabled " : "disabled", label, seen ? 1 : 0, want ? 1 : 0, predicted ? 1 : 0, value,
           expected, ctx.model.errors() != model_errors ? "; the model flagged the design" : "");
  ctx.check(seen == want, "%s <- 0x%08x (%s): the design gave PSLVERR %d, the specification gives %d",
            register_name(offset), data, label, seen ? 1 : 0, want ? 1 : 0);
  ctx.check(predicted == want, "%s <- 0x%08x (%s): the reference model predicts PSLVERR %d, the specification gives %d",
            register_name(offset), data, label, predicted ? 1 : 0, want ? 1 : 0);
  ctx.check(value == expected, "%s <- 0x%08x (%s): the design then reads 0x%08x, the specification gives 0x%08x",
            register_name(offset), data, label, value, expected);
  ctx.check(model_value == expected,
            "%s <- 0x%08x (%s): the reference model then holds 0x%08x, the specification gives 0x%08x",
            register_name(offset), data, label, model_value, expected);
}

// Reset the block with new straps, which change only while reset is asserted
void restrap(Bench& b, const Straps& straps, const char* title) {
  Context& ctx = b.ctx;
  ctx.hold_reset(true);
  ctx.step(2);
  b.straps = straps;
  ctx.reset(4);
  b.spec.reset(straps);
  ctx.step(4);
  ctx.info("--- %s: straps %s, straps %s, ENABLE %d after reset", title, strap_text(straps).c_str(),
           b.spec.straps_error() ? "in error" : "valid", b.spec.enabled() ? 1 : 0);
  expect_all(b, "after reset");
}

// Write SHARE_STRAPS, once with another socket count
void straps_writes(Bench& b) {
  const uint32_t straps = b.spec.value(kStraps);
  write_case(b, kStraps, ~straps, "read-only, inverted");
  write_case(b, kStraps, 0, "read-only, zero");
  write_case(b, kStraps, (straps & ~0xF0u) | (1u << 4), "read-only, socket count 1");
  write_case(b, kStraps, straps, "read-only, its own value");
}

// Write each locked register while enabled: a new value, its own value and 0
void locked_while_enabled(Bench& b, const uint32_t* values) {
  for (size_t k = 0; k < 5; ++k) {
    const uint16_t offset = kLocked[k];
    write_case(b, offset, values[k], "locked, new value");
    write_case(b, offset, b.spec.value(offset), "locked, its own value");
    write_case(b, offset, 0, "locked, zero");
  }
}

// Write the same values while disabled
void locked_while_disabled(Bench& b, const uint32_t* values) {
  for (size_t k = 0; k < 5; ++k) write_case(b, kLocked[k], values[k], "locked, disabled");
}

// Write zero fields of the four times, with and without unused bits, and the nonzero neighbours
void zero_fields(Bench& b) {
  const uint16_t times[] = {kEpoch, kTimeout, kRetry, kLoss};
  for (uint16_t offset : times) {
    const uint32_t width = offset == kTimeout ? 0x3Fu : 0xFFu;
    const uint32_t kept = b.spec.value(offset);
    write_case(b, offset, 0, "zero");
    write_case(b, offset, ~width, "zero field, unused bits set");
    write_case(b, offset, 1, "least nonzero");
    write_case(b, offset, width, "field all ones");
    write_case(b, offset, (~width) | 3u, "unused bits set, field 3");
    write_case(b, offset, kept, "restore");
  }
}

// Write P below, at and above count times F, with unused bits
void platform_edges(Bench& b) {
  const uint64_t least = b.spec.least();
  if (least > 0) {
    write_case(b, kPlatform, static_cast<uint32_t>(least - 1), "P one below count x F");
    write_case(b, kPlatform, 0, "P zero");
  }
  write_case(b, kPlatform, 1u << 25, "P field zero, bit 25 set");
  if (least <= kPlatformField) {
    write_case(b, kPlatform, static_cast<uint32_t>(least), "P exactly count x F");
    write_case(b, kPlatform, 0xFE000000u | static_cast<uint32_t>(least), "P exactly count x F, unused bits set");
    write_case(b, kPlatform, kPlatformField, "P all ones");
    write_case(b, kPlatform, static_cast<uint32_t>(least), "P back to count x F");
  } else {
    write_case(b, kPlatform, kPlatformField, "P all ones, still below count x F");
  }
}

// Set ENABLE under one strap error, with P high enough that the straps alone decide
void strap_error_case(Bench& b, const Straps& straps, const char* title) {
  restrap(b, straps, title);
  straps_writes(b);
  if (b.spec.least() <= kPlatformField) {
    if (b.spec.least() > 0) {
      write_case(b, kPlatform, static_cast<uint32_t>(b.spec.least() - 1), "P one below count x F");
    }
    write_case(b, kPlatform, static_cast<uint32_t>(b.spec.least()), "P exactly count x F");
  }
  write_case(b, kPlatform, kPlatformField, "P all ones");
  write_case(b, kCtrl, 1, "set ENABLE, straps in error");
  write_case(b, kCtrl, 0xFFFFFFFFu, "set ENABLE with unused bits, straps in error");
  write_case(b, kCtrl, 0, "clear ENABLE");
  write_case(b, kEpoch, 5, "locked, disabled");
  expect_all(b, "after the strap error writes");
}

}  // namespace

WK_SCENARIO(share_regs_errors,
            "PSLVERR and values of the sharing settings: locked registers while enabled and disabled, zero times, "
            "P against count x F, SHARE_STRAPS writes, and ENABLE with each strap error",
            600000) {
  Bench b(ctx);

  // Drive the straps of this bench after the command line's
  ctx.before_edge.push_back([&b](PortSample& s) {
    s.socket_id = b.straps.id;
    s.socket_count = b.straps.count;
    s.share_strap = b.straps.strap;
  });
  if (!kHasSharePorts) ctx.fail("this build has no sharing straps");

  // Run socket 0 of one, enabled from reset
  restrap(b, {0, 1, true}, "socket 0 of 1");
  ctx.wait_strobe();
  straps_writes(b);
  const uint32_t locked_values[] = {1200, 6, 10, 5, 9};
  locked_while_enabled(b, locked_values);
  expect_all(b, "after the locked writes");

  // Write the neighbours that are taken while enabled
  write_case(b, kWeight, 0, "W zero");
  write_case(b, kWeight, 0x1FF, "W with an unused bit");
  write_case(b, kWeight, 7, "W");
  platform_edges(b);
  write_case(b, kPlatform, 2500, "P above count x F");
  write_case(b, kCtrl, 1, "set ENABLE while enabled");
  write_case(b, kCtrl, 0xFFFFFFFEu, "clear ENABLE, unused bits set");

  // Repeat the locked writes while disabled
  locked_while_disabled(b, locked_values);
  zero_fields(b);
  expect_all(b, "after the disabled writes");

  // Raise F above P, which refuses ENABLE until P reaches count x F
  write_case(b, kFloor, 0, "F zero");
  write_case(b, kFloor, 0xFFC00000u | 1200u, "F with unused bits");
  write_case(b, kFloor, kValueField, "F all ones");
  write_case(b, kCtrl, 1, "set ENABLE, P below count x F");
  platform_edges(b);
  write_case(b, kCtrl, 1, "set ENABLE, P exactly count x F");
  write_case(b, kFloor, 1000, "locked, new value");
  write_case(b, kCtrl, 0, "clear ENABLE");
  write_case(b, kFloor, 1000, "F back to its reset value");
  write_case(b, kPlatform, 2999, "P above count x F");
  write_case(b, kFloor, 3000, "F one above P");
  write_case(b, kCtrl, 1, "set ENABLE, P below count x F");
  write_case(b, kPlatform, 2999, "P one below count x F");
  write_case(b, kPlatform, 3000, "P exactly count x F");
  write_case(b, kCtrl, 1, "set ENABLE, P exactly count x F");
  ctx.wait_strobe();
  locked_while_enabled(b, locked_values);
  write_case(b, kCtrl, 0, "clear ENABLE");
  expect_all(b, "at the end of socket 0 of 1");

  // Run socket 0 of NUM_SOCKETS with the strap low
  const uint8_t most = static_cast<uint8_t>(kNumSockets);
  restrap(b, {0, most, false}, "socket 0 of NUM_SOCKETS, strap low");
  straps_writes(b);
  platform_edges(b);
  write_case(b, kFloor, 1001, "F above P / count");
  write_case(b, kCtrl, 1, "set ENABLE, P below count x F");
  platform_edges(b);
  write_case(b, kCtrl, 1, "set ENABLE, P exactly count x F");
  locked_while_enabled(b, locked_values);
  write_case(b, kCtrl, 0, "clear ENABLE");
  locked_while_disabled(b, locked_values);

  // Try the largest F, where count x F needs every bit of P
  write_case(b, kFloor, kValueField, "F all ones");
  platform_edges(b);
  write_case(b, kFloor, 1000, "F back to its reset value");
  expect_all(b, "at the end of socket 0 of NUM_SOCKETS");

  // Run a socket other than 0, enabled from reset
  restrap(b, {3, most, true}, "socket 3 of NUM_SOCKETS");
  ctx.wait_strobe();
  straps_writes(b);
  write_case(b, kPlatform, 1000, "P as if the count were 1");
  platform_edges(b);
  locked_while_enabled(b, locked_values);
  write_case(b, kCtrl, 0, "clear ENABLE");
  locked_while_disabled(b, locked_values);
  zero_fields(b);
  write_case(b, kCtrl, 1, "set ENABLE, P below count x F");
  write_case(b, kPlatform, static_cast<uint32_t>(b.spec.least()), "P exactly count x F");
  write_case(b, kCtrl, 1, "set ENABLE, P exactly count x F");
  write_case(b, kCtrl, 0, "clear ENABLE");
  expect_all(b, "at the end of socket 3");

  // Try each strap error with the strap high, so that only the error keeps ENABLE low
  strap_error_case(b, {0, 0, true}, "socket count 0");
  strap_error_case(b, {0, static_cast<uint8_t>(kNumSockets + 1), true}, "socket count NUM_SOCKETS + 1");
  strap_error_case(b, {0, 15, true}, "socket count 15");
  write_case(b, kFloor, kValueField, "F all ones");
  write_case(b, kPlatform, kPlatformField, "P all ones, below 15 x F");
  write_case(b, kCtrl, 1, "set ENABLE, straps in error and P below count x F");
  strap_error_case(b, {2, 2, true}, "socket ID equal to the count");
  strap_error_case(b, {7, 3, true}, "socket ID above the count");
  strap_error_case(b, {15, most, true}, "socket ID 15");
  strap_error_case(b, {0, 0, false}, "socket count 0, strap low");

  // Return to the command line's straps for the tail cycles
  restrap(b,
          {static_cast<uint8_t>(ctx.opt.get_int("socket_id", 0)), static_cast<uint8_t>(ctx.opt.get_int("socket_count", 0)),
           ctx.opt.get_int("share_strap", 0) != 0},
          "command line straps");

  ctx.info("%d writes: design PSLVERR differs from the specification %d times, values %d; the model's PSLVERR "
           "differs %d times, values %d; %d register reads the model does not fully compare",
           b.cases, b.design_pslverr, b.design_value, b.model_pslverr, b.model_value, b.model_unchecked);
}
