// Plant models
#include "plants.h"

#include <algorithm>
#include <cmath>

namespace wk {

int vf_vid_needed(const VfTable& table, int ratio) {
  if (ratio <= table[0].ratio) return -1;
  int need = 1 << 20;
  for (const VfPoint& point : table) {
    if (point.ratio >= ratio) need = std::min(need, static_cast<int>(point.vid));
  }
  return need;
}

bool vf_supports(const VfTable& table, int vid, int ratio) { return vid >= vf_vid_needed(table, ratio); }

int cores_in_domain(int domain) {
  int count = 0;
  for (int core = 0; core < kNumCores; ++core) count += domain_of_core(core) == domain;
  return count;
}

// Responder

void Responder::drive(std::mt19937_64& rng, bool cmd_valid, bool& ready, bool& rsp_valid,
                      uint8_t& rsp_code, bool& rsp_error) {
  switch (ready_mode) {
    case ReadyMode::Always:
      ready_now_ = true;
      break;
    case ReadyMode::Random:
      ready_now_ = std::uniform_real_distribution<double>(0.0, 1.0)(rng) < ready_probability;
      break;
    case ReadyMode::Delay:
      ready_now_ = cmd_valid && valid_cycles_ >= ready_delay;
      break;
    case ReadyMode::Never:
      ready_now_ = false;
      break;
  }
  ready = ready_now_;

  // Pick this cycle's response: a due answer first, else a stray
  respond_now_ = false;
  stray_now_ = false;
  rsp_valid = false;
  rsp_code = static_cast<uint8_t>(value);
  rsp_error = false;
  if (!jobs_.empty()) {
    const Job& job = jobs_.front();
    if (job.reached && job.wait == 0) {
      respond_now_ = true;
      if (!job.inject.no_answer) {
        rsp_valid = true;
        rsp_error = job.inject.error;
      }
    }
  }
  if (!rsp_valid && !strays_.empty() && strays_.front().delay == 0) {
    stray_now_ = true;
    stray_out_ = strays_.front();
    rsp_valid = true;
    rsp_code = static_cast<uint8_t>(stray_out_.code);
    rsp_error = stray_out_.error;
  }
}

void Responder::tick(std::mt19937_64& rng, bool cmd_valid, uint8_t cmd_code, bool ready_driven) {
  // Retire the response given in this cycle
  if (respond_now_) {
    const Job& job = jobs_.front();
    if (!job.inject.no_answer) {
      ++answered;
      if (job.inject.error) ++errors_sent;
    }
    jobs_.pop_front();
  }
  if (stray_now_) {
    strays_.pop_front();
    ++strays_sent;
  }
  for (Stray& s : strays_) {
    if (s.delay > 0) --s.delay;
  }

  // Work on the oldest command
  if (!jobs_.empty()) {
    Job& job = jobs_.front();
    if (!job.reached) {
      const bool moves = job.inject.apply;
      const int goal = std::max(job.code, floor_code);
      if (!moves || value == goal) {
        job.reached = true;
        job.wait = response_delay + job.inject.late;
      } else if (slew) {
        if (++job.timer >= step_cycles) {
          job.timer = 0;
          value += goal > value ? 1 : -1;
        }
      } else if (++job.timer >= lock_delay) {
        value = goal;
      }
    } else if (job.wait > 0) {
      --job.wait;
    }
  }

  // Accept a command at this edge
  const bool transfer = cmd_valid && ready_driven;
  if (transfer) {
    Job job;
    job.code = cmd_code;
    if (!injections_.empty()) {
      job.inject = injections_.front();
      injections_.pop_front();
    } else if (error_probability > 0.0 &&
               std::uniform_real_distribution<double>(0.0, 1.0)(rng) < error_probability) {
      job.inject.error = true;
      job.inject.apply = false;
    }
    jobs_.push_back(job);
    ++accepted;
  }
  valid_cycles_ = (cmd_valid && !transfer) ? valid_cycles_ + 1 : 0;
}

// Plants

Plants::Plants()
    : sites(kNumSites), req_level(kNumCores, 0), boost_req(kNumCores, false),
      activity(kNumCores, 0.5) {
  for (int s = 0; s < kNumSites; ++s) sites[s].home = s % kNumDomains;
  for (int d = 0; d < kNumDomains; ++d) {
    vr[d].slew = true;
    vr[d].step_cycles = 2;
    cg[d].slew = false;
    cg[d].lock_delay = 6;
    temp[d] = 300;
  }
  set_pdn(f_res, q, r_ohms);
}

void Plants::set_pdn(double f_res_hz, double q_value, double r) {
  f_res = f_res_hz;
  q = q_value;
  r_ohms = r;
  // Low-pass biquad by the bilinear transform with prewarping, unity DC gain
  const double w0 = 2.0 * M_PI * f_res / 400e6;
  const double alpha = std::sin(w0) / (2.0 * q);
  const double cosw = std::cos(w0);
  const double a0 = 1.0 + alpha;
  b0_ = (1.0 - cosw) / 2.0 / a0;
  b1_ = (1.0 - cosw) / a0;
  b2_ = b0_;
  a1_ = -2.0 * cosw / a0;
  a2_ = (1.0 - alpha) / a0;
}

double Plants::pdn_step(Site& site, double amps) {
  const double in = r_ohms * amps;
  const double out = b0_ * in + b1_ * site.x1 + b2_ * site.x2 - a1_ * site.y1 - a2_ * site.y2;
  site.x2 = site.x1;
  site.x1 = in;
  site.y2 = site.y1;
  site.y1 = out;
  site.droop_volts = out;
  return out;
}

void Plants::set_vf_floor(const VfTable& table) {
  for (int d = 0; d < kNumDomains; ++d) {
    vr[d].floor_code = table[0].vid;
    if (vr[d].value < table[0].vid) vr[d].value = table[0].vid;
  }
}

void Plants::set_domain(int domain, int vid, int ratio) {
  vr[domain].value = vid;
  cg[domain].value = ratio;
}

void Plants::drive(std::mt19937_64& rng, PortSample& s, int64_t dut_cycle) {
  // Cores
  static const double kThrottleScale[4] = {1.0, 0.6, 0.3, 0.05};
  domain_amps.fill(0.0);
  for (int c = 0; c < kNumCores; ++c) {
    const int d = domain_of_core(c);
    const double amps = activity[c] * (amps_base + amps_per_ratio * cg[d].value) *
                        kThrottleScale[s.core_throttle[c] & 3];
    domain_amps[d] += amps;
    s.core_req_level[c] = req_level[c] & 7;
    s.core_boost_req[c] = boost_req[c];
    uint8_t events = 0;
    for (int k = 0; k < 4; ++k) {
      lfsr_ ^= lfsr_ << 13;
      lfsr_ ^= lfsr_ >> 7;
      lfsr_ ^= lfsr_ << 17;
      const int count = static_cast<int>((lfsr_ & 0xff) * activity[c] * 4.0 / 256.0);
      events |= static_cast<uint8_t>(std::min(count, 3) << (2 * k));
    }
    s.core_events[c] = events;
  }

  // Sensors through the PDN of each site's home domain
  std::normal_distribution<double> gauss(0.0, 1.0);
  for (int i = 0; i < kNumSites; ++i) {
    Site& site = sites[i];
    const double out = pdn_step(site, domain_amps[site.home]);
    double volts = domain_volts(site.home) - out;
    double code = (volts - kSenseBaseVolts) / kSenseLsbVolts - site.extra_droop_codes;
    if (site.noise_codes > 0.0) code += site.noise_codes * gauss(rng);
    int rounded = static_cast<int>(std::lround(code));
    rounded = std::clamp(rounded, 0, 1023);
    const bool stuck = dut_cycle >= site.stuck_from && dut_cycle < site.stuck_to;
    if (!stuck) site.last_code = static_cast<uint16_t>(rounded);
    bool valid = true;
    if (dut_cycle >= site.miss_from && dut_cycle < site.miss_to) valid = false;
    if (site.miss_probability > 0.0 &&
        std::uniform_real_distribution<double>(0.0, 1.0)(rng) < site.miss_probability) {
      valid = false;
    }
    s.sense_code[i] = site.last_code;
    s.sense_valid[i] = valid;
  }

  // Thermal inputs
  for (int d = 0; d < kNumDomains; ++d) s.domain_temp[d] = temp[d];
  s.therm_trip = therm_trip;

  // LDO fault pins
  ldo.drive(s);

  // Regulators and clock generators
  for (int d = 0; d < kNumDomains; ++d) {
    bool ready = false, valid = false, error = false;
    uint8_t code = 0;
    vr[d].drive(rng, s.vr_cmd_valid[d], ready, valid, code, error);
    s.vr_cmd_ready[d] = ready;
    s.vr_rsp_valid[d] = valid;
    s.vr_rsp_vid[d] = code;
    s.vr_rsp_error[d] = error;
    cg[d].drive(rng, s.cg_cmd_valid[d], ready, valid, code, error);
    s.cg_cmd_ready[d] = ready;
    s.cg_rsp_valid[d] = valid;
    s.cg_rsp_ratio[d] = code & 0x3f;
    s.cg_rsp_error[d] = error;
  }
}

void Plants::tick(std::mt19937_64& rng, const PortSample& s) {
  for (int d = 0; d < kNumDomains; ++d) {
    rail_during[d] = vr[d].value;
    ratio_during[d] = cg[d].value;
  }

  // Nothing transfers while the block is in reset
  for (int d = 0; d < kNumDomains; ++d) {
    vr[d].tick(rng, s.rst_n && s.vr_cmd_valid[d], s.vr_cmd_vid[d], s.vr_cmd_ready[d]);
    cg[d].tick(rng, s.rst_n && s.cg_cmd_valid[d], s.cg_cmd_ratio[d], s.cg_cmd_ready[d]);
  }

  // Core LDOs see the rails before and after the edge
  std::vector<int> rail_after(kNumDomains);
  for (int d = 0; d < kNumDomains; ++d) rail_after[d] = vr[d].value;
  ldo.tick(s, rail_during, rail_after);

  // Clock generators stretch the cycle stretch_latency after the request
  const uint64_t in_force = s.cycle + stretch_latency;
  for (uint64_t c = stretch_known_; c < in_force; ++c)
    for (int d = 0; d < kNumDomains; ++d) stretch_record_[d][c % kStretchDepth] = 0;
  for (int d = 0; d < kNumDomains; ++d)
    stretch_record_[d][in_force % kStretchDepth] = s.rst_n && s.clk_stretch[d] ? 1 : 0;
  stretch_known_ = std::max(stretch_known_, in_force + 1);
  for (int d = 0; d < kNumDomains; ++d) stretched_cycles[d] += stretched(d, s.cycle) ? 1 : 0;
}

}  // namespace wk
