// Coordinator edges seen at the top
#include <algorithm>
#include <memory>

#include "scn_share_coord_edges.h"

namespace wk {

EdgeWatch::EdgeWatch(ShareBench& bench) : bench_(bench) {
  bench_.p().after_edge.push_back([this]() { edge(); });
}

void EdgeWatch::edge() {
  const PortSample& s = bench_.p().socket(0).last();
  if (!s.rst_n) {
    tx_beats_.clear();
    tx_index_ = -1;
    rx_beats_.clear();
    rx_open_ = false;
    return;
  }
  const int64_t cycle = now();

  // Follow grant frames at the transmit port
  if (s.link_tx_valid && s.link_tx_sof && tx_index_ < 0) {
    EdgeGrant g;
    g.dst = (s.link_tx_data >> 4) & 0xF;
    g.first = cycle;
    grants.push_back(g);
    tx_index_ = static_cast<int>(grants.size()) - 1;
    tx_beats_.clear();
  }
  if (s.link_tx_valid && s.link_tx_ready && tx_index_ >= 0) {
    tx_beats_.push_back(s.link_tx_data);
    if (tx_beats_.size() == static_cast<size_t>(kFrameBeats)) {
      EdgeGrant& g = grants[static_cast<size_t>(tx_index_)];
      FrameBeats beats{};
      std::copy(tx_beats_.begin(), tx_beats_.end(), beats.begin());
      g.crc_ok = LinkFrame::decode(beats, &g.frame);
      g.sent = cycle;
      tx_index_ = -1;
      tx_beats_.clear();
    }
  }

  // Follow frames at the receive port, as socket 0 takes them
  if (s.link_rx_valid) {
    if (s.link_rx_sof) {
      rx_beats_.assign(1, s.link_rx_data);
      rx_open_ = true;
    } else if (rx_open_) {
      rx_beats_.push_back(s.link_rx_data);
    }
    if (rx_open_ && on_rx_beat) on_rx_beat(rx_beats_, cycle);
    if (rx_open_ && rx_beats_.size() == static_cast<size_t>(kFrameBeats)) {
      EdgeReport r;
      FrameBeats beats{};
      std::copy(rx_beats_.begin(), rx_beats_.end(), beats.begin());
      r.crc_ok = LinkFrame::decode(beats, &r.frame);
      r.last = cycle;
      reports.push_back(r);
      rx_open_ = false;
      rx_beats_.clear();
    }
  }

  // Start each read in the cycle before its first access
  for (EdgeRead* read : reads_) {
    if (read->pushed) continue;
    if (cycle > read->first - 2) {
      read->missed = true;
      read->pushed = true;
      read->done = true;
      continue;
    }
    if (cycle != read->first - 2) continue;
    read->pushed = true;
    ApbOp op;
    op.write = false;
    op.addr = read->addr;
    op.done = [read](const ApbResult& result) {
      read->result = result;
      read->done = true;
    };
    bench_.p().socket(read->socket).apb.push(op);
  }
}

void EdgeWatch::step_to(int64_t cycle) {
  while (now() < cycle) bench_.p().step();
}

std::vector<const EdgeGrant*> EdgeWatch::grants_to(int s, int64_t from) const {
  std::vector<const EdgeGrant*> out;
  for (const EdgeGrant& g : grants)
    if (g.dst == s && g.first >= from) out.push_back(&g);
  return out;
}

const EdgeGrant* EdgeWatch::last_started(int s, int64_t until) const {
  const EdgeGrant* found = nullptr;
  for (const EdgeGrant& g : grants)
    if (g.dst == s && g.first <= until) found = &g;
  return found;
}

const EdgeGrant* EdgeWatch::wait_grant(int s, uint64_t max_cycles) {
  const int64_t from = now() + 1;
  const EdgeGrant* found = nullptr;
  bench_.p().wait_until(
      [&]() {
        const std::vector<const EdgeGrant*> list = grants_to(s, from);
        if (list.empty() || list.front()->sent < 0) return false;
        found = list.front();
        return true;
      },
      max_cycles);
  return found;
}

EdgeRead* EdgeWatch::schedule(int s, uint16_t addr, int64_t first, const std::string& label) {
  owned_.push_back(std::make_unique<EdgeRead>());
  EdgeRead* read = owned_.back().get();
  read->socket = s;
  read->addr = addr;
  read->first = first;
  read->label = label;
  reads_.push_back(read);
  return read;
}

void EdgeWatch::finish_read(EdgeRead* read) {
  Context& ctx = bench_.p().main();
  uint64_t guard = 0;
  while (!read->done && ++guard < 1000000) bench_.p().step();
  reads_.erase(std::remove(reads_.begin(), reads_.end(), read), reads_.end());
  if (read->missed) ctx.fail("%s: the read at cycle %lld was scheduled too late", read->label.c_str(),
                             static_cast<long long>(read->first));
  if (!read->done) ctx.fail("%s: the read did not complete", read->label.c_str());
  const int64_t first = read->result.dut_cycle - 1;
  if (read->result.error || read->result.aborted || first != read->first)
    ctx.fail("%s: read of 0x%04x had its first access in cycle %lld, wanted %lld%s", read->label.c_str(),
             read->addr, static_cast<long long>(first), static_cast<long long>(read->first),
             read->result.error ? ", with PSLVERR" : "");
}

uint32_t EdgeWatch::read_at(int s, uint16_t addr, int64_t first, const std::string& label) {
  EdgeRead* read = schedule(s, addr, first, label);
  finish_read(read);
  return read->result.rdata;
}

std::vector<LogEntry> EdgeWatch::drain_log() {
  std::vector<LogEntry> entries;
  Platform& p = bench_.p();
  for (int n = 0; n < 200; ++n) {
    const uint32_t low = p.read(0, WK_PCU_LOG_DATA_LO);
    const LogEntry e = log_entry(low, p.read(0, WK_PCU_LOG_DATA_HI));
    if (e.type == 0) break;
    entries.push_back(e);
  }
  return entries;
}

int edge_offset(Context& ctx) {
  const int offset = static_cast<int>(ctx.opt.get_int("offset", 0));
  if (offset != 0 && offset != 1) ctx.fail("--opt offset=%d: expected 0 or 1", offset);
  return offset;
}

void expect_edge_read(Context& ctx, const EdgeRead& read, int offset, uint32_t mask, uint32_t before,
                      uint32_t after) {
  const uint32_t seen = read.result.rdata & mask;
  const uint32_t expected = (offset == 0 ? before : after) & mask;
  ctx.info("  %s: 0x%08x read in cycle %lld (%s the edge), expected 0x%08x", read.label.c_str(), seen,
           static_cast<long long>(read.first), offset == 0 ? "before" : "after", expected);
  ctx.check(seen == expected, "%s: read 0x%08x in cycle %lld, expected 0x%08x %s the edge (0x%08x on the other side)",
            read.label.c_str(), seen, static_cast<long long>(read.first), expected, offset == 0 ? "before" : "after",
            (offset == 0 ? after : before) & mask);
}

void expect_event_time(Context& ctx, const std::vector<LogEntry>& entries, uint16_t kind, int s, int64_t time,
                       const char* what) {
  int found = 0;
  int64_t seen = -1;
  for (const LogEntry& e : entries) {
    if (e.type != ShareRef::kEventType || (e.data & 7) != kind || e.index != s) continue;
    ++found;
    if (seen < 0) seen = e.time;
  }
  ctx.info("  %s of socket %d: %d in the log, TIME %lld, expected %lld", what, s, found, static_cast<long long>(seen),
           static_cast<long long>(time));
  ctx.check(found == 1, "%s of socket %d: %d entries in the log, expected one", what, s, found);
  ctx.check(seen == static_cast<int64_t>(static_cast<uint32_t>(time)),
            "%s of socket %d logged with TIME %lld, expected %lld, one edge after the event's edge", what, s,
            static_cast<long long>(seen), static_cast<long long>(time));
}

}  // namespace wk
