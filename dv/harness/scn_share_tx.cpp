// Sharing transmitter stalls and slot replacement
#include <algorithm>
#include <deque>
#include <memory>
#include <vector>

#include "scenario_util.h"
#include "share_util.h"

namespace {

using namespace wk;

// The contact timeout outlasts a stall of socket 0 over two epochs
ShareTiming tx_timing() {
  ShareTiming t = share_short_timing();
  t.timeout = 16;
  return t;
}

constexpr uint64_t kUntilReleased = 0;
constexpr uint64_t kLongSpell = 100;

// Ready low from two cycles after beat `after` of a frame is accepted, for `cycles` or until released
struct Stall {
  int after = 0;
  uint64_t cycles = 1;
};

struct SentFrame {
  uint64_t start = 0;
  uint64_t end = 0;
  bool crc_ok = false;
  LinkFrame frame;
};

// Frames and mid-frame stalls of one transmit port, and the stalls planned for its next frames
struct TxWatch {
  TxWatch(Platform& platform, int s) : p(platform), socket(s) {}

  Platform& p;
  int socket;
  std::deque<std::vector<Stall>> plan;
  bool holding = false;

  uint64_t starts = 0;
  uint64_t last_start = 0;
  std::vector<SentFrame> sent;
  uint64_t stalled_mid = 0;
  uint64_t spells_one = 0;
  uint64_t spells_long = 0;
  uint64_t longest = 0;

  bool open = false;
  std::vector<uint16_t> beats;
  std::vector<Stall> stalls;
  uint64_t spell = 0;

  void release() { holding = false; }

  void end_spell() {
    if (spell == 0) return;
    if (spell == 1) ++spells_one;
    if (spell >= kLongSpell) ++spells_long;
    longest = std::max(longest, spell);
    spell = 0;
  }

  void edge() {
    const PortSample& l = p.socket(socket).last();
    if (holding) p.fabric.hold_ready(socket, 1);
    if (!l.rst_n) {
      open = false;
      beats.clear();
      end_spell();
      return;
    }

    // Count beats held in the middle of a frame
    if (l.link_tx_valid && !l.link_tx_ready && !l.link_tx_sof) {
      ++stalled_mid;
      ++spell;
    } else {
      end_spell();
    }

    // Open a frame at its first beat and take its stalls from the plan
    if (l.link_tx_valid && l.link_tx_sof && !open) {
      open = true;
      beats.clear();
      ++starts;
      last_start = p.cycle();
      stalls.clear();
      if (!plan.empty()) {
        stalls = plan.front();
        plan.pop_front();
      }
    }
    if (!open || !l.link_tx_valid || !l.link_tx_ready) return;

    // Collect the accepted beat and start any stall placed after it
    beats.push_back(l.link_tx_data);
    const int accepted = static_cast<int>(beats.size()) - 1;
    for (const Stall& stall : stalls) {
      if (stall.after != accepted) continue;
      if (stall.cycles == kUntilReleased) {
        holding = true;
        p.fabric.hold_ready(socket, 1);
      } else {
        p.fabric.hold_ready(socket, stall.cycles);
      }
    }
    if (beats.size() < static_cast<size_t>(kFrameBeats)) return;

    // Decode the whole frame
    SentFrame f;
    f.start = last_start;
    f.end = p.cycle();
    FrameBeats whole{};
    std::copy(beats.begin(), beats.end(), whole.begin());
    f.crc_ok = LinkFrame::decode(whole, &f.frame);
    sent.push_back(f);
    open = false;
    beats.clear();
  }
};

// One grant issued to a socket, as the coordinator reference takes it from the issue port
struct Issued {
  uint64_t cycle = 0;
  uint8_t seq = 0;
  uint32_t value = 0;
};

// Issues to one socket and the coordinator's epoch edges
struct IssueWatch {
  IssueWatch(ShareBench& bench, int s) : b(bench), socket(s) {}

  ShareBench& b;
  int socket;
  std::vector<Issued> issued;
  std::vector<uint64_t> epoch_edges;
  uint8_t newest = 0;
  uint64_t epochs = 0;
  bool primed = false;

  void edge() {
    const ShareCoordRef& ref = b.coord->ref;
    const ShareCoordRef::Entry& e = ref.entry(socket);
    if (primed && ref.epochs() != epochs) epoch_edges.push_back(b.p().cycle());
    epochs = ref.epochs();
    if (primed && e.newest != newest && e.state == ShareCoordRef::kContact)
      issued.push_back({b.p().cycle(), e.newest, e.newest_value});
    newest = e.newest;
    primed = true;
  }
};

struct LinkCounts {
  uint32_t tx = 0;
  uint32_t rx = 0;
  uint32_t drops = 0;
};

struct FabricCounts {
  uint64_t taken_up = 0;
  uint64_t taken_down = 0;
  uint64_t delivered_up = 0;
  uint64_t delivered_down = 0;
  uint64_t beats = 0;
};

FabricCounts fabric_counts(const Platform& p) {
  FabricCounts c;
  c.taken_up = p.fabric.up(1).taken;
  c.taken_down = p.fabric.down(1).taken;
  c.delivered_up = p.fabric.up(1).delivered;
  c.delivered_down = p.fabric.down(1).delivered;
  c.beats = p.fabric.beats_taken();
  return c;
}

bool link_quiet(Platform& p) {
  for (int s = 0; s < p.count(); ++s) {
    const PortSample& l = p.socket(s).last();
    if (l.link_tx_valid || l.link_rx_valid || p.fabric.in_flight(s) != 0) return false;
  }
  return true;
}

// Read every socket's link counters while nothing moves on the link, so that the fabric's counts match them
bool read_quiet(Context& ctx, Platform& p, std::vector<LinkCounts>* counts, FabricCounts* fabric) {
  for (int attempt = 0; attempt < 40; ++attempt) {
    if (!p.wait_until([&]() { return link_quiet(p); }, 2 * kSharePeriod)) break;
    p.step(3);
    if (!link_quiet(p)) continue;
    const FabricCounts before = fabric_counts(p);
    const std::vector<uint32_t> tx = p.read_all(share_reg::kTxFrames);
    const std::vector<uint32_t> rx = p.read_all(share_reg::kRxFrames);
    std::vector<uint32_t> drops(static_cast<size_t>(p.count()), 0);
    for (uint16_t addr : {share_reg::kDropCrc, share_reg::kDropShort, share_reg::kDropType, share_reg::kDropDest,
                          share_reg::kDropSrc}) {
      const std::vector<uint32_t> value = p.read_all(addr);
      for (int s = 0; s < p.count(); ++s) drops[static_cast<size_t>(s)] += value[static_cast<size_t>(s)] & 0xFFFF;
    }
    const FabricCounts after = fabric_counts(p);
    if (after.beats != before.beats || !link_quiet(p)) continue;
    counts->assign(static_cast<size_t>(p.count()), LinkCounts());
    for (int s = 0; s < p.count(); ++s) {
      (*counts)[static_cast<size_t>(s)] = {tx[static_cast<size_t>(s)] & 0xFFFF, rx[static_cast<size_t>(s)] & 0xFFFF,
                                           drops[static_cast<size_t>(s)]};
    }
    *fabric = after;
    return true;
  }
  ctx.check(false, "the link never went quiet for the counter reads");
  return false;
}

// Step to `margin` cycles before the coordinator's next epoch edge
void step_before_next_epoch(ShareBench& b, const IssueWatch& issues, uint64_t margin) {
  const uint64_t next = issues.epoch_edges.back() + b.timing.epoch * kSharePeriod;
  if (next > b.p().cycle() + margin) b.p().step(next - margin - b.p().cycle());
}

bool wait_epoch_edge(ShareBench& b, const IssueWatch& issues, size_t count) {
  return b.p().wait_until([&]() { return issues.epoch_edges.size() >= count; },
                          (b.timing.epoch + 1) * kSharePeriod);
}

bool report_waits(Platform& p, int s) { return ((p.read(s, share_reg::kMember) >> 9) & 1) != 0; }

// Mid-frame stalls of the member's reports during the start quiet time, then one report held over two epoch edges,
// whose requests must merge into one waiting report
uint64_t member_stalls(Context& ctx, ShareBench& b, TxWatch& member, const IssueWatch& issues) {
  Platform& p = b.p();
  const int m = member.socket;
  member.plan = {{{0, 1}}, {{1, 1}, {3, 1}}, {{4, 1}}, {{2, 300}}, {{0, 2500}}};
  const size_t short_frames = member.plan.size();
  ctx.info("socket %d: stalls of 1 cycle at beats 2, 3, 5 and 6 and of 300 and 2,500 cycles on its next reports", m);
  ctx.check(p.wait_until([&]() { return member.sent.size() >= short_frames; },
                         (short_frames + 1) * b.timing.epoch * kSharePeriod),
            "socket %d sent %zu reports, expected %zu", m, member.sent.size(), short_frames);
  ctx.info("socket %d: %zu reports sent whole, %llu beats held mid-frame so far", m, member.sent.size(),
           static_cast<unsigned long long>(member.stalled_mid));

  // Hold the next report from its fourth beat
  member.plan = {{{1, kUntilReleased}}};
  const size_t edges = issues.epoch_edges.size();
  ctx.check(p.wait_until([&]() { return member.holding; }, (b.timing.epoch + 1) * kSharePeriod),
            "socket %d started no report to hold", m);
  const uint64_t after_edge = member.last_start - issues.epoch_edges.back();
  ctx.info("socket %d: report held after three beats, started %llu cycles after the epoch edge", m,
           static_cast<unsigned long long>(after_edge));
  ctx.check(issues.epoch_edges.size() == edges + 1 && after_edge <= 4,
            "the held report did not start at an epoch edge, so the member's report requests cannot be counted");

  // Check that a request at the next epoch edge waits, and that the one after merges with it
  ctx.check(wait_epoch_edge(b, issues, edges + 2), "no epoch edge while the report was held");
  p.step(200);
  const bool waiting = report_waits(p, m);
  ctx.check(waiting, "socket %d: no report waits after an epoch edge with its transmitter held", m);
  ctx.check(wait_epoch_edge(b, issues, edges + 3), "no second epoch edge while the report was held");
  p.step(kSharePeriod);
  const uint64_t requests = issues.epoch_edges.size() - edges - 1;
  ctx.check(member.holding && member.open, "socket %d: the held report is no longer held", m);
  ctx.info("socket %d: %llu report requests while one report waited; releasing", m,
           static_cast<unsigned long long>(requests));

  // Release, so that the waiting report starts at the edge that takes the held one's last beat
  const size_t sent = member.sent.size();
  const uint64_t starts = member.starts;
  member.release();
  ctx.check(p.wait_until([&]() { return member.sent.size() > sent && member.starts > starts; }, 100),
            "socket %d: the held report and the waiting one did not follow the release", m);
  const uint64_t gap = member.last_start - member.sent[sent].end;
  ctx.check(gap == 1, "socket %d: the waiting report's first beat came %llu cycles after the held one's last, "
            "expected the next cycle", m, static_cast<unsigned long long>(gap));

  // Check that one report carries both requests
  step_before_next_epoch(b, issues, 200);
  const uint64_t extra = member.starts - starts;
  ctx.check(extra == 1, "socket %d: %llu reports started after the held one before the next epoch edge, expected 1",
            m, static_cast<unsigned long long>(extra));
  ctx.check(!report_waits(p, m), "socket %d: a report still waits after the merged one was sent", m);
  ctx.info("socket %d: %llu report after the held one carried %llu requests", m, static_cast<unsigned long long>(extra),
           static_cast<unsigned long long>(requests));
  return extra == 1 && waiting ? requests : 0;
}

// Socket 0 holds the epoch's grant to the member mid-frame over the next two epoch edges, and W of socket 0 is raised
// between them. The grant of the second edge must replace that of the first in the member's slot. Returns the
// number of grants replaced.
int slot_replacement(Context& ctx, ShareBench& b, TxWatch& coord, const IssueWatch& issues) {
  Platform& p = b.p();
  const int m = 1;
  const ShareCoordRef& ref = b.coord->ref;

  // Hold the first grant frame of the next epoch from its third beat
  const size_t edges = issues.epoch_edges.size();
  ctx.check(wait_epoch_edge(b, issues, edges + 1), "no epoch edge after contact");
  coord.plan = {{{0, kUntilReleased}}};
  const size_t first = issues.issued.size();
  ctx.check(p.wait_until([&]() { return coord.holding; }, 2000), "socket 0 sent no grant after the epoch edge");
  ctx.check(issues.issued.size() == first + 1, "%zu grants to socket %d before the held frame, expected 1",
            issues.issued.size() - first, m);
  if (issues.issued.size() != first + 1) return 0;
  const Issued held = issues.issued[first];
  ctx.info("socket 0: grant seq %u value %u to socket %d held after two beats", held.seq, held.value, m);

  // Fill the slot at the next epoch edge
  ctx.check(wait_epoch_edge(b, issues, edges + 2), "no second epoch edge while the grant was held");
  ctx.check(p.wait_until([&]() { return issues.issued.size() > first + 1; }, 2000),
            "no grant to socket %d at the second epoch edge", m);
  const Issued waiting = issues.issued.back();
  const uint64_t starts = coord.starts;
  ctx.info("socket 0: grant seq %u value %u waits in the slot of socket %d", waiting.seq, waiting.value, m);

  // Raise W at socket 0, so that the next epoch's target of the member differs
  p.write_ok(0, share_reg::kWeight, 4);
  b.setup.weight[0] = 4;
  ctx.check(p.wait_until([&]() { return ref.entry(0).seen && ref.entry(0).report.weight == 4; },
                         3 * kSharePeriod),
            "socket 0's report with W 4 did not reach the coordinator");
  ctx.check(issues.epoch_edges.size() == edges + 2, "socket 0's new weight arrived only after the next epoch edge");

  // Issue the newer grant while the older one waits
  ctx.check(wait_epoch_edge(b, issues, edges + 3), "no third epoch edge while the grant was held");
  ctx.check(p.wait_until([&]() { return issues.issued.size() > first + 2; }, 2000),
            "no grant to socket %d at the third epoch edge", m);
  const Issued newer = issues.issued.back();
  const bool replaced = issues.issued.size() == first + 3 && coord.starts == starts && coord.holding;
  ctx.check(replaced, "no grant to socket %d was issued exactly once per epoch edge over a waiting one "
            "(%zu issued, %llu frames started)", m, issues.issued.size() - first,
            static_cast<unsigned long long>(coord.starts - starts));
  ctx.info("socket 0: grant seq %u value %u issued over the waiting seq %u value %u", newer.seq, newer.value,
           waiting.seq, waiting.value);
  if (newer.value == waiting.value)
    ctx.info("the newer grant carries the value of the waiting one, so only its number tells them apart");

  // Check the table with the three grants counted
  p.step(300);
  const SockState state = read_sock_state(b, m);
  const uint32_t pending = p.read(0, share_reg::socket_pending(m)) & kShareMax;
  const ShareCoordRef::Entry& e = ref.entry(m);
  ctx.info("socket %d at socket 0: SOCK_STATE 0x%08x, pending %u; the reference has seq %u, %u unanswered, pending %u",
           m, state.word, pending, e.newest, e.unanswered, e.pending);
  ctx.check(state.newest() == newer.seq && state.newest() == e.newest,
            "SOCK_STATE shows newest seq %u, the newer grant is %u", state.newest(), newer.seq);
  ctx.check(state.unanswered() == e.unanswered && e.unanswered >= 3,
            "SOCK_STATE shows %u unanswered, the reference %u with the held, the replaced and the newer grant",
            state.unanswered(), e.unanswered);
  ctx.check(state.pending() == e.pending_valid && pending == (e.pending_valid ? e.pending : 0),
            "SOCK_PENDING %u (valid %d), the reference %u (valid %d)", pending, state.pending(), e.pending,
            e.pending_valid);
  b.coord->compare_registers(false);

  // Release, so that the slot's grant starts at the edge that takes the held frame's last beat
  coord.plan = {{{1, 1}, {3, 1}}, {{2, 300}}};
  const size_t sent = coord.sent.size();
  const uint64_t taken = p.socket(m).model.share().grants_taken();
  coord.release();
  ctx.info("socket 0 released after %.1f periods", static_cast<double>(p.cycle() - coord.last_start) / kSharePeriod);
  ctx.check(p.wait_until([&]() { return coord.sent.size() >= sent + 2; }, 200),
            "socket 0 did not send the held grant and the waiting one after the release");
  if (coord.sent.size() < sent + 2) return 0;
  const SentFrame& tail = coord.sent[sent];
  const SentFrame& next = coord.sent[sent + 1];
  ctx.check(next.start == tail.end + 1, "the waiting grant's first beat came %llu cycles after the held grant's last",
            static_cast<unsigned long long>(next.start - tail.end));
  ctx.check(tail.crc_ok && tail.frame.seq == held.seq && tail.frame.value == held.value,
            "the held frame carried %s, expected seq %u value %u", tail.frame.text().c_str(), held.seq, held.value);
  ctx.check(next.crc_ok && next.frame.type == kFrameGrant && next.frame.dst == m && next.frame.seq == newer.seq &&
                next.frame.value == newer.value,
            "after the held grant socket 0 sent %s, expected the newer grant seq %u value %u",
            next.frame.text().c_str(), newer.seq, newer.value);

  // Check that the replaced grant never leaves, up to the next epoch edge
  step_before_next_epoch(b, issues, 100);
  int replaced_sent = 0;
  for (const SentFrame& f : coord.sent)
    if (f.start >= held.cycle && f.frame.dst == m && f.frame.seq == waiting.seq) ++replaced_sent;
  ctx.check(replaced_sent == 0, "the replaced grant seq %u was sent %d times", waiting.seq, replaced_sent);
  ctx.check(coord.sent.size() == sent + 2, "socket 0 sent %zu grants after the release before the next epoch edge, "
            "expected the held one and the newer one", coord.sent.size() - sent);

  // Check that the member took both and holds the newer value
  const uint64_t taken_now = p.socket(m).model.share().grants_taken();
  const uint32_t share = p.read(m, share_reg::kShare) & kShareMax;
  ctx.info("socket %d: took %llu grants since the release, S %u", m,
           static_cast<unsigned long long>(taken_now - taken), share);
  ctx.check(taken_now - taken == 2, "socket %d took %llu grants after the release, expected 2", m,
            static_cast<unsigned long long>(taken_now - taken));
  ctx.check(share == newer.value, "socket %d: S %u, the newer grant carries %u", m, share, newer.value);
  return replaced && replaced_sent == 0 ? static_cast<int>(issues.issued.size() - first) - 2 : 0;
}

}  // namespace

// Back-pressure in the middle of frames at socket 0 and at a member, a waiting report that takes a newer request,
// and a waiting grant replaced by a newer one while socket 0's transmitter is held
WK_SCENARIO(share_tx, "transmit stalls in mid-frame, merged report requests and a waiting grant replaced", 1600000) {
  with_share_bench(ctx, 2, tx_timing(), [&](ShareBench& b) {
    Platform& p = b.p();
    if (p.count() != 2) ctx.fail("this scenario is written for two sockets, not %d", p.count());
    const int m = 1;
    p.fabric.keep_log = true;

    // Watch both transmit ports and the issues to the member
    auto coord = std::make_shared<TxWatch>(p, 0);
    auto member = std::make_shared<TxWatch>(p, m);
    auto issues = std::make_shared<IssueWatch>(b, m);
    p.after_edge.push_back([coord, member, issues]() {
      issues->edge();
      coord->edge();
      member->edge();
    });

    // Start, and take the counters and the fabric's counts before any frame
    b.start(kSharePeriod);
    std::vector<LinkCounts> start_counts;
    FabricCounts start_fabric;
    read_quiet(ctx, p, &start_counts, &start_fabric);

    const uint64_t requests = member_stalls(ctx, b, *member, *issues);

    // Wait out the start quiet time
    ctx.check(p.wait_until([&]() { return all_contact(b); }, 70 * kSharePeriod), "not every socket reached contact");
    ctx.info("every socket in contact at period %llu", static_cast<unsigned long long>(share_time(p) / kSharePeriod));

    const int replaced = slot_replacement(ctx, b, *coord, *issues);

    // Check the table and the shares at the first epoch after the release
    b.wait_epochs(1, 1);
    b.coord->compare_registers(true);
    ctx.check(b.compare_shares(true) == 0, "shares not at the reference with W 4 at socket 0");

    // Check that every frame arrived whole and was taken
    std::vector<LinkCounts> end_counts;
    FabricCounts end_fabric;
    if (read_quiet(ctx, p, &end_counts, &end_fabric)) {
      const uint32_t tx0 = end_counts[0].tx - start_counts[0].tx;
      const uint32_t rx0 = end_counts[0].rx - start_counts[0].rx;
      const uint32_t tx1 = end_counts[m].tx - start_counts[m].tx;
      const uint32_t rx1 = end_counts[m].rx - start_counts[m].rx;
      ctx.info("socket 0: tx %u rx %u; socket %d: tx %u rx %u; fabric took %llu down and %llu up", tx0, rx0, m, tx1,
               rx1, static_cast<unsigned long long>(end_fabric.taken_down - start_fabric.taken_down),
               static_cast<unsigned long long>(end_fabric.taken_up - start_fabric.taken_up));
      ctx.check(tx0 == end_fabric.taken_down - start_fabric.taken_down && tx0 == rx1,
                "socket 0 sent %u grants, the fabric took %llu and socket %d took %u", tx0,
                static_cast<unsigned long long>(end_fabric.taken_down - start_fabric.taken_down), m, rx1);
      ctx.check(tx1 == end_fabric.taken_up - start_fabric.taken_up && tx1 == rx0,
                "socket %d sent %u reports, the fabric took %llu and socket 0 took %u", m, tx1,
                static_cast<unsigned long long>(end_fabric.taken_up - start_fabric.taken_up), rx0);
      ctx.check(rx1 == end_fabric.delivered_down - start_fabric.delivered_down &&
                    rx0 == end_fabric.delivered_up - start_fabric.delivered_up,
                "the receivers took other counts than the fabric delivered");
      for (int s = 0; s < p.count(); ++s)
        ctx.check(end_counts[s].drops == 0, "socket %d dropped %u frames", s, end_counts[s].drops);
    }
    int cut = 0;
    for (const Fabric::Record& r : p.fabric.taken_log)
      if (r.beats != kFrameBeats || r.lost || r.corrupted) ++cut;
    ctx.check(cut == 0, "the fabric took %d frames that were short, lost or corrupted", cut);
    for (const TxWatch* watch : {coord.get(), member.get()}) {
      int bad = 0;
      for (const SentFrame& f : watch->sent)
        if (!f.crc_ok) ++bad;
      ctx.check(bad == 0, "socket %d sent %d frames with a bad CRC", watch->socket, bad);
    }

    // Check that this run reached both cases at the ports
    for (const TxWatch* watch : {coord.get(), member.get()}) {
      ctx.info("socket %d: %zu frames, %llu beats held mid-frame in %llu one-cycle and %llu long spells, longest %llu",
               watch->socket, watch->sent.size(), static_cast<unsigned long long>(watch->stalled_mid),
               static_cast<unsigned long long>(watch->spells_one), static_cast<unsigned long long>(watch->spells_long),
               static_cast<unsigned long long>(watch->longest));
      ctx.check(watch->spells_one > 0 && watch->spells_long > 0,
                "socket %d: back-pressure in mid-frame of one cycle and of a long spell not both reached",
                watch->socket);
    }
    ctx.info("%d grants replaced in their slot, %llu report requests merged into one waiting report", replaced,
             static_cast<unsigned long long>(requests));
    ctx.check(replaced >= 1, "no waiting grant was replaced by a newer one");
    ctx.check(requests >= 2, "no report request was merged into a waiting report");
  });
}
