// Coordinator reference beside a platform
#include "share_coord_check.h"

#include <cstdio>

namespace wk {

ShareCoordCheck::ShareCoordCheck(Platform& p) : p_(p) {
  // Find the coordinator's issue and event ports in socket 0's context
  Context& c0 = p.socket(0);
  c0.dut.make_current();
  const VerilatedScopeNameMap* scopes = Verilated::threadContextp()->scopeNameMap();
  if (scopes) {
    for (const auto& entry : *scopes) {
      const VerilatedScope* scope = entry.second;
      VerilatedVar* valid = scope->varFind("o_grant_valid");
      VerilatedVar* grant = scope->varFind("o_grant");
      VerilatedVar* left = scope->varFind("o_left");
      VerilatedVar* reclaimed = scope->varFind("o_reclaimed");
      VerilatedVar* mismatch = scope->varFind("o_mismatch");
      if (!valid || !grant || !left || !reclaimed || !mismatch) continue;
      grant_valid_ = static_cast<const uint8_t*>(valid->datap());
      grant_ = static_cast<const uint64_t*>(grant->datap());
      left_ = static_cast<const uint8_t*>(left->datap());
      reclaimed_ = static_cast<const uint8_t*>(reclaimed->datap());
      mismatch_ = static_cast<const uint8_t*>(mismatch->datap());
      bound_ = true;
      break;
    }
  }
  if (!bound_) p.main().fail("the coordinator's issue and event ports are not readable, so it cannot be checked");
  ref.trace = p.main().opt.get_int("coord_trace", 0) != 0;
  p.after_edge.push_back([this]() { edge(); });
  p.main().info("coordinator reference attached to socket 0");
}

void ShareCoordCheck::edge() {
  Context& c0 = p_.socket(0);
  const PortSample& s = c0.last();
  ShareRef& member = c0.model.share();
  time_ = s.rst_n ? time_ + 1 : -1;

  ShareCoordRef::Edge in;
  in.time = static_cast<uint64_t>(time_ < 0 ? 0 : time_);
  in.running = s.rst_n && member.enabled();
  in.start = in.running && (!was_running_ || member.start_cycle() != start_cycle_);
  was_running_ = in.running;
  start_cycle_ = member.start_cycle();
  in.platform = member.platform();
  in.floor_value = member.floor_value();
  in.count = member.socket_count();
  uint32_t care = 0, alternative = 0;
  bool has_alternative = false;
  in.epoch = member.read(0x010, &care, &alternative, &has_alternative);
  in.timeout = member.read(0x014, &care, &alternative, &has_alternative);
  in.retry = member.read(0x018, &care, &alternative, &has_alternative);
  in.loss = member.read(0x01C, &care, &alternative, &has_alternative);
  const uint32_t status = member.read(0x030, &care, &alternative, &has_alternative);
  in.member_hold = member.hold();
  in.member_share = member.share();
  in.member_demand = member.demand();
  in.member_floor = member.floor_value();
  in.member_weight = member.weight();
  in.member_ack = (status >> 8) & 1;
  in.member_seq = static_cast<uint8_t>((status >> 4) & 0xF);

  // Issue of this edge, and the pulses of the cycle that the next edge ends
  if (bound_ && s.rst_n) {
    in.issue = *grant_valid_ & 1;
    const uint64_t g = *grant_;
    in.issued.type = kFrameGrant;
    in.issued.dst = static_cast<uint8_t>((g >> 54) & 0xF);
    in.issued.value = static_cast<uint32_t>((g >> 32) & kShareMax);
    in.issued.floor_value = static_cast<uint32_t>((g >> 10) & kShareMax);
    in.issued.timeout = static_cast<uint8_t>((g >> 4) & 0x3F);
    in.issued.seq = static_cast<uint8_t>(g & 0xF);
    in.left_next = *left_;
    in.reclaimed_next = *reclaimed_;
    in.mismatch_next = *mismatch_;
  }
  ref.edge(s, in);
}

int ShareCoordCheck::compare_registers(bool targets) {
  int differ = 0;
  const uint64_t sum = p_.read(0, share_reg::kSum);
  const uint64_t held = p_.read(0, share_reg::kHeldPlatform);
  if (sum != ref.sum()) {
    ++differ;
    p_.main().check(false, "SHARE_SUM reads %llu, the coordinator reference gives %llu",
                    static_cast<unsigned long long>(sum), static_cast<unsigned long long>(ref.sum()));
  }
  if (held != ref.held_platform()) {
    ++differ;
    p_.main().check(false, "SHARE_HELD_P reads %llu, the coordinator reference gives %llu",
                    static_cast<unsigned long long>(held), static_cast<unsigned long long>(ref.held_platform()));
  }
  for (int s = 0; s < p_.count(); ++s) {
    const uint32_t c = p_.read(0, share_reg::socket_c(s));
    const uint32_t state = p_.read(0, share_reg::socket_state(s));
    const ShareCoordRef::Entry& e = ref.entry(s);
    if (c != e.committed || (state & 3) != e.state) {
      ++differ;
      p_.main().check(false, "socket %d: SOCK_C %u state %u, the coordinator reference gives C %u state %u", s, c,
                      state & 3, e.committed, e.state);
    }
    if (targets) {
      const uint32_t target = p_.read(0, share_reg::socket_target(s));
      if (target != e.target) {
        ++differ;
        p_.main().check(false, "socket %d: SOCK_TARGET %u, the coordinator reference gives %u", s, target, e.target);
      }
    }
  }
  return differ;
}

void ShareCoordCheck::finish() {
  if (finished_) return;
  finished_ = true;
  const std::vector<std::string> messages = ref.take_messages();
  for (const std::string& text : messages) p_.main().check(false, "%s", text.c_str());
  if (ref.errors() > static_cast<int>(messages.size()))
    p_.main().check(false, "coordinator reference: %d more differences", ref.errors() - static_cast<int>(messages.size()));
  p_.main().info(
      "coordinator reference: %llu issues, %llu grant frames, %llu reports, %llu epochs, %llu retries, %llu held "
      "issues, %llu probes, %llu losses, %llu reclaims checked, %d differences",
      static_cast<unsigned long long>(ref.issues_checked), static_cast<unsigned long long>(ref.frames_checked),
      static_cast<unsigned long long>(ref.reports_taken), static_cast<unsigned long long>(ref.epochs_checked),
      static_cast<unsigned long long>(ref.retries), static_cast<unsigned long long>(ref.held_issues),
      static_cast<unsigned long long>(ref.probes), static_cast<unsigned long long>(ref.losses),
      static_cast<unsigned long long>(ref.reclaims), ref.errors());
}

}  // namespace wk
