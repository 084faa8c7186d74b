// wk_sim command line
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <string>

#include "harness.h"

namespace {

void usage() {
  std::printf(
      "usage: wk_sim --scenario NAME [--seed N] [--cores N] [--sites N] [--bins N]\n"
      "              [--cycles N] [--progress N] [--opt key=value ...] [+verilator+...]\n"
      "              [--pl-short W] [--pl-long W] [--cur-limit A] [--window-ms N]\n"
      "              [--f-res HZ] [--q Q] [--decim R] [--block N]\n"
      "              [--lead CYCLES] [--width W] [--snr DB]\n"
      "       wk_sim --list\n");
}

int finish(const std::string& name, const std::string& reason) {
  if (reason.empty()) {
    std::printf("PASS %s\n", name.c_str());
    return 0;
  }
  std::printf("FAIL %s: %s\n", name.c_str(), reason.c_str());
  return 1;
}

}  // namespace

int main(int argc, char** argv) {
  wk::Options options;
  bool list = false;
  std::string error;

  // Parse the command line
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) {
        error = "missing value after " + arg;
        return "";
      }
      return argv[++i];
    };
    auto check_size = [&](const char* what, int built) {
      const std::string text = value();
      if (!text.empty() && std::atoi(text.c_str()) != built) {
        error = std::string(what) + " " + text + " does not match this build (" +
                std::to_string(built) + "); run the wk_sim of that build";
      }
    };
    if (arg.rfind("+", 0) == 0) {
      options.plusargs.push_back(arg);
    } else if (arg == "--list") {
      list = true;
    } else if (arg == "--scenario") {
      options.scenario = value();
    } else if (arg == "--seed") {
      options.seed = std::strtoull(value().c_str(), nullptr, 0);
    } else if (arg == "--cycles") {
      options.cycles = std::strtoull(value().c_str(), nullptr, 0);
    } else if (arg == "--progress") {
      options.progress = std::atoi(value().c_str());
    } else if (arg == "--cores") {
      check_size("--cores", wk::kNumCores);
    } else if (arg == "--sites") {
      check_size("--sites", wk::kNumSites);
    } else if (arg == "--bins") {
      check_size("--bins", wk::kNumBins);
    } else if (arg == "--pl-short" || arg == "--pl-long" || arg == "--cur-limit" ||
               arg == "--window-ms") {
      // Capping settings, read by the capping scenarios
      std::string key = arg.substr(2);
      std::replace(key.begin(), key.end(), '-', '_');
      options.values[key] = value();
    } else if (arg == "--opt") {
      const std::string text = value();
      const size_t eq = text.find('=');
      if (eq == std::string::npos) {
        error = "--opt takes key=value, got " + text;
      } else {
        options.values[text.substr(0, eq)] = text.substr(eq + 1);
      }
    } else if (arg == "--f-res") {
      options.values["f_res"] = value();
    } else if (arg == "--q") {
      options.values["q"] = value();
    } else if (arg == "--decim") {
      options.values["decim"] = value();
    } else if (arg == "--block") {
      options.values["block"] = value();
    } else if (arg == "--lead" || arg == "--width" || arg == "--snr") {
      // Stretch settings and the sensor tone-to-noise ratio, read by the phase scenarios
      options.values[arg.substr(2)] = value();
    } else if (arg == "-h" || arg == "--help") {
      usage();
      return 0;
    } else if (arg.rfind("--", 0) == 0 && i + 1 < argc && argv[i + 1][0] != '-') {
      // Options of scenarios of later units, kept for their message
      options.values[arg.substr(2)] = argv[++i];
    } else {
      error = "unknown argument " + arg;
    }
  }

  if (list) {
    for (const wk::ScenarioInfo& info : wk::scenarios()) {
      std::printf("%-24s %s\n", info.name.c_str(), info.summary.c_str());
    }
    return 0;
  }
  const std::string name = options.scenario.empty() ? "(none)" : options.scenario;
  if (options.scenario.empty() && error.empty()) error = "no --scenario given";
  if (!error.empty()) {
    usage();
    return finish(name, error);
  }

  // Find the scenario
  const wk::ScenarioInfo* found = nullptr;
  for (const wk::ScenarioInfo& info : wk::scenarios()) {
    if (info.name == name) found = &info;
  }
  if (!found) return finish(name, "no such scenario (wk_sim --list shows them)");

  const uint64_t limit = options.cycles ? options.cycles : found->cycle_limit;
  std::printf("wk_sim: scenario %s, seed %llu, cores %d, sites %d, bins %d, cycle limit %llu\n",
              name.c_str(), static_cast<unsigned long long>(options.seed), wk::kNumCores,
              wk::kNumSites, wk::kNumBins, static_cast<unsigned long long>(limit));
  std::fflush(stdout);

  // Run it
  std::string reason;
  wk::Context ctx(options, limit);
  try {
    ctx.reset(4);
    found->fn(ctx);

    // Hooks may hold the scenario's locals, so drop them before the tail cycles
    ctx.before_edge.clear();
    ctx.after_edge.clear();
    ctx.step(8);
  } catch (const wk::Abort& abort) {
    reason = abort.what();
  } catch (const std::exception& ex) {
    reason = std::string("exception: ") + ex.what();
  }

  // Verdict
  std::printf("wk_sim: %llu cycles, model errors %d, invariant violations %llu, check failures %zu\n",
              static_cast<unsigned long long>(ctx.cycle()), ctx.model.errors(),
              static_cast<unsigned long long>(ctx.checks.violations), ctx.failures().size());
  for (const std::string& text : ctx.checks.messages) std::printf("  invariant: %s\n", text.c_str());
  const auto& model_messages = ctx.model.messages();
  for (size_t i = 0; i < model_messages.size() && i < 10; ++i) {
    std::printf("  model: %s\n", model_messages[i].c_str());
  }
  if (reason.empty() && !ctx.failures().empty()) reason = ctx.failures().front();
  if (reason.empty() && ctx.checks.violations) reason = "invariant: " + ctx.checks.messages.front();
  if (reason.empty() && ctx.model.errors() != 0) {
    reason = "reference model: " +
             (model_messages.empty() ? std::string("errors reported") : model_messages.front());
  }
  return finish(name, reason);
}
