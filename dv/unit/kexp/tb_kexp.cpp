// Key expansion unit test
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_kexp.h"
#include "tb_util.h"
#include "verilated.h"

namespace {

constexpr int kLanes = 24;
constexpr int kLineCoefs = 256;
constexpr int kCoefBits = 36;
constexpr int kBlockBytes = 168;
constexpr double kRateTarget = 168.0;
// A lane idles only when two lanes finish in one cycle, because the command
// port takes one command per cycle
constexpr double kRateFloor = 0.999;

// Command fields, LSB first
constexpr int kTagLsb = 0;
constexpr int kLognLsb = 12;
constexpr int kQLsb = 17;
constexpr int kKeysetLsb = 53;
constexpr int kDigitLsb = 61;
constexpr int kSlotLsb = 69;
constexpr int kSeedLsb = 85;

struct Command {
  unsigned tag;
  unsigned logn;
  uint64_t q;
  unsigned keyset;
  unsigned digit;
  unsigned slot;
  unsigned blocks;
  std::string seed_hex;
  std::vector<uint64_t> values;
  // Run state
  uint64_t accepted_at = 0;
  uint64_t done_at = 0;
  bool in_flight = false;
  bool done = false;
  std::vector<int> writes;
  unsigned lines() const { return (1u << logn) / kLineCoefs; }
};

struct Group {
  std::string name;
  std::vector<Command> commands;
};

std::vector<Group> load_cases(const char* path) {
  std::ifstream in(path);
  std::vector<Group> groups;
  if (!in) return groups;
  std::string word;
  int count = 0;
  in >> word >> count;
  for (int g = 0; g < count; g++) {
    Group group;
    int commands = 0;
    in >> word >> group.name >> commands;
    for (int c = 0; c < commands; c++) {
      Command cmd;
      std::string q_hex;
      in >> word >> cmd.tag >> cmd.logn >> q_hex >> cmd.keyset >> cmd.digit >> cmd.slot >> cmd.blocks >> cmd.seed_hex;
      cmd.q = std::stoull(q_hex, nullptr, 16);
      cmd.values.resize(1u << cmd.logn);
      for (auto& value : cmd.values) {
        std::string hex;
        in >> hex;
        value = std::stoull(hex, nullptr, 16);
      }
      group.commands.push_back(cmd);
    }
    groups.push_back(group);
  }
  return groups;
}

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : context_(context), top_(new Vtb_kexp(context)), rng_(20261220) {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->cmd_valid = 0;
    top_->spad_wr_req_ready = 0;
    top_->eval();
  }
  ~Bench() { top_->final(); }

  uint64_t cycle() const { return cycle_; }
  uint64_t rounds() const { return rounds_; }
  uint64_t stalls() const { return stalls_; }
  // Rounds run by every lane up to the start of a cycle
  uint64_t rounds_at(uint64_t cycle) const { return round_trace_[cycle]; }
  uint64_t errors() const { return errors_; }
  std::mt19937_64& rng() { return rng_; }

  void error(const std::string& what) {
    if (errors_ < 20) std::printf("  ERROR cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
    errors_++;
  }

  void reset(int cycles) {
    top_->rst_n = 0;
    for (int i = 0; i < cycles; i++) {
      top_->cmd_valid = rng_() % 2;
      top_->spad_wr_req_ready = rng_() % 2;
      top_->clk = 0;
      top_->eval();
      if (i > 0 && (top_->cmd_ready || top_->spad_wr_req_valid || top_->done_valid)) {
        error("port active during reset");
      }
      edge();
    }
    top_->rst_n = 1;
    top_->cmd_valid = 0;
  }

  // Run a group: issue every command, check every line and completion
  bool run(Group& group, double cmd_rate, double ready_rate, uint64_t limit, int reset_after = -1) {
    uint64_t errors_before = errors_;
    owner_.clear();
    for (size_t i = 0; i < group.commands.size(); i++) {
      Command& cmd = group.commands[i];
      cmd.writes.assign(cmd.lines(), 0);
      cmd.in_flight = cmd.done = false;
      for (unsigned k = 0; k < cmd.lines(); k++) owner_[cmd.slot + k] = static_cast<int>(i);
    }
    std::uniform_real_distribution<double> coin(0.0, 1.0);
    size_t next = 0;
    size_t finished = 0;
    bool offering = false;
    uint64_t start = cycle_;
    uint64_t last_report = cycle_;
    while (finished < group.commands.size() && cycle_ - start < limit) {
      if (reset_after >= 0 && cycle_ - start == static_cast<uint64_t>(reset_after)) {
        // Drop everything in flight and run the whole group again
        reset(3);
        std::printf("  %s: reset at cycle %llu with %zu commands done\n", group.name.c_str(),
                    (unsigned long long)(cycle_ - start), finished);
        reset_after = -1;
        for (auto& cmd : group.commands) {
          cmd.writes.assign(cmd.lines(), 0);
          cmd.in_flight = cmd.done = false;
        }
        next = 0;
        finished = 0;
        offering = true;
      }
      if (!offering && next < group.commands.size() && coin(rng_) < cmd_rate) offering = true;
      if (offering) drive_command(group.commands[next]);
      top_->cmd_valid = offering;
      top_->spad_wr_req_ready = coin(rng_) < ready_rate;
      top_->clk = 0;
      top_->eval();

      if (offering && top_->cmd_ready) {
        Command& cmd = group.commands[next];
        cmd.in_flight = true;
        cmd.accepted_at = cycle_;
        next++;
        offering = false;
      }
      if (top_->spad_wr_req_valid && top_->spad_wr_req_ready) check_write(group);
      if (top_->done_valid) {
        if (check_done(group, top_->done_tag)) finished++;
      }
      edge();
      if (cycle_ - last_report >= 20000) {
        last_report = cycle_;
        std::printf("  %s: %llu cycles, %zu of %zu commands done\n", group.name.c_str(),
                    (unsigned long long)(cycle_ - start), finished, group.commands.size());
        std::fflush(stdout);
      }
    }
    if (finished < group.commands.size()) {
      error(group.name + ": " + std::to_string(group.commands.size() - finished) + " commands never completed");
    }
    top_->cmd_valid = 0;
    return errors_ == errors_before;
  }

 private:
  void edge() {
    rounds_ += top_->rounds;
    stalls_ += top_->stalls;
    round_trace_.push_back(rounds_);
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    cycle_++;
    // Count checker failures as test errors and keep running
    if (context_->gotError()) {
      error("checker assertion failed");
      context_->gotError(false);
    }
  }

  void drive_command(const Command& cmd) {
    for (int i = 0; i < 11; i++) top_->cmd_data[i] = 0;
    set_bits(top_->cmd_data, kTagLsb, 12, cmd.tag);
    set_bits(top_->cmd_data, kLognLsb, 5, cmd.logn);
    set_bits(top_->cmd_data, kQLsb, 36, cmd.q);
    set_bits(top_->cmd_data, kKeysetLsb, 8, cmd.keyset);
    set_bits(top_->cmd_data, kDigitLsb, 8, cmd.digit);
    set_bits(top_->cmd_data, kSlotLsb, 16, cmd.slot);
    // Seed hex is most significant byte first
    for (int byte = 0; byte < 32; byte++) {
      int pos = (31 - byte) * 2;
      uint64_t value = std::stoul(cmd.seed_hex.substr(pos, 2), nullptr, 16);
      set_bits(top_->cmd_data, kSeedLsb + 8 * byte, 8, value);
    }
  }

  void check_write(Group& group) {
    unsigned slot = top_->spad_wr_req_slot;
    auto it = owner_.find(slot);
    if (it == owner_.end()) {
      error("write to slot " + std::to_string(slot) + " outside every limb");
      return;
    }
    Command& cmd = group.commands[it->second];
    unsigned line = slot - cmd.slot;
    if (!cmd.in_flight) {
      error("write to slot " + std::to_string(slot) + " of a command not in flight");
      return;
    }
    if (++cmd.writes[line] > 1) error("line " + std::to_string(line) + " of tag " + std::to_string(cmd.tag) + " written twice");
    for (int c = 0; c < kLineCoefs; c++) {
      uint64_t got = get_bits(top_->spad_wr_req_wdata, c * kCoefBits, kCoefBits);
      uint64_t want = cmd.values[line * kLineCoefs + c];
      if (got != want) {
        char text[160];
        std::snprintf(text, sizeof text, "tag %u line %u coefficient %d: got %llx, expected %llx", cmd.tag, line, c,
                      (unsigned long long)got, (unsigned long long)want);
        error(text);
        return;
      }
    }
  }

  bool check_done(Group& group, unsigned tag) {
    for (auto& cmd : group.commands) {
      if (cmd.tag != tag || !cmd.in_flight) continue;
      cmd.in_flight = false;
      cmd.done = true;
      cmd.done_at = cycle_;
      for (unsigned k = 0; k < cmd.lines(); k++) {
        if (cmd.writes[k] != 1) {
          error("tag " + std::to_string(tag) + " done with line " + std::to_string(k) + " written " +
                std::to_string(cmd.writes[k]) + " times");
          break;
        }
      }
      return true;
    }
    error("completion for tag " + std::to_string(tag) + " not in flight");
    return false;
  }

  VerilatedContext* context_;
  std::unique_ptr<Vtb_kexp> top_;
  std::mt19937_64 rng_;
  std::map<unsigned, int> owner_;
  uint64_t cycle_ = 0;
  uint64_t errors_ = 0;
  uint64_t rounds_ = 0;
  uint64_t stalls_ = 0;
  std::vector<uint64_t> round_trace_{0};
};

int passed = 0;
int failed = 0;

void verdict(const std::string& name, bool ok) {
  std::printf("%s %s\n", ok ? "PASS" : "FAIL", name.c_str());
  std::fflush(stdout);
  (ok ? passed : failed)++;
}

// Keccak output in the window where commands were waiting for a lane
double saturated_rate(const Bench& bench, const Group& group, uint64_t& window) {
  uint64_t from = group.commands[kLanes].accepted_at;
  uint64_t to = group.commands.back().accepted_at;
  window = to - from;
  double rounds = static_cast<double>(bench.rounds_at(to) - bench.rounds_at(from));
  return window ? rounds * kBlockBytes / 24.0 / static_cast<double>(window) : 0.0;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  const char* cases = argc > 1 && argv[1][0] != '+' ? argv[1] : "build/kexp/cases.txt";
  std::vector<Group> groups = load_cases(cases);
  if (groups.empty()) {
    std::printf("cannot read %s\n0 passed, 1 failed\n", cases);
    return 1;
  }
  Bench bench(context.get());
  std::printf("key expansion test, %zu groups from %s\n", groups.size(), cases);
  bench.reset(4);

  for (auto& group : groups) {
    uint64_t errors_before = bench.errors();
    if (group.name == "directed_high" || group.name == "directed_low") {
      bench.run(group, 1.0, 1.0, 200000);
    } else if (group.name == "random_mix") {
      bench.run(group, 0.3, 0.6, 400000);
    } else if (group.name == "rate") {
      uint64_t stalls_before = bench.stalls();
      bench.run(group, 1.0, 1.0, 400000);
      uint64_t window = 0;
      double rate = saturated_rate(bench, group, window);
      double needed = 0.0;
      for (const auto& cmd : group.commands) needed += cmd.blocks * kBlockBytes;
      uint64_t span = group.commands.back().done_at - group.commands.front().accepted_at;
      std::printf("  rate: %.2f SHAKE bytes per cycle over %llu saturated cycles (target %.0f)\n", rate,
                  (unsigned long long)window, kRateTarget);
      std::printf("  rate: %.2f needed bytes per cycle over the whole group, %llu lane-cycles waiting for a sampler\n",
                  needed / static_cast<double>(span), (unsigned long long)(bench.stalls() - stalls_before));
      if (rate < kRateFloor * kRateTarget) bench.error("rate below target");
    } else if (group.name == "backpressure") {
      bench.run(group, 1.0, 0.05, 1000000);
    } else if (group.name == "large_limbs") {
      bench.run(group, 1.0, 0.5, 1000000);
    } else if (group.name == "reset_traffic") {
      bench.run(group, 0.8, 0.7, 400000, 1500);
    } else {
      bench.run(group, 0.5, 0.5, 400000);
    }
    bool ok = bench.errors() == errors_before;
    std::printf("  %s: %zu commands, %llu cycles so far\n", group.name.c_str(), group.commands.size(),
                (unsigned long long)bench.cycle());
    verdict(group.name, ok);
  }

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
