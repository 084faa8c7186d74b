// Budget sharing between sockets at the top level
#include <algorithm>
#include <cstdio>

#include "sockets.h"

namespace {

using namespace wk;

constexpr uint64_t kContactLimit = 120 * kSharePeriod;

// Run a scenario body on a platform, folding every socket's verdict into the main context
template <typename Body>
void with_platform(Context& ctx, int default_sockets, Body body) {
  ShareSetup setup = share_setup(ctx.opt, default_sockets);
  SocketStraps straps;
  straps.count = setup.sockets;
  Platform p(ctx, straps);
  try {
    body(p, setup);
  } catch (const Abort&) {
    p.finish();
    throw;
  }
  p.finish();
  ctx.info("%s", p.fabric.summary().c_str());

  // The runner's last cycles drive the single-block straps, which may change only in reset
  ctx.hold_reset(true);
}

}  // namespace

WK_SCENARIO(sockets, "several sockets share P; prints each socket's S, H, D, C and contact state per epoch",
            6000000) {
  with_platform(ctx, 2, [&](Platform& p, ShareSetup& setup) {
    const int epochs = static_cast<int>(ctx.opt.get_int("epochs", 4));
    const bool up = share_start(p, setup, kContactLimit);
    ctx.check(up, "not every socket reached contact within %llu periods",
              static_cast<unsigned long long>(kContactLimit / kSharePeriod));
    for (int e = 0; e < epochs; ++e) {
      share_step_to(p, (share_time(p) / kShareEpoch + 1) * kShareEpoch + 4 * kSharePeriod);
      char title[64];
      std::snprintf(title, sizeof title, "epoch %llu", static_cast<unsigned long long>(share_time(p) / kShareEpoch));
      p.print_status(title);
    }
    const std::vector<uint32_t> targets = share_reference(p, setup);
    for (int s = 0; s < p.count(); ++s) ctx.info("socket %d reference share %u", s, targets[s]);
    if (up) share_compare(p, targets, true);
  });
}

// From the second epoch after a change every share equals the reference fill
WK_SCENARIO(share_exact, "with every link up and demands held, every S equals the reference fill from the second epoch",
            8000000) {
  with_platform(ctx, 2, [&](Platform& p, ShareSetup& setup) {
    if (!share_start(p, setup, kContactLimit)) ctx.fail("not every socket reached contact");
    std::uniform_int_distribution<int> level(0, kNumLevels - 1);
    const int changes = static_cast<int>(ctx.opt.get_int("changes", 3));
    for (int change = 0; change <= changes; ++change) {
      // Change between epochs, then check in the middle of the second and third epochs after it
      const uint64_t change_time = share_time(p);
      const uint64_t first = (change_time / kShareEpoch + 1) * kShareEpoch;
      const std::vector<uint32_t> targets = share_reference(p, setup);
      for (int k = 1; k <= 2; ++k) {
        share_step_to(p, first + static_cast<uint64_t>(k) * kShareEpoch + 4 * kSharePeriod);
        const int differ = share_compare(p, targets, true);
        ctx.info("change %d, epoch %d after it: %d of %d shares differ from the reference", change, k + 1, differ,
                 p.count());
      }
      if (change == changes) break;
      for (int s = 0; s < p.count(); ++s) {
        if (level(ctx.rng) % 2 == 0) continue;
        setup.level[static_cast<size_t>(s)] = level(ctx.rng);
        set_socket_level(p, s, setup.level[static_cast<size_t>(s)]);
      }
      share_step_to(p, share_time(p) + 2 * kSharePeriod + 100);
    }
  });
}

// After a demand step at one socket every share reaches its new value; the time is reported in epochs
WK_SCENARIO(share_adapt, "after a demand step at one socket every share reaches its new value within three epochs",
            8000000) {
  with_platform(ctx, 2, [&](Platform& p, ShareSetup& setup) {
    if (!share_start(p, setup, kContactLimit)) ctx.fail("not every socket reached contact");
    share_step_to(p, (share_time(p) / kShareEpoch + 2) * kShareEpoch + 4 * kSharePeriod);
    const double figure = ctx.opt.get_double("epochs_allowed", 3.0);
    const int steps = static_cast<int>(ctx.opt.get_int("steps", 4));
    double worst = 0.0;
    for (int step = 0; step < steps; ++step) {
      // Step one socket to the first level that moves the reference, at a varying point of the epoch
      const int s = step % p.count();
      const std::vector<uint32_t> before = share_reference(p, setup);
      const int old_level = setup.level[static_cast<size_t>(s)];
      for (int k = 0; k < kNumLevels; ++k) {
        const int candidate = (old_level >= 4 ? k : kNumLevels - 1 - k);
        setup.level[static_cast<size_t>(s)] = candidate;
        if (candidate != old_level && share_reference(p, setup) != before) break;
      }
      const std::vector<uint32_t> targets = share_reference(p, setup);
      if (targets == before) {
        ctx.info("step %d: no level of socket %d moves the reference, skipped", step, s);
        setup.level[static_cast<size_t>(s)] = old_level;
        continue;
      }
      share_step_to(p, share_time(p) + static_cast<uint64_t>(step) * 3 * kSharePeriod);
      set_socket_level(p, s, setup.level[static_cast<size_t>(s)]);
      const uint64_t from = share_time(p);
      uint64_t reached = 0;
      const uint64_t wait = static_cast<uint64_t>((figure + 3.0) * kShareEpoch);
      while (share_time(p) < from + wait) {
        p.step(1000);
        if (share_compare(p, targets, false) == 0) {
          reached = share_time(p);
          break;
        }
      }
      if (reached == 0) {
        ctx.check(false, "step %d at socket %d: shares not at the reference within %.1f epochs", step, s,
                  figure + 3.0);
        share_compare(p, targets, true);
        continue;
      }
      const double epochs = static_cast<double>(reached - from) / kShareEpoch;
      worst = std::max(worst, epochs);
      ctx.info("step %d at socket %d to level %d: every share at its new value after %.2f epochs", step, s,
               setup.level[static_cast<size_t>(s)], epochs);
      ctx.check(epochs <= figure, "step %d: %.2f epochs, more than %.1f", step, epochs, figure);
      share_step_to(p, share_time(p) + 2 * kShareEpoch);
    }
    ctx.info("adaptation: longest %.2f epochs at loss %.2f and latency %d to %d cycles", worst, setup.loss,
             setup.latency_min, setup.latency_max);
  });
}

// A member cut off in one or both directions falls to its floor, and its excess goes to the others
WK_SCENARIO(share_contact, "a cut member falls to F at its contact timeout; its excess goes to the others in time",
            8000000) {
  with_platform(ctx, 2, [&](Platform& p, ShareSetup& setup) {
    if (!share_start(p, setup, kContactLimit)) ctx.fail("not every socket reached contact");
    share_step_to(p, (share_time(p) / kShareEpoch + 2) * kShareEpoch + 4 * kSharePeriod);
    const int lost = static_cast<int>(ctx.opt.get_int("lost", p.count() - 1));
    const std::string direction = ctx.opt.get("cut", "both");
    const bool cut_up = direction != "down";
    const bool cut_down = direction != "up";
    const uint64_t timeout = 16 * kSharePeriod;
    const uint64_t loss_time = 12 * kSharePeriod;
    const uint64_t quiet = (16 + 3) * kSharePeriod;

    // Shares the others get once the lost socket is counted at its floor
    ShareFillInput in;
    in.platform = p.check.platform;
    in.floor_value = 1000;
    for (int s = 0; s < p.count(); ++s) {
      in.contact.push_back(s != lost);
      in.committed.push_back(1000);
      in.demand.push_back(share_demand(setup.level[static_cast<size_t>(s)], setup.ceiling));
      in.weight.push_back(setup.weight[static_cast<size_t>(s)]);
    }
    const std::vector<uint32_t> after = share_fill(in);

    p.fabric.cut(lost, cut_up, cut_down);
    const uint64_t cut = share_time(p);
    ctx.info("socket %d cut (%s) at period %llu", lost, direction.c_str(), static_cast<unsigned long long>(cut / kSharePeriod));

    // The member falls at its timeout after the last grant it took, which came at most a latency after the cut
    uint64_t fell = 0, hold_floor = 0, given = 0;
    const uint64_t deadline = cut + loss_time + quiet + 3 * kShareEpoch + 2 * kSharePeriod;
    while (share_time(p) < deadline && (!given || (cut_down && (!fell || !hold_floor)))) {
      p.step(500);
      if (cut_down && !fell) {
        if ((p.read(lost, share_reg::kShare) & kShareMax) == 1000 && (p.read(lost, share_reg::kMember) & 3) == 2)
          fell = share_time(p);
      }
      if (fell && !hold_floor && (p.read(lost, share_reg::kHold) & kShareMax) == 1000) hold_floor = share_time(p);
      if (!given) {
        bool all = true;
        for (int s = 0; s < p.count() && all; ++s)
          all = s == lost || (p.read(s, share_reg::kShare) & kShareMax) == after[static_cast<size_t>(s)];
        if (all) given = share_time(p);
      }
    }
    if (cut_down) {
      ctx.check(fell != 0, "socket %d never fell to its floor", lost);
      if (fell) {
        ctx.info("socket %d at its floor and LOST %.2f periods after the cut (timeout %llu periods)", lost,
                 static_cast<double>(fell - cut) / kSharePeriod, static_cast<unsigned long long>(timeout / kSharePeriod));
        ctx.check(fell - cut <= timeout + Fabric::kLatencyBound + 1000 + 500,
                  "socket %d fell %llu cycles after the cut, later than its timeout allows", lost,
                  static_cast<unsigned long long>(fell - cut));
      }
      ctx.check(hold_floor != 0, "socket %d's H never came to its floor", lost);
      if (hold_floor) {
        ctx.info("socket %d's H at its floor %.2f periods after S", lost,
                 static_cast<double>(hold_floor - fell) / kSharePeriod);
        ctx.check(hold_floor - fell <= kSharePeriod + 1000 + 500, "H reached the floor %llu cycles after S",
                  static_cast<unsigned long long>(hold_floor - fell));
      }
    }
    ctx.check(given != 0, "the others never reached their shares without socket %d", lost);
    if (given) {
      const double periods = static_cast<double>(given - cut) / kSharePeriod;
      const double figure = static_cast<double>(loss_time + quiet + 2 * kShareEpoch) / kSharePeriod;
      ctx.info("contact loss: the others hold their new shares %.2f periods after the cut; loss time, quiet time "
               "and two epochs make %.0f", periods, figure);
      ctx.check(periods <= figure, "excess given %.2f periods after the cut, more than %.0f", periods, figure);
    }

    // Interrupt status and the sharing entries of the event logs, every read against each socket's model
    auto share_events = [&](int s) {
      std::vector<std::pair<int, int>> found;
      const uint32_t entries = p.read(s, WK_PCU_LOG_COUNT) & WK_PCU_LOG_COUNT_MASK;
      for (uint32_t k = 0; k < entries; ++k) {
        const uint32_t low = p.read(s, WK_PCU_LOG_DATA_LO);
        if ((low >> 24) == ShareRef::kEventType) found.push_back({static_cast<int>((low >> 16) & 0xFF), static_cast<int>(low & 7)});
      }
      return found;
    };
    auto has = [](const std::vector<std::pair<int, int>>& found, int index, int kind) {
      return std::find(found.begin(), found.end(), std::make_pair(index, kind)) != found.end();
    };
    ctx.check((p.read(0, WK_PCU_IRQ_STATUS) & WK_PCU_IRQ_SHARE_CONTACT) != 0, "SHARE_CONTACT not set at socket 0");
    const auto coordinator_events = share_events(0);
    ctx.check(has(coordinator_events, lost, ShareRef::kSocketLeft), "no SOCKET_LEFT entry for socket %d", lost);
    ctx.check(has(coordinator_events, lost, ShareRef::kSocketReclaimed), "no SOCKET_RECLAIMED entry for socket %d",
              lost);
    if (cut_down) {
      ctx.check((p.read(lost, WK_PCU_IRQ_STATUS) & WK_PCU_IRQ_SHARE_CONTACT) != 0, "SHARE_CONTACT not set at socket %d",
                lost);
      ctx.check(has(share_events(lost), lost, ShareRef::kMemberLost), "no MEMBER_LOST entry at socket %d", lost);
    }

    // Heal and return to contact
    p.fabric.cut(lost, false, false);
    const bool back = p.wait_until(
        [&] { return p.cycle() % 1000 == 0 && (p.read(0, share_reg::socket_state(lost)) & 3) == 1; },
        4 * kShareEpoch);
    ctx.check(back, "socket %d did not return to contact within four epochs of the heal", lost);
  });
}

// Random disturbances with random demand steps, the platform check at every edge
WK_SCENARIO(share_random, "random loss, bit errors, cuts, back-pressure, resets, disables, P steps and demand steps",
            20000000) {
  with_platform(ctx, 2, [&](Platform& p, ShareSetup& setup) {
    if (!share_start(p, setup, kContactLimit)) ctx.fail("not every socket reached contact");
    const int rounds = static_cast<int>(ctx.opt.get_int("rounds", 12));
    const double max_loss = ctx.opt.get_double("max_loss", 0.1);
    std::uniform_int_distribution<int> pick(0, 9);
    std::uniform_int_distribution<int> socket(0, p.count() - 1);
    std::uniform_int_distribution<int> level(0, kNumLevels - 1);
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    const uint64_t base = setup.platform;
    int counts[10] = {};
    std::vector<int> order;
    for (int round = 0; round < rounds; ++round) {
      // Every kind once in each run of eight rounds, in a random order
      if (order.empty()) {
        order = {0, 2, 3, 4, 5, 6, 7, 8};
        std::shuffle(order.begin(), order.end(), ctx.rng);
      }
      const int kind = order.back();
      order.pop_back();
      int s = socket(ctx.rng);
      ++counts[kind];

      // Resets and disables take socket 0 and a member in turn, starting apart on odd and even seeds
      if ((kind == 5 || kind == 6) && p.count() > 1) {
        const bool coordinator = ((counts[kind] + (kind == 6 ? 1 : 0) + static_cast<int>(ctx.opt.seed)) & 1) != 0;
        s = coordinator ? 0 : 1 + socket(ctx.rng) % (p.count() - 1);
      }
      switch (kind) {
        case 0:
        case 1:
          p.fabric.set_loss(unit(ctx.rng) * max_loss);
          p.fabric.set_bit_error(unit(ctx.rng) * 1e-3);
          ctx.info("round %d: loss and bit errors redrawn", round);
          break;
        case 2:
          if (p.count() > 1) {
            const int member = 1 + socket(ctx.rng) % (p.count() - 1);
            const int dir = pick(ctx.rng) % 3;
            p.fabric.cut(member, dir != 1, dir != 0);
            ctx.info("round %d: socket %d cut (%s)", round, member, dir == 0 ? "up" : dir == 1 ? "down" : "both");
          }
          break;
        case 3:
          for (int k = 1; k < p.count(); ++k) p.fabric.cut(k, false, false);
          ctx.info("round %d: every cut healed", round);
          break;
        case 4:
          p.fabric.hold_ready(s, static_cast<uint64_t>(unit(ctx.rng) * 2 * kShareEpoch));
          ctx.info("round %d: socket %d transmit held", round, s);
          break;
        case 5: {
          ctx.info("round %d: socket %d reset", round, s);
          p.hold_reset(s, true);
          p.step(4 + static_cast<uint64_t>(unit(ctx.rng) * 2000));
          p.hold_reset(s, false);
          share_bring_up_socket(p, s, setup);
          break;
        }
        case 6: {
          // Disable with the platform's consent: local ceiling at the floor first, then clear ENABLE
          ctx.info("round %d: socket %d disabled and enabled again", round, s);
          p.write_ok(s, WK_PCU_BUDGET_CEIL, 1000);
          p.write_ok(s, WK_PCU_COMMIT, WK_PCU_COMMIT_LOOP);
          p.step(2 * kSharePeriod);
          p.write_ok(s, share_reg::kCtrl, 0);
          p.step(static_cast<uint64_t>(unit(ctx.rng) * kShareEpoch));
          p.write_ok(s, share_reg::kCtrl, 1);
          p.write_ok(s, WK_PCU_BUDGET_CEIL, setup.ceiling);
          p.write_ok(s, WK_PCU_COMMIT, WK_PCU_COMMIT_LOOP);
          break;
        }
        case 7: {
          const uint64_t next = static_cast<uint64_t>(p.count()) * 1000 +
                                static_cast<uint64_t>(unit(ctx.rng) * static_cast<double>(base * 2));
          ctx.info("round %d: P %llu to %llu", round, static_cast<unsigned long long>(p.check.platform),
                   static_cast<unsigned long long>(next));
          p.write_platform(next);
          break;
        }
        default:
          setup.level[static_cast<size_t>(s)] = level(ctx.rng);
          set_socket_level(p, s, setup.level[static_cast<size_t>(s)]);
          ctx.info("round %d: socket %d to level %d", round, s, setup.level[static_cast<size_t>(s)]);
          break;
      }

      // Let it run, settling a lowered P once the table is held to it
      const uint64_t until = share_time(p) + static_cast<uint64_t>((1.0 + unit(ctx.rng) * 3.0) * kShareEpoch);
      while (share_time(p) < until) {
        p.step(2000);
        // Members may hold grants of the earlier table until the start quiet time ends
        if (p.check.lowering && (p.read(0, share_reg::kCoord) & 1) == 0 &&
            (p.read(0, share_reg::kHeldPlatform) & 0x1FFFFFF) == p.check.platform) {
          p.settle_platform();
          ctx.info("P %llu now holds the table", static_cast<unsigned long long>(p.check.platform));
        }
      }
    }
    ctx.info("rounds by kind: loss %d, cut %d, heal %d, hold %d, reset %d, disable %d, P %d, demand %d",
             counts[0] + counts[1], counts[2], counts[3], counts[4], counts[5], counts[6], counts[7],
             counts[8] + counts[9]);

    // Heal the link; a lowered P must come to hold the table, and every share must return to the reference
    for (int k = 1; k < p.count(); ++k) p.fabric.cut(k, false, false);
    p.fabric.set_loss(0.0);
    p.fabric.set_bit_error(0.0);
    const uint64_t heal = share_time(p);
    while (p.check.lowering && share_time(p) < heal + 70 * kSharePeriod) {
      p.step(2000);
      if ((p.read(0, share_reg::kCoord) & 1) == 0 &&
          (p.read(0, share_reg::kHeldPlatform) & 0x1FFFFFF) == p.check.platform)
        p.settle_platform();
    }
    ctx.check(!p.check.lowering, "SHARE_HELD_P did not reach P %llu within 70 periods of the heal",
              static_cast<unsigned long long>(p.check.platform));
    const bool contact = p.wait_until(
        [&] {
          if (p.cycle() % 2000 != 0) return false;
          for (int s = 0; s < p.count(); ++s)
            if ((p.read(0, share_reg::socket_state(s)) & 3) != 1) return false;
          return true;
        },
        90 * kSharePeriod);
    ctx.check(contact, "not every socket back in contact within 90 periods of the heal");
    if (contact) {
      share_step_to(p, (share_time(p) / kShareEpoch + 2) * kShareEpoch + 4 * kSharePeriod);
      const int differ = share_compare(p, share_reference(p, setup), true);
      ctx.info("after the heal: every socket in contact, %d of %d shares differ from the reference", differ,
               p.count());
    }
    p.print_status("end of the random run");
  });
}
