// Power allocation reference

#include "alloc_ref.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <random>
#include <sstream>
#include <stdexcept>

namespace wk {

namespace {

using u128 = unsigned __int128;

constexpr int kDomains = 8;
constexpr int kLevels = 8;
constexpr uint32_t kBudgetMax = (1u << 22) - 1;
constexpr uint64_t kLambdaSteps = 256;
constexpr uint64_t kLambdaTop = 65535 * kLambdaSteps + 255;
constexpr uint64_t kScaleSteps = 65536;
constexpr uint64_t kScaleTop = 65535;

// Per-core terms of a pass
struct Terms {
  int cores = 0;
  std::array<uint8_t, 8> req{};
  std::vector<uint64_t> demand;
  std::vector<uint64_t> minimum;
  std::vector<uint64_t> weight;
  uint64_t min_sum = 0;
};

void validate(const AllocInput& in) {
  const int n = in.num_cores;
  if (n < 1 || n > 64) throw std::invalid_argument("alloc_ref: num_cores must be 1 to 64");
  const size_t size = static_cast<size_t>(n);
  if (in.min.size() != size || in.weight.size() != size || in.req_level.size() != size ||
      in.boost_req.size() != size)
    throw std::invalid_argument("alloc_ref: per-core vector size differs from num_cores");
  if (in.budget > kBudgetMax) throw std::invalid_argument("alloc_ref: budget wider than 22 bits");
  for (uint8_t level : in.req_level)
    if (level >= kLevels) throw std::invalid_argument("alloc_ref: requested level above 7");
}

Terms prepare(const AllocInput& in) {
  Terms t;
  t.cores = in.num_cores;
  t.demand.resize(t.cores);
  t.minimum.resize(t.cores);
  t.weight.resize(t.cores);

  // Requested level per domain
  for (int c = 0; c < t.cores; ++c) {
    const int d = alloc_core_domain(c, t.cores);
    t.req[d] = std::max<uint8_t>(t.req[d], in.req_level[c]);
  }

  // Demand, minimum in force, weight
  for (int c = 0; c < t.cores; ++c) {
    t.demand[c] = in.power[t.req[alloc_core_domain(c, t.cores)]];
    t.minimum[c] = std::min<uint64_t>(in.min[c], t.demand[c]);
    t.weight[c] = in.weight[c];
    t.min_sum += t.minimum[c];
  }
  return t;
}

// Water-fill test at lambda = k / 256, scaled by 256 to stay in integers
bool fill_fits(const Terms& t, uint64_t budget, uint64_t k) {
  u128 sum = 0;
  for (int c = 0; c < t.cores; ++c) {
    const u128 headroom = static_cast<u128>(t.demand[c] - t.minimum[c]) * kLambdaSteps;
    const u128 share = static_cast<u128>(k) * t.weight[c];
    sum += std::min(headroom, share);
  }
  return sum <= static_cast<u128>(budget - t.min_sum) * kLambdaSteps;
}

// Scale test at s = j / 65536
bool scale_fits(const Terms& t, uint64_t budget, uint64_t j) {
  u128 sum = 0;
  for (int c = 0; c < t.cores; ++c) sum += static_cast<u128>(j) * t.minimum[c];
  return sum <= static_cast<u128>(budget) * kScaleSteps;
}

// Largest grid index in [0, top] for which fits holds; fits(0) always holds
template <typename Fits>
uint64_t search_grid(uint64_t top, Fits fits) {
  uint64_t low = 0;
  uint64_t high = top;
  while (low < high) {
    const uint64_t mid = low + (high - low + 1) / 2;
    if (fits(mid))
      low = mid;
    else
      high = mid - 1;
  }
  return low;
}

// Grants before boost, one entry per core, wide
std::vector<uint64_t> fill_grants(const Terms& t, uint64_t budget, bool* scaled) {
  std::vector<uint64_t> grant(t.cores);
  if (budget >= t.min_sum) {
    *scaled = false;
    const uint64_t k = search_grid(kLambdaTop, [&](uint64_t x) { return fill_fits(t, budget, x); });
    for (int c = 0; c < t.cores; ++c) {
      const uint64_t share = (k * t.weight[c]) / kLambdaSteps;
      grant[c] = t.minimum[c] + std::min(t.demand[c] - t.minimum[c], share);
    }
  } else {
    *scaled = true;
    const uint64_t j = search_grid(kScaleTop, [&](uint64_t x) { return scale_fits(t, budget, x); });
    for (int c = 0; c < t.cores; ++c) grant[c] = (j * t.minimum[c]) / kScaleSteps;
  }
  return grant;
}

// Boost walk over the cores from the rotating start
void boost_walk(const AllocInput& in, std::vector<uint64_t>& grant, std::vector<bool>& ack, uint64_t& running) {
  const int n = in.num_cores;
  ack.assign(n, false);
  running = 0;
  for (uint64_t g : grant) running += g;
  const int start = static_cast<int>(in.pass_index % static_cast<uint32_t>(n));
  for (int step = 0; step < n; ++step) {
    const int c = (start + step) % n;
    if (!in.boost_req[c]) continue;
    if (running + in.quantum > in.budget) continue;
    ack[c] = true;
    grant[c] += in.quantum;
    running += in.quantum;
  }
}

// Target level from the granted sum of each domain
std::array<uint8_t, 8> targets(const AllocInput& in, const std::array<uint8_t, 8>& req,
                               const std::vector<uint64_t>& grant) {
  std::array<uint8_t, 8> target{};
  for (int d = 0; d < kDomains; ++d) {
    const int members = alloc_domain_cores(d, in.num_cores);
    if (members == 0) continue;
    uint64_t granted = 0;
    for (int c = 0; c < in.num_cores; ++c)
      if (alloc_core_domain(c, in.num_cores) == d) granted += grant[c];
    for (int l = req[d]; l >= 0; --l) {
      if (static_cast<uint64_t>(in.power[l]) * members <= granted) {
        target[d] = static_cast<uint8_t>(l);
        break;
      }
    }
  }
  return target;
}

// Exact fluid share bound, as a fraction num / den of lambda, and whether
// every core is saturated (lambda unbounded)
struct Fluid {
  bool unbounded = false;
  u128 num = 0;
  u128 den = 1;
};

Fluid fluid_lambda(const Terms& t, uint64_t budget) {
  Fluid f;
  const uint64_t rest = budget - t.min_sum;
  std::vector<int> open;
  uint64_t headroom_sum = 0;
  for (int c = 0; c < t.cores; ++c) {
    if (t.weight[c] == 0 || t.demand[c] == t.minimum[c]) continue;
    open.push_back(c);
    headroom_sum += t.demand[c] - t.minimum[c];
  }
  if (headroom_sum <= rest) {
    f.unbounded = true;
    return f;
  }

  // Saturate cores in order of their breakpoint e / w
  std::sort(open.begin(), open.end(), [&](int a, int b) {
    return static_cast<u128>(t.demand[a] - t.minimum[a]) * t.weight[b] <
           static_cast<u128>(t.demand[b] - t.minimum[b]) * t.weight[a];
  });
  u128 saturated = 0;
  u128 weight_left = 0;
  for (int c : open) weight_left += t.weight[c];
  for (int c : open) {
    const u128 headroom = t.demand[c] - t.minimum[c];
    // lambda = (rest - saturated) / weight_left reaches this breakpoint?
    if ((static_cast<u128>(rest) - saturated) * t.weight[c] >= headroom * weight_left) {
      saturated += headroom;
      weight_left -= t.weight[c];
    } else {
      break;
    }
  }
  f.num = static_cast<u128>(rest) - saturated;
  f.den = weight_left;
  return f;
}

std::string core_message(const char* what, int core, uint64_t seen, uint64_t expected) {
  std::ostringstream s;
  s << what << " core " << core << ": " << seen << " expected " << expected;
  return s.str();
}

}  // namespace

int alloc_core_domain(int core, int num_cores) { return core * kDomains / num_cores; }

int alloc_domain_cores(int domain, int num_cores) {
  int count = 0;
  for (int c = 0; c < num_cores; ++c)
    if (alloc_core_domain(c, num_cores) == domain) ++count;
  return count;
}

AllocResult alloc_ref(const AllocInput& in) {
  validate(in);
  const Terms t = prepare(in);

  AllocResult r;
  std::vector<uint64_t> grant = fill_grants(t, in.budget, &r.scaled);
  uint64_t running = 0;
  boost_walk(in, grant, r.boost_ack, running);

  r.target = targets(in, t.req, grant);
  for (int d = 0; d < kDomains; ++d) r.req[d] = alloc_domain_cores(d, in.num_cores) ? t.req[d] : 0;

  // A boosted grant above 16 bits is outside the specification; saturate it
  r.grant.resize(in.num_cores);
  for (int c = 0; c < in.num_cores; ++c) r.grant[c] = static_cast<uint16_t>(std::min<uint64_t>(grant[c], 0xFFFF));
  r.grant_sum = static_cast<uint32_t>(running);
  return r;
}

std::string alloc_ref_check(const AllocInput& in, const AllocResult& out) {
  validate(in);
  const Terms t = prepare(in);
  const int n = in.num_cores;
  if (out.grant.size() != static_cast<size_t>(n) || out.boost_ack.size() != static_cast<size_t>(n))
    return "result vectors have the wrong size";

  // Budget sum
  uint64_t total = 0;
  for (uint16_t g : out.grant) total += g;
  if (total != out.grant_sum) return "grant_sum differs from the sum of the grants";
  if (total > in.budget) return "grants sum above the budget";

  // Grants before boost
  std::vector<uint64_t> base(n);
  for (int c = 0; c < n; ++c) {
    const uint64_t boost = out.boost_ack[c] ? in.quantum : 0;
    if (out.grant[c] < boost) return core_message("grant below the quantum of an acknowledged", c, out.grant[c], boost);
    base[c] = out.grant[c] - boost;
  }

  // Fill or scale, against the closed form of the grid index
  const bool scaled = in.budget < t.min_sum;
  if (scaled != out.scaled) return "scaled flag wrong";
  if (scaled) {
    const uint64_t j = std::min<uint64_t>(kScaleTop, (static_cast<u128>(in.budget) * kScaleSteps) / t.min_sum);
    for (int c = 0; c < n; ++c) {
      // Fluid share s* m with s* = B / M
      if (static_cast<u128>(base[c]) * t.min_sum > static_cast<u128>(in.budget) * t.minimum[c])
        return core_message("scaled grant above the fluid share,", c, base[c], t.minimum[c]);
      const uint64_t expect = (j * t.minimum[c]) / kScaleSteps;
      if (base[c] != expect) return core_message("scaled grant", c, base[c], expect);
    }
  } else {
    const Fluid f = fluid_lambda(t, in.budget);
    uint64_t k = kLambdaTop;
    if (!f.unbounded) k = std::min<uint64_t>(kLambdaTop, static_cast<uint64_t>((f.num * kLambdaSteps) / f.den));
    for (int c = 0; c < n; ++c) {
      const uint64_t headroom = t.demand[c] - t.minimum[c];
      if (base[c] < t.minimum[c]) return core_message("grant below the minimum in force,", c, base[c], t.minimum[c]);
      if (base[c] > t.demand[c]) return core_message("grant above the demand,", c, base[c], t.demand[c]);
      // Fluid share m + min(e, lambda* w)
      if (!f.unbounded && static_cast<u128>(base[c] - t.minimum[c]) * f.den > f.num * t.weight[c])
        return core_message("grant above the fluid share,", c, base[c], t.minimum[c]);
      const uint64_t expect = t.minimum[c] + std::min<uint64_t>(headroom, (k * t.weight[c]) / kLambdaSteps);
      if (base[c] != expect) return core_message("filled grant", c, base[c], expect);
    }
  }

  // Boost rule along the walk
  uint64_t running = 0;
  for (uint64_t g : base) running += g;
  for (int step = 0; step < n; ++step) {
    const int c = static_cast<int>((in.pass_index + static_cast<uint32_t>(step)) % static_cast<uint32_t>(n));
    const bool admit = in.boost_req[c] && running + in.quantum <= in.budget;
    if (admit != out.boost_ack[c]) return core_message("boost acknowledge", c, out.boost_ack[c], admit);
    if (admit) running += in.quantum;
  }

  // Requested and target levels
  for (int d = 0; d < kDomains; ++d) {
    const int members = alloc_domain_cores(d, n);
    const uint8_t req = members ? t.req[d] : 0;
    if (out.req[d] != req) return core_message("requested level of domain", d, out.req[d], req);
    uint64_t granted = 0;
    for (int c = 0; c < n; ++c)
      if (alloc_core_domain(c, n) == d) granted += out.grant[c];
    uint8_t target = 0;
    for (int l = 0; members && l <= req; ++l)
      if (static_cast<uint64_t>(in.power[l]) * members <= granted) target = static_cast<uint8_t>(l);
    if (out.target[d] != target) return core_message("target level of domain", d, out.target[d], target);
  }
  return "";
}

int alloc_ref_selftest() {
  int failures = 0;
  auto expect = [&](bool ok, const std::string& what) {
    if (!ok) {
      std::printf("alloc_ref selftest FAIL: %s\n", what.c_str());
      ++failures;
    }
  };
  auto blank = [](int n) {
    AllocInput in;
    in.num_cores = n;
    in.min.assign(n, 0);
    in.weight.assign(n, 1);
    in.req_level.assign(n, 0);
    in.boost_req.assign(n, false);
    return in;
  };

  // Weighted example: fluid share 76.3 for the heavy core
  {
    AllocInput in = blank(32);
    in.power.fill(200);
    in.weight[0] = 100;
    in.budget = 100;
    const AllocResult r = alloc_ref(in);
    expect(r.grant[0] == 76, "heavy core granted " + std::to_string(r.grant[0]) + ", expected 76");
    for (int c = 1; c < 32; ++c) expect(r.grant[c] == 0, "light core granted above 0");
    expect(!r.scaled, "weighted example scaled");
    expect(alloc_ref_check(in, r).empty(), "weighted example: " + alloc_ref_check(in, r));

    // Check the check: a grant of 99 is above the fluid share
    AllocResult wrong = r;
    wrong.grant[0] = 99;
    wrong.grant_sum += 23;
    expect(!alloc_ref_check(in, wrong).empty(), "a heavy grant of 99 passed the check");
  }

  // Minimums scaled by one half
  {
    AllocInput in = blank(4);
    in.power.fill(200);
    in.min.assign(4, 100);
    in.budget = 200;
    const AllocResult r = alloc_ref(in);
    expect(r.scaled, "scaled flag clear with the budget below the minimums");
    for (int c = 0; c < 4; ++c) expect(r.grant[c] == 50, "scaled grant not 50");
    expect(alloc_ref_check(in, r).empty(), "scaled example: " + alloc_ref_check(in, r));
  }

  // Ample budget reaches the requested level with one idle core per domain
  {
    AllocInput in = blank(32);
    for (int l = 0; l < 8; ++l) in.power[l] = static_cast<uint16_t>(100 * (l + 1));
    for (int c = 0; c < 32; ++c) in.req_level[c] = (c % 4 == 3) ? 0 : 7;
    in.budget = 32 * 800;
    const AllocResult r = alloc_ref(in);
    for (int d = 0; d < 8; ++d) expect(r.target[d] == 7 && r.req[d] == 7, "domain target not 7 with ample budget");
    expect(r.grant_sum == 32 * 800, "ample budget grant sum");
  }

  // Zero demand
  {
    AllocInput in = blank(64);
    in.budget = 1000;
    in.quantum = 10;
    in.boost_req.assign(64, true);
    in.pass_index = 70;
    const AllocResult r = alloc_ref(in);
    int acks = 0;
    for (int c = 0; c < 64; ++c) acks += r.boost_ack[c];
    expect(acks == 64 && r.grant_sum == 640, "zero demand boosts");
  }

  // Boost rotation: three quanta fit, starting at core pass_index mod 4
  {
    AllocInput in = blank(4);
    in.budget = 30;
    in.quantum = 10;
    in.boost_req.assign(4, true);
    in.pass_index = 5;
    const AllocResult r = alloc_ref(in);
    expect(!r.boost_ack[0] && r.boost_ack[1] && r.boost_ack[2] && r.boost_ack[3], "boost rotation start");
  }

  // Random inputs against the closed form
  std::mt19937_64 rng(7);
  for (int trial = 0; trial < 3000; ++trial) {
    const int n = (trial % 3 == 0) ? 4 : (trial % 3 == 1) ? 32 : 64;
    AllocInput in = blank(n);
    const uint32_t cap = (rng() % 2) ? 2000 : 60000;
    for (int l = 0; l < 8; ++l) in.power[l] = static_cast<uint16_t>(rng() % cap);
    std::sort(in.power.begin(), in.power.end());
    for (int c = 0; c < n; ++c) {
      in.min[c] = static_cast<uint16_t>(rng() % (cap / 2 + 1));
      in.weight[c] = static_cast<uint8_t>((rng() % 4 == 0) ? rng() % 3 : rng() % 256);
      in.req_level[c] = static_cast<uint8_t>(rng() % 8);
      in.boost_req[c] = rng() % 2;
    }
    in.quantum = static_cast<uint16_t>(rng() % 200);
    in.budget = static_cast<uint32_t>(rng() % (static_cast<uint64_t>(n) * cap + 1));
    in.pass_index = static_cast<uint32_t>(rng() % 1000);
    const AllocResult r = alloc_ref(in);
    const std::string why = alloc_ref_check(in, r);
    expect(why.empty(), "random trial " + std::to_string(trial) + ": " + why);
  }
  return failures;
}

}  // namespace wk
