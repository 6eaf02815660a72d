// Top-level testbench
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "top_tests.h"

#ifndef GB_TB_KSR
#define GB_TB_KSR 0
#endif
#ifndef GB_TB_SPAD_ROWS
#define GB_TB_SPAD_ROWS 4864
#endif

using gbtb::Env;

namespace {

// Value of +name=value on the command line, or def
std::string plusarg(int argc, char** argv, const char* name, const char* def) {
  std::string key = std::string("+") + name + "=";
  for (int i = 1; i < argc; i++)
    if (std::strncmp(argv[i], key.c_str(), key.size()) == 0) return argv[i] + key.size();
  return def;
}

bool selected(const std::string& list, const char* name) {
  std::string padded = "," + list + ",";
  return padded.find(std::string(",") + name + ",") != std::string::npos;
}

}  // namespace

int main(int argc, char** argv) {
  std::string suite = plusarg(argc, argv, "suite", "quick");
  std::string tests = plusarg(argc, argv, "tests", "");
  uint64_t seed = std::strtoull(plusarg(argc, argv, "seed", "1").c_str(), nullptr, 0);
  uint32_t lat_max = uint32_t(std::strtoul(plusarg(argc, argv, "lat_max", "300").c_str(), nullptr, 0));
  std::string known = plusarg(argc, argv, "known", "");
  std::string checkpoint_dir = plusarg(argc, argv, "checkpoint_dir", "");
  double checkpoint_minutes =
      std::strtod(plusarg(argc, argv, "checkpoint_minutes", "30").c_str(), nullptr);
  bool resume = plusarg(argc, argv, "resume", "0") != "0";

  Env env(argc, argv, GB_TB_KSR != 0, GB_TB_SPAD_ROWS, seed);
  for (auto* s : {&env.ct, &env.key0, &env.key1}) s->cfg.lat_max = lat_max;
  std::printf("gb_top testbench: KSR=%d SPAD_ROWS=%d seed %llu, memory latency 1..%u\n",
              GB_TB_KSR, GB_TB_SPAD_ROWS, (unsigned long long)seed, lat_max);

  // A resumed run continues the one test of its checkpoint
  if (!checkpoint_dir.empty()) env.checkpoint_setup(checkpoint_dir, checkpoint_minutes);
  std::string at = plusarg(argc, argv, "checkpoint_at", "");
  for (size_t p = 0; p < at.size();) {
    size_t end = at.find(',', p);
    if (end == std::string::npos) end = at.size();
    env.checkpoint_cycles.push_back(std::strtoull(at.substr(p, end - p).c_str(), nullptr, 0));
    p = end + 1;
  }
  env.stop_cycle = std::strtoull(plusarg(argc, argv, "stop_at", "0").c_str(), nullptr, 0);
  std::string resume_test;
  if (resume) {
    try {
      resume_test = env.restore_checkpoint(checkpoint_dir);
    } catch (const std::exception& e) {
      std::printf("cannot resume from %s: %s\n", checkpoint_dir.c_str(), e.what());
      return 1;
    }
    std::printf("restored %s/latest: test %s at cycle %llu\n", checkpoint_dir.c_str(),
                resume_test.c_str(), (unsigned long long)env.cycle);
  }

  int passed = 0, failed = 0, known_failed = 0, skipped = 0;
  for (const gbtb::TestDef& t : gbtb::all_tests()) {
    bool run = tests.empty() ? (suite == "all" || t.long_suite == (suite == "long"))
                             : selected(tests, t.name);
    if (resume) run = resume_test == t.name;
    if (!run) continue;
    if (t.ksr_only && !env.ksr) {
      std::printf("[%s] not run: needs the KSR build\n", t.name);
      skipped++;
      continue;
    }
    if (env.resumed) {
      std::printf("[%s] resumed at cycle %llu\n", t.name, (unsigned long long)env.cycle);
    } else {
      std::printf("[%s] start at cycle %llu\n", t.name, (unsigned long long)env.cycle);
      env.begin_test();
      env.marks.clear();
      env.marks["start"] = env.cycle;
    }
    std::fflush(stdout);
    env.test_name = t.name;
    uint64_t c0 = env.marks["start"];
    try {
      t.run(env);
    } catch (const gbtb::Stopped& e) {
      std::printf("[%s] STOPPED: %s; continue it with +resume=1\n", t.name, e.what());
      return 2;
    } catch (const gbtb::Timeout& e) {
      env.fail(e.what());
    } catch (const std::exception& e) {
      env.fail(std::string("exception: ") + e.what());
    }
    env.collect_violations();
    env.resumed = false;
    if (env.ok()) {
      passed++;
      std::printf("[%s] PASS (%llu cycles)\n", t.name, (unsigned long long)(env.cycle - c0));
      if (selected(known, t.name))
        std::printf("    %s is listed as a known failure but passed; remove it from the list\n", t.name);
    } else {
      failed++;
      bool is_known = selected(known, t.name);
      if (is_known) known_failed++;
      std::printf("[%s] %s (%llu cycles)\n", t.name, is_known ? "KNOWN FAIL" : "FAIL",
                  (unsigned long long)(env.cycle - c0));
      for (const std::string& f : env.failures()) std::printf("    %s\n", f.c_str());
      std::printf("    records of this test:\n");
      for (const gbtb::SeenRecord& r : env.records)
        std::printf("      %s start %llu end %llu\n", r.rec.str().c_str(),
                    (unsigned long long)r.start, (unsigned long long)r.end);
    }
    std::printf("    AXI: ct %llu/%llu read/write beats, key %llu read beats, outstanding "
                "read %u/%u/%u write %u\n",
                (unsigned long long)env.ct.read_beats, (unsigned long long)env.ct.write_beats,
                (unsigned long long)(env.key0.read_beats + env.key1.read_beats),
                env.ct.max_reads_outstanding, env.key0.max_reads_outstanding,
                env.key1.max_reads_outstanding, env.ct.max_writes_outstanding);
    std::fflush(stdout);
  }
  if (known_failed)
    std::printf("%d of the failures are known issues listed in dv/known_failures.txt\n", known_failed);
  if (skipped) std::printf("%d tests not run in this build\n", skipped);
  std::printf("%d passed, %d failed, %d skipped\n", passed, failed, skipped);
  return failed > known_failed || !passed ? 1 : 0;
}
