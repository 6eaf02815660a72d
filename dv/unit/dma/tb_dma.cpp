// gb_dma testbench
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vgb_dma.h"
#include "tb_util.h"
#include "verilated.h"

namespace {

constexpr int kBeatBytes = 64;
constexpr int kLineCoefs = 256;
constexpr int kCoefBits = 36;
constexpr int kLineWords = 288;
constexpr int kBeatWords = 16;
constexpr int kSpadReadLatency = 4;
constexpr int kImageBeats = 520;
constexpr int kImageBursts = 33;
constexpr uint32_t kImageId = 2;
constexpr int kBurstBeats = 16;
constexpr int kBurstBytes = kBurstBeats * kBeatBytes;
constexpr int kMaxBursts = 32;
constexpr uint64_t kCoefMask = (1ull << kCoefBits) - 1;

uint64_t seed_offset = 0;

constexpr int kOkay = 0;
constexpr int kSlvErr = 2;
constexpr int kDecErr = 3;

constexpr int kPortCt = 0;
constexpr int kPortKey0 = 1;
constexpr int kPortKey1 = 2;
const char* const kPortName[3] = {"ct", "key0", "key1"};

using Beat = std::array<uint8_t, kBeatBytes>;
using Line = std::vector<uint64_t>;

int rank_of(int resp) { return (resp & 2) ? resp : kOkay; }
int worst_of(int a, int b) { return std::max(rank_of(a), rank_of(b)); }

uint64_t mix64(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

struct Rng {
  std::mt19937_64 gen;
  explicit Rng(uint64_t seed) : gen(seed + seed_offset) {}
  uint64_t u64() { return gen(); }
  int range(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(gen); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(gen) < p; }
};

// Reference packing, bit by bit: coefficient c occupies bits 36c..36c+35 of the limb
std::vector<uint8_t> pack_limb(const std::vector<uint64_t>& coefs) {
  std::vector<uint8_t> bytes(coefs.size() * kCoefBits / 8, 0);
  for (size_t c = 0; c < coefs.size(); c++) {
    for (int b = 0; b < kCoefBits; b++) {
      size_t bit = c * kCoefBits + b;
      if ((coefs[c] >> b) & 1) bytes[bit / 8] |= uint8_t(1u << (bit % 8));
    }
  }
  return bytes;
}

std::vector<uint64_t> unpack_limb(const std::vector<uint8_t>& bytes, size_t count) {
  std::vector<uint64_t> coefs(count, 0);
  for (size_t c = 0; c < count; c++) {
    for (int b = 0; b < kCoefBits; b++) {
      size_t bit = c * kCoefBits + b;
      if ((bytes[bit / 8] >> (bit % 8)) & 1) coefs[c] |= 1ull << b;
    }
  }
  return coefs;
}

// Byte-addressed memory, unwritten beats hold a pattern of their address
struct Memory {
  std::unordered_map<uint64_t, Beat> beats;
  Beat read(uint64_t addr) const {
    auto it = beats.find(addr >> 6);
    if (it != beats.end()) return it->second;
    Beat beat;
    for (int w = 0; w < 8; w++) {
      uint64_t v = mix64((addr & ~63ull) + 8 * w);
      for (int i = 0; i < 8; i++) beat[w * 8 + i] = uint8_t(v >> (8 * i));
    }
    return beat;
  }
  void write(uint64_t addr, const Beat& beat) { beats[addr >> 6] = beat; }
  std::vector<uint8_t> read_bytes(uint64_t addr, size_t count) const {
    std::vector<uint8_t> out(count);
    for (size_t i = 0; i < count; i += kBeatBytes) {
      Beat beat = read(addr + i);
      std::memcpy(&out[i], beat.data(), std::min<size_t>(kBeatBytes, count - i));
    }
    return out;
  }
};

struct Timing {
  double ar_ready = 0.7;
  double r_valid = 0.85;
  double aw_ready = 0.7;
  double w_ready = 0.85;
  double b_valid = 0.85;
  int lat_min = 1;
  int lat_max = 500;
  bool interleave = true;
  double spad_wr_grant = 0.6;
  double spad_rd_grant = 0.6;
};

struct Burst {
  uint32_t id;
  uint64_t addr;
  int len;
  int beat;
  uint64_t due;
  int resp;
};

// One AXI4 slave port: reads on every port, writes on the ciphertext port
struct SlavePort {
  std::vector<Burst> reads;
  bool r_on = false;
  size_t r_index = 0;
  std::deque<Burst> writes;
  std::vector<Burst> responses;
  bool b_on = false;
  size_t b_index = 0;
  bool ar_ready = false, aw_ready = false, w_ready = false;
  uint64_t r_beats = 0, r_first = 0, r_last = 0;
  uint64_t w_beats = 0, w_first = 0, w_last = 0;
  uint64_t max_reads = 0, max_writes = 0;
  uint64_t r_held = 0;
  std::vector<std::string> errors;

  void clear() {
    reads.clear();
    r_on = false;
    writes.clear();
    responses.clear();
    b_on = false;
  }
  void clear_stats() { r_beats = w_beats = 0; max_reads = max_writes = 0; r_held = 0; }

  // Oldest burst of each ID that is due
  static bool eligible(const std::vector<Burst>& list, size_t i, uint64_t now) {
    if (list[i].due > now) return false;
    for (size_t j = 0; j < i; j++)
      if (list[j].id == list[i].id) return false;
    return true;
  }
  static bool pick(const std::vector<Burst>& list, uint64_t now, bool interleave, Rng& rng,
                   size_t& out) {
    if (!interleave) {
      for (size_t i = 0; i < list.size(); i++)
        if (list[i].beat > 0) {
          out = i;
          return true;
        }
    }
    std::vector<size_t> cand;
    for (size_t i = 0; i < list.size(); i++)
      if (eligible(list, i, now)) cand.push_back(i);
    if (cand.empty()) return false;
    out = cand[rng.range(0, int(cand.size()) - 1)];
    return true;
  }
};

struct Command {
  int tag;
  bool write;
  int port;
  int logn;
  uint32_t slot;
  uint64_t addr;
  int resp;
  std::vector<uint64_t> coefs;
};

struct Counters {
  int checks = 0;
  int failures = 0;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed), context_(new VerilatedContext), dut_(nullptr) {
    context_->fatalOnError(false);
    dut_.reset(new Vgb_dma(context_.get()));
  }
  ~Bench() { dut_->final(); }

  Timing timing;
  Memory memory;
  std::map<uint64_t, int> error_bursts;
  uint64_t cycle = 0;
  Counters count;
  int print_base = 0;

  // Checks
  void check(bool ok, const char* what, long a = 0, long b = 0) {
    count.checks++;
    if (!ok) {
      count.failures++;
      if (count.failures - print_base <= 12)
        std::printf("    mismatch at cycle %lu: %s (%ld, %ld)\n", (unsigned long)cycle, what, a, b);
    }
  }
  // Assertion failures raise the context's error count
  bool assertion_failed() {
    bool failed = context_->gotError() || context_->errorCount() != errors_seen_;
    errors_seen_ = context_->errorCount();
    context_->gotError(false);
    context_->gotFinish(false);
    return failed;
  }

  // Scratchpad model
  std::unordered_map<uint32_t, Line> spad;
  std::deque<std::pair<uint64_t, uint32_t>> spad_reads;
  uint64_t spad_writes = 0;

  void fill_line(uint32_t slot, bool poison) {
    Line line(kLineCoefs);
    for (auto& c : line) c = poison ? kCoefMask : (rng_.u64() & kCoefMask);
    spad[slot] = line;
  }

  // Traffic
  std::deque<Command> cmd_queue;
  std::map<int, Command> in_flight;
  std::deque<int> port_order[3];
  int next_tag = 0;
  int done_count = 0;
  int error_completions = 0;
  int client_errors = 0;

  struct ClientRequest {
    uint64_t addr;
    Beat data;
  };
  std::deque<ClientRequest> desc_queue, stat_queue, img_queue;
  bool desc_open = false, stat_open = false, img_open = false;
  ClientRequest desc_now{}, stat_now{}, img_now{};
  int img_beat = 0;
  int desc_done = 0, stat_done = 0, img_done = 0;

  // Image cancel: a cancelled read drains its bursts until img_busy falls
  struct CancelRecord {
    uint64_t pulse;
    uint64_t fall;
    uint64_t last_rlast;
    int bursts_at_pulse;
    int beats_at_pulse;
    int bursts;
    int drained;
  };
  bool img_drain = false;
  int img_issued = 0;
  int img_out = 0;
  int img_rlasts = 0;
  uint64_t img_pulse = 0, img_last_rlast = 0;
  int img_pulse_bursts = 0, img_pulse_beats = 0, img_drained = 0;
  int img_cancelled = 0, img_dropped = 0, img_ignored = 0;
  std::vector<CancelRecord> cancel_log;
  void pulse_cancel() { cancel_next_ = true; }
  void offer_img(uint64_t addr) {
    check(!img_holding_, "image request offered while another is held");
    img_queue.push_front({addr, {}});
    img_holding_ = true;
  }
  const Vgb_dma& dut() const { return *dut_; }

  int burst_resp(uint64_t burst_addr) const {
    auto it = error_bursts.find(burst_addr);
    return it == error_bursts.end() ? kOkay : it->second;
  }
  static int bursts_of(int logn) { return 9 << (logn - 11); }
  static uint64_t limb_bytes(int logn) { return uint64_t(9) << (logn - 1); }

  void queue_read(int port, int logn, uint32_t slot, uint64_t addr) {
    Command cmd{next_tag, false, port, logn, slot, addr, kOkay, {}};
    next_tag = (next_tag + 1) & 0xFFF;
    cmd_queue.push_back(cmd);
  }
  void queue_write(int logn, uint32_t slot, uint64_t addr) {
    Command cmd{next_tag, true, kPortCt, logn, slot, addr, kOkay, {}};
    next_tag = (next_tag + 1) & 0xFFF;
    int lines = 1 << (logn - 8);
    for (int k = 0; k < lines; k++) fill_line(slot + k, false);
    cmd_queue.push_back(cmd);
  }
  void queue_desc(uint64_t addr) { desc_queue.push_back({addr, {}}); }
  void queue_img(uint64_t addr) { img_queue.push_back({addr, {}}); }
  void queue_stat(uint64_t addr) {
    ClientRequest req{addr, {}};
    for (auto& b : req.data) b = uint8_t(rng_.u64());
    stat_queue.push_back(req);
  }

  bool idle() const {
    return cmd_queue.empty() && in_flight.empty() && !cmd_holding_ && desc_queue.empty() &&
           stat_queue.empty() && img_queue.empty() && !desc_open && !stat_open && !img_open &&
           !desc_holding_ && !stat_holding_ && !img_holding_ && !img_drain;
  }

  // Record what an accepted command must produce
  void accept(Command cmd) {
    int lines = 1 << (cmd.logn - 8);
    size_t n = size_t(1) << cmd.logn;
    cmd.resp = kOkay;
    for (int b = 0; b < bursts_of(cmd.logn); b++)
      cmd.resp = worst_of(cmd.resp, burst_resp(cmd.addr + uint64_t(b) * kBurstBytes));
    if (cmd.write) {
      cmd.coefs.resize(n);
      for (int k = 0; k < lines; k++)
        std::copy(spad[cmd.slot + k].begin(), spad[cmd.slot + k].end(), cmd.coefs.begin() + k * kLineCoefs);
    } else {
      cmd.coefs = unpack_limb(memory.read_bytes(cmd.addr, limb_bytes(cmd.logn)), n);
      for (int k = 0; k < lines; k++) fill_line(cmd.slot + k, true);
    }
    port_order[cmd.port].push_back(cmd.tag);
    in_flight[cmd.tag] = cmd;
  }

  void complete(int tag, int resp) {
    auto it = in_flight.find(tag);
    check(it != in_flight.end(), "completion for an unknown tag", tag);
    if (it == in_flight.end()) return;
    const Command& cmd = it->second;
    check(!port_order[cmd.port].empty() && port_order[cmd.port].front() == tag,
          "completion out of order on its port", tag, port_order[cmd.port].empty() ? -1 : port_order[cmd.port].front());
    auto& order = port_order[cmd.port];
    order.erase(std::find(order.begin(), order.end(), tag));
    check(resp == cmd.resp, "completion response", resp, cmd.resp);
    if (resp != kOkay) error_completions++;
    int lines = 1 << (cmd.logn - 8);
    if (cmd.write) {
      std::vector<uint8_t> expect = pack_limb(cmd.coefs);
      std::vector<uint8_t> got = memory.read_bytes(cmd.addr, expect.size());
      size_t bad = 0;
      while (bad < expect.size() && expect[bad] == got[bad]) bad++;
      check(bad == expect.size(), "written limb differs from the packing at byte", long(bad), tag);
    } else {
      int bad_line = -1;
      for (int k = 0; k < lines && bad_line < 0; k++) {
        const Line& line = spad[cmd.slot + k];
        if (!std::equal(line.begin(), line.end(), cmd.coefs.begin() + k * kLineCoefs)) bad_line = k;
      }
      check(bad_line < 0, "read limb line differs from the packing", bad_line, tag);
    }
    in_flight.erase(it);
    done_count++;
  }

  // Reset with the far end
  void reset(int cycles) {
    rst_n_ = false;
    for (auto& p : ports_) p.clear();
    spad_reads.clear();
    in_flight.clear();
    for (auto& o : port_order) o.clear();
    cmd_holding_ = desc_holding_ = stat_holding_ = img_holding_ = false;
    desc_open = stat_open = img_open = false;
    img_beat = 0;
    img_drain = false;
    img_issued = img_out = img_rlasts = 0;
    cancel_next_ = false;
    img_ar_held_ = false;
    for (int i = 0; i < cycles; i++) step();
    rst_n_ = true;
  }

  void discard_traffic() {
    cmd_queue.clear();
    desc_queue.clear();
    stat_queue.clear();
    img_queue.clear();
  }

  SlavePort& port(int p) { return ports_[p]; }

  bool run_until_idle(uint64_t limit) {
    uint64_t end = cycle + limit;
    while (cycle < end) {
      step();
      if (idle()) {
        for (int i = 0; i < 8; i++) step();
        return true;
      }
    }
    std::printf("    timeout: %zu commands in flight, %zu queued, desc %d stat %d img %d, image drain %d\n",
                in_flight.size(), cmd_queue.size(), int(desc_open), int(stat_open), int(img_open), int(img_drain));
    return false;
  }

  void step();

  double cmd_rate = 0.7;
  double client_rate = 0.5;

 private:
  Rng rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vgb_dma> dut_;
  SlavePort ports_[3];
  bool rst_n_ = false;
  int errors_seen_ = 0;
  bool cmd_holding_ = false, desc_holding_ = false, stat_holding_ = false, img_holding_ = false;
  bool cancel_next_ = false;
  bool img_ar_held_ = false;
  uint64_t img_ar_held_addr_ = 0;

  void drive_inputs();
  void sample_and_clock();
  void drive_read_channel(int p, uint8_t& rvalid, uint8_t& rid, VlWide<kBeatWords>& rdata, uint8_t& rresp,
                          uint8_t& rlast);
};

template <std::size_t W>
void put_bytes(VlWide<W>& wide, const uint8_t* bytes, int count) {
  for (size_t w = 0; w < W; w++) {
    uint32_t v = 0;
    for (int i = 0; i < 4 && 4 * w + i < count; i++) v |= uint32_t(bytes[4 * w + i]) << (8 * i);
    wide[w] = v;
  }
}

template <std::size_t W>
void get_bytes(const VlWide<W>& wide, uint8_t* bytes, int count) {
  for (int i = 0; i < count; i++) bytes[i] = uint8_t(wide[i / 4] >> (8 * (i % 4)));
}

void Bench::drive_read_channel(int p, uint8_t& rvalid, uint8_t& rid, VlWide<kBeatWords>& rdata, uint8_t& rresp,
                               uint8_t& rlast) {
  SlavePort& sp = ports_[p];
  if (!sp.r_on && rst_n_ && rng_.chance(timing.r_valid)) {
    size_t index;
    if (SlavePort::pick(sp.reads, cycle, timing.interleave, rng_, index)) {
      sp.r_on = true;
      sp.r_index = index;
    }
  }
  if (sp.r_on) {
    const Burst& b = sp.reads[sp.r_index];
    Beat beat = memory.read(b.addr + uint64_t(b.beat) * kBeatBytes);
    rvalid = 1;
    rid = uint8_t(b.id);
    put_bytes(rdata, beat.data(), kBeatBytes);
    rresp = uint8_t(b.resp);
    rlast = b.beat == b.len;
  } else {
    rvalid = 0;
    rid = uint8_t(rng_.range(0, 31));
    rresp = 0;
    rlast = 0;
  }
}

void Bench::drive_inputs() {
  Vgb_dma* d = dut_.get();
  d->rst_n = rst_n_;

  // Commands
  if (!cmd_holding_ && !cmd_queue.empty() && rst_n_ && rng_.chance(cmd_rate)) cmd_holding_ = true;
  d->cmd_valid = cmd_holding_;
  if (cmd_holding_) {
    const Command& c = cmd_queue.front();
    set_bits(d->cmd_data, 0, 1, c.write ? 1 : 0);
    set_bits(d->cmd_data, 1, 2, uint64_t(c.port));
    set_bits(d->cmd_data, 3, 12, uint64_t(c.tag));
    set_bits(d->cmd_data, 15, 5, uint64_t(c.logn));
    set_bits(d->cmd_data, 20, 16, c.slot);
    set_bits(d->cmd_data, 36, 64, c.addr);
  }

  // Clients
  if (!desc_holding_ && !desc_queue.empty() && rst_n_ && rng_.chance(client_rate)) desc_holding_ = true;
  d->desc_req_valid = desc_holding_;
  if (desc_holding_) d->desc_req_addr = desc_queue.front().addr;
  if (!stat_holding_ && !stat_queue.empty() && rst_n_ && rng_.chance(client_rate)) stat_holding_ = true;
  d->stat_req_valid = stat_holding_;
  if (stat_holding_) {
    d->stat_req_addr = stat_queue.front().addr;
    put_bytes(d->stat_req_data, stat_queue.front().data.data(), kBeatBytes);
  }
  if (!img_holding_ && !img_queue.empty() && rst_n_ && rng_.chance(client_rate)) img_holding_ = true;
  d->img_req_valid = img_holding_;
  if (img_holding_) d->img_req_addr = img_queue.front().addr;
  d->img_cancel = cancel_next_;

  // Scratchpad
  d->spad_wr_req_ready = rst_n_ && rng_.chance(timing.spad_wr_grant);
  d->spad_rd_req_ready = rst_n_ && rng_.chance(timing.spad_rd_grant);
  if (!spad_reads.empty() && spad_reads.front().first == cycle) {
    d->spad_rd_rsp_valid = 1;
    const Line& line = spad[spad_reads.front().second];
    for (int c = 0; c < kLineCoefs; c++) set_bits(d->spad_rd_rsp_data, c * kCoefBits, kCoefBits, line[c]);
  } else {
    d->spad_rd_rsp_valid = 0;
  }

  // Memory ports
  for (int p = 0; p < 3; p++) {
    SlavePort& sp = ports_[p];
    sp.ar_ready = rst_n_ && rng_.chance(timing.ar_ready);
    sp.aw_ready = rst_n_ && rng_.chance(timing.aw_ready);
    sp.w_ready = rst_n_ && !sp.writes.empty() && rng_.chance(timing.w_ready);
  }
  d->m_ct_arready = ports_[kPortCt].ar_ready;
  d->m_key0_arready = ports_[kPortKey0].ar_ready;
  d->m_key1_arready = ports_[kPortKey1].ar_ready;
  drive_read_channel(kPortCt, d->m_ct_rvalid, d->m_ct_rid, d->m_ct_rdata, d->m_ct_rresp, d->m_ct_rlast);
  drive_read_channel(kPortKey0, d->m_key0_rvalid, d->m_key0_rid, d->m_key0_rdata, d->m_key0_rresp,
                     d->m_key0_rlast);
  drive_read_channel(kPortKey1, d->m_key1_rvalid, d->m_key1_rid, d->m_key1_rdata, d->m_key1_rresp,
                     d->m_key1_rlast);
  d->m_ct_awready = ports_[kPortCt].aw_ready;
  d->m_ct_wready = ports_[kPortCt].w_ready;

  SlavePort& ct = ports_[kPortCt];
  if (!ct.b_on && rst_n_ && rng_.chance(timing.b_valid)) {
    size_t index;
    if (SlavePort::pick(ct.responses, cycle, true, rng_, index)) {
      ct.b_on = true;
      ct.b_index = index;
    }
  }
  d->m_ct_bvalid = ct.b_on;
  d->m_ct_bid = ct.b_on ? ct.responses[ct.b_index].id : 0;
  d->m_ct_bresp = ct.b_on ? ct.responses[ct.b_index].resp : 0;
}

void Bench::sample_and_clock() {
  Vgb_dma* d = dut_.get();
  d->clk = 0;
  d->eval();
  context_->timeInc(1);

  // Every handshake idles in reset
  if (!rst_n_) {
    bool quiet = !d->cmd_ready && !d->done_valid && !d->spad_wr_req_valid && !d->spad_rd_req_valid &&
                 !d->desc_req_ready && !d->desc_rsp_valid && !d->stat_req_ready && !d->stat_done_valid &&
                 !d->img_req_ready && !d->img_beat_valid && !d->m_ct_arvalid && !d->m_ct_rready &&
                 !d->m_ct_awvalid && !d->m_ct_wvalid && !d->m_ct_bready && !d->m_key0_arvalid &&
                 !d->m_key0_rready && !d->m_key1_arvalid && !d->m_key1_rready;
    check(quiet, "a valid or ready is high in reset");
  }

  // Sample handshakes before the edge
  bool cmd_fire = d->cmd_valid && d->cmd_ready;
  bool desc_fire = d->desc_req_valid && d->desc_req_ready;
  bool stat_fire = d->stat_req_valid && d->stat_req_ready;
  bool img_fire = d->img_req_valid && d->img_req_ready;
  bool done = d->done_valid;
  int done_tag = d->done_tag, done_resp = d->done_resp;
  bool desc_rsp = d->desc_rsp_valid;
  Beat desc_data;
  get_bytes(d->desc_rsp_data, desc_data.data(), kBeatBytes);
  int desc_resp = d->desc_rsp_resp;
  bool stat_done_now = d->stat_done_valid;
  int stat_resp = d->stat_done_resp;
  bool img_rsp = d->img_beat_valid;
  Beat img_data;
  get_bytes(d->img_beat_data, img_data.data(), kBeatBytes);
  bool img_last = d->img_beat_last;
  int img_resp = d->img_beat_resp;
  bool img_cancel = cancel_next_;
  cancel_next_ = false;
  bool img_busy = d->img_busy;
  bool img_ready = d->img_req_ready;
  bool img_ar = d->m_ct_arvalid && d->m_ct_arid == kImageId;
  bool img_ar_fire = img_ar && d->m_ct_arready;
  uint64_t img_ar_addr = d->m_ct_araddr;
  int img_ar_len = d->m_ct_arlen;
  bool img_r = d->m_ct_rvalid && d->m_ct_rid == kImageId;
  bool img_r_fire = img_r && d->m_ct_rready;
  bool img_rlast_fire = img_r_fire && d->m_ct_rlast;
  bool spad_wr_fire = d->spad_wr_req_valid && d->spad_wr_req_ready;
  uint32_t spad_wr_slot = d->spad_wr_req_slot;
  Line spad_wr_line;
  if (spad_wr_fire) {
    spad_wr_line.resize(kLineCoefs);
    for (int c = 0; c < kLineCoefs; c++) spad_wr_line[c] = get_bits(d->spad_wr_req_wdata, c * kCoefBits, kCoefBits);
  }
  bool spad_rd_fire = d->spad_rd_req_valid && d->spad_rd_req_ready;
  uint32_t spad_rd_slot = d->spad_rd_req_slot;

  struct ArSample {
    bool fire;
    uint32_t id;
    uint64_t addr;
    int len;
    bool r_fire;
  } ar[3] = {
      {d->m_ct_arvalid && d->m_ct_arready, d->m_ct_arid, d->m_ct_araddr, d->m_ct_arlen,
       d->m_ct_rvalid && d->m_ct_rready},
      {d->m_key0_arvalid && d->m_key0_arready, d->m_key0_arid, d->m_key0_araddr, d->m_key0_arlen,
       d->m_key0_rvalid && d->m_key0_rready},
      {d->m_key1_arvalid && d->m_key1_arready, d->m_key1_arid, d->m_key1_araddr, d->m_key1_arlen,
       d->m_key1_rvalid && d->m_key1_rready},
  };
  // Count read beats held back by a full line buffer
  if (d->m_ct_rvalid && !d->m_ct_rready) ports_[kPortCt].r_held++;
  if (d->m_key0_rvalid && !d->m_key0_rready) ports_[kPortKey0].r_held++;
  if (d->m_key1_rvalid && !d->m_key1_rready) ports_[kPortKey1].r_held++;
  bool aw_fire = d->m_ct_awvalid && d->m_ct_awready;
  uint32_t aw_id = d->m_ct_awid;
  uint64_t aw_addr = d->m_ct_awaddr;
  int aw_len = d->m_ct_awlen;
  bool w_fire = d->m_ct_wvalid && d->m_ct_wready;
  Beat w_data;
  get_bytes(d->m_ct_wdata, w_data.data(), kBeatBytes);
  bool w_last = d->m_ct_wlast;
  bool b_fire = d->m_ct_bvalid && d->m_ct_bready;

  d->clk = 1;
  d->eval();
  context_->timeInc(1);

  // Scratchpad
  if (spad_wr_fire) {
    spad[spad_wr_slot] = spad_wr_line;
    spad_writes++;
  }
  if (!spad_reads.empty() && spad_reads.front().first == cycle) spad_reads.pop_front();
  if (spad_rd_fire) {
    check(spad.count(spad_rd_slot) != 0, "scratchpad read of a slot never written", spad_rd_slot);
    if (!spad.count(spad_rd_slot)) fill_line(spad_rd_slot, true);
    spad_reads.push_back({cycle + kSpadReadLatency, spad_rd_slot});
  }

  // Memory ports
  for (int p = 0; p < 3; p++) {
    SlavePort& sp = ports_[p];
    if (ar[p].fire) {
      sp.reads.push_back({ar[p].id, ar[p].addr, ar[p].len, 0, cycle + uint64_t(rng_.range(timing.lat_min, timing.lat_max)),
                          burst_resp(ar[p].addr)});
      sp.max_reads = std::max<uint64_t>(sp.max_reads, sp.reads.size());
    }
    if (ar[p].r_fire) {
      Burst& b = sp.reads[sp.r_index];
      if (sp.r_beats == 0) sp.r_first = cycle;
      sp.r_beats++;
      sp.r_last = cycle;
      b.beat++;
      if (b.beat > b.len) sp.reads.erase(sp.reads.begin() + long(sp.r_index));
      sp.r_on = false;
    }
  }
  SlavePort& ct = ports_[kPortCt];
  if (aw_fire) {
    ct.writes.push_back({aw_id, aw_addr, aw_len, 0, 0, burst_resp(aw_addr)});
    ct.max_writes = std::max<uint64_t>(ct.max_writes, ct.writes.size() + ct.responses.size());
  }
  if (w_fire) {
    check(!ct.writes.empty(), "write data ahead of its address");
    if (!ct.writes.empty()) {
      Burst& b = ct.writes.front();
      memory.write(b.addr + uint64_t(b.beat) * kBeatBytes, w_data);
      check(w_last == (b.beat == b.len), "WLAST placement", b.beat, b.len);
      if (ct.w_beats == 0) ct.w_first = cycle;
      ct.w_beats++;
      ct.w_last = cycle;
      b.beat++;
      if (b.beat > b.len) {
        b.due = cycle + uint64_t(rng_.range(timing.lat_min, timing.lat_max));
        ct.responses.push_back(b);
        ct.writes.pop_front();
      }
    }
  }
  if (b_fire) {
    ct.responses.erase(ct.responses.begin() + long(ct.b_index));
    ct.b_on = false;
  }

  // Commands and completions
  if (cmd_fire) {
    accept(cmd_queue.front());
    cmd_queue.pop_front();
    cmd_holding_ = false;
  }
  if (done) complete(done_tag, done_resp);

  // Descriptor client
  if (desc_rsp) {
    check(desc_open, "descriptor response without a request");
    Beat expect = memory.read(desc_now.addr);
    check(desc_data == expect, "descriptor data", long(desc_now.addr));
    check(desc_resp == burst_resp(desc_now.addr), "descriptor response", desc_resp, burst_resp(desc_now.addr));
    desc_open = false;
    desc_done++;
    if (desc_resp != kOkay) client_errors++;
  }
  if (desc_fire) {
    check(!desc_open, "second descriptor request taken");
    desc_now = desc_queue.front();
    desc_queue.pop_front();
    desc_holding_ = false;
    desc_open = true;
  }

  // Status client
  if (stat_done_now) {
    check(stat_open, "status completion without a request");
    check(memory.read(stat_now.addr) == stat_now.data, "status record in memory", long(stat_now.addr));
    check(stat_resp == burst_resp(stat_now.addr), "status response", stat_resp, burst_resp(stat_now.addr));
    stat_open = false;
    stat_done++;
    if (stat_resp != kOkay) client_errors++;
  }
  if (stat_fire) {
    check(!stat_open, "second status request taken");
    stat_now = stat_queue.front();
    stat_queue.pop_front();
    stat_holding_ = false;
    stat_open = true;
  }

  // Image timing against the state before this cycle's handshakes
  if (rst_n_) {
    check(!(img_busy && img_ready), "image request ready while busy");
    if (img_ar_held_)
      check(img_ar && img_ar_addr == img_ar_held_addr_, "image burst withdrawn before ARREADY",
            long(img_ar_held_addr_ - img_now.addr));
    if (img_open) {
      check(img_busy, "image busy low during a read", img_beat, img_issued);
    } else if (img_drain) {
      long since = long(cycle - img_pulse);
      check(!img_ar || since < 2 || img_ar_held_, "new image burst presented after the cancel", since, img_issued);
      check(!img_rsp, "image beat valid after the cancel", since, img_drained);
      if (img_out > 0 || img_ar) {
        check(img_busy, "image busy fell before the last RLAST", since, img_out);
      } else {
        uint64_t deadline = std::max(img_pulse + 2, img_rlasts ? img_last_rlast + 3 : 0);
        check(!img_busy || cycle < deadline, "image busy late after the cancel", since,
              img_rlasts ? long(cycle - img_last_rlast) : -1);
        if (!img_busy) {
          cancel_log.push_back({img_pulse, cycle, img_rlasts ? img_last_rlast : 0, img_pulse_bursts, img_pulse_beats,
                                img_issued, img_drained});
          img_drain = false;
        }
      }
    } else {
      check(!img_busy, "image busy with no read");
      check(!img_ar, "image burst with no read", long(img_ar_addr));
    }
    img_ar_held_ = img_ar && !img_ar_fire;
    img_ar_held_addr_ = img_ar_addr;
  }

  // Image bursts: 32 of 16 beats and one of 8 in address order
  if (rst_n_ && img_ar_fire) {
    int k = img_issued;
    int expect_len = (k < kImageBursts - 1 ? kBurstBeats : kImageBeats - (kImageBursts - 1) * kBurstBeats) - 1;
    check(k < kImageBursts, "image burst beyond the last", k);
    check(img_ar_addr == img_now.addr + uint64_t(k) * kBurstBytes, "image burst address", k,
          long(img_ar_addr - img_now.addr));
    check(img_ar_len == expect_len, "image burst length", k, img_ar_len);
    img_issued++;
    img_out++;
  }
  if (rst_n_ && img_rlast_fire) {
    check(img_out > 0, "image RLAST with no burst outstanding", img_out);
    img_out--;
    img_rlasts++;
    img_last_rlast = cycle;
  }
  if (rst_n_ && img_drain && img_r_fire) img_drained++;

  // Image client
  if (img_rsp && !img_drain) {
    check(img_open, "image beat without a request");
    uint64_t addr = img_now.addr + uint64_t(img_beat) * kBeatBytes;
    check(img_data == memory.read(addr), "image beat data", img_beat);
    int expect_resp = burst_resp(img_now.addr + uint64_t(img_beat / kBurstBeats) * kBurstBytes);
    check(img_resp == expect_resp, "image beat response", img_resp, expect_resp);
    if (img_resp != kOkay) client_errors++;
    check(img_last == (img_beat == kImageBeats - 1), "image last flag", img_beat);
    img_beat++;
    if (img_last || img_beat == kImageBeats) {
      check(img_issued == kImageBursts, "image bursts of a whole read", img_issued);
      img_open = false;
      img_beat = 0;
      img_done++;
    }
  }

  // A cancel ends a read in progress and has no effect otherwise
  if (rst_n_ && img_cancel) {
    if (img_open) {
      img_open = false;
      img_drain = true;
      img_pulse = cycle;
      img_pulse_bursts = img_issued;
      img_pulse_beats = img_beat;
      img_drained = 0;
      img_cancelled++;
    } else if (!img_drain) {
      img_ignored++;
    }
  }
  if (img_fire) {
    check(!img_open && !img_drain, "second image request taken");
    img_now = img_queue.front();
    img_queue.pop_front();
    img_holding_ = false;
    if (img_cancel) {
      img_dropped++;
    } else {
      img_open = true;
      img_beat = 0;
      img_issued = 0;
      img_rlasts = 0;
    }
  }
  cycle++;
}

void Bench::step() {
  drive_inputs();
  sample_and_clock();
}

// Address map of the cases
constexpr uint64_t kReadBase[3] = {0x10000000ull, 0x20000000ull, 0x30000000ull};
constexpr uint64_t kWriteBase = 0x40000000ull;
constexpr uint64_t kDescBase = 0x50000000ull;
constexpr uint64_t kStatBase = 0x60000000ull;
constexpr uint64_t kImageBase = 0x70000000ull;
constexpr uint32_t kReadSlot[3] = {0x8000, 0x9000, 0xA000};
constexpr uint32_t kWriteSlot = 0xB000;
constexpr uint32_t kSlotRange = 0x1000;

struct Allocator {
  uint64_t read_addr[3] = {kReadBase[0], kReadBase[1], kReadBase[2]};
  uint32_t read_slot[3] = {kReadSlot[0], kReadSlot[1], kReadSlot[2]};
  uint64_t write_addr = kWriteBase;
  uint32_t write_slot = kWriteSlot;
  uint64_t desc_addr = kDescBase;
  uint64_t stat_addr = kStatBase;
  uint64_t image_addr = kImageBase;

  uint64_t next_read_addr(int p, int logn) {
    uint64_t a = read_addr[p];
    read_addr[p] += uint64_t(9) << (logn - 1);
    read_addr[p] = (read_addr[p] + 4095) & ~4095ull;
    return a;
  }
  uint32_t next_read_slot(int p, int logn) {
    uint32_t s = read_slot[p];
    read_slot[p] += 1u << (logn - 8);
    if (read_slot[p] + 256 > kReadSlot[p] + kSlotRange) read_slot[p] = kReadSlot[p];
    return s;
  }
  uint64_t next_write_addr(int logn) {
    uint64_t a = write_addr;
    write_addr += uint64_t(9) << (logn - 1);
    return a;
  }
  uint32_t next_write_slot(int logn) {
    uint32_t s = write_slot;
    write_slot += 1u << (logn - 8);
    if (write_slot + 256 > kWriteSlot + kSlotRange) write_slot = kWriteSlot;
    return s;
  }
  uint64_t next_desc() { return desc_addr += 64 * 3; }
  uint64_t next_stat() { return stat_addr += 64 * 5; }
  uint64_t next_image() { return image_addr += 0x9000; }
};

using CaseFn = bool (*)(Bench&, Allocator&);

bool finish(Bench& tb, uint64_t limit) {
  bool idle = tb.run_until_idle(limit);
  tb.check(idle, "traffic did not drain");
  return idle;
}

// One of everything
bool case_single(Bench& tb, Allocator& a) {
  for (int p = 0; p < 3; p++) tb.queue_read(p, 12, a.next_read_slot(p, 12), a.next_read_addr(p, 12));
  tb.queue_write(12, a.next_write_slot(12), a.next_write_addr(12));
  tb.queue_desc(a.next_desc());
  tb.queue_stat(a.next_stat());
  tb.queue_img(a.next_image());
  return finish(tb, 40000);
}

// Every ring degree on every path
bool case_sizes(Bench& tb, Allocator& a) {
  for (int logn = 12; logn <= 16; logn++) {
    tb.queue_read(kPortCt, logn, a.next_read_slot(kPortCt, logn), a.next_read_addr(kPortCt, logn));
    tb.queue_read(kPortKey0 + (logn & 1), logn, a.next_read_slot(kPortKey0 + (logn & 1), logn),
                  a.next_read_addr(kPortKey0 + (logn & 1), logn));
    tb.queue_write(logn, a.next_write_slot(logn), a.next_write_addr(logn));
  }
  return finish(tb, 200000);
}

// Random commands on all three ports with the clients mixed in
void queue_mixed(Bench& tb, Allocator& a, Rng& rng, int commands) {
  for (int i = 0; i < commands; i++) {
    int logn = rng.range(12, 13);
    int kind = rng.range(0, 3);
    if (kind == 3)
      tb.queue_write(logn, a.next_write_slot(logn), a.next_write_addr(logn));
    else
      tb.queue_read(kind, logn, a.next_read_slot(kind, logn), a.next_read_addr(kind, logn));
    if (rng.chance(0.3)) tb.queue_desc(a.next_desc());
    if (rng.chance(0.3)) tb.queue_stat(a.next_stat());
    if (rng.chance(0.06)) tb.queue_img(a.next_image());
  }
}

bool case_mixed(Bench& tb, Allocator& a) {
  Rng rng(11);
  queue_mixed(tb, a, rng, 60);
  return finish(tb, 400000);
}

// Mixed traffic without interleaving and with long stalls on the scratchpad
bool case_stalls(Bench& tb, Allocator& a) {
  Rng rng(12);
  tb.timing.interleave = false;
  tb.timing.spad_wr_grant = 0.05;
  tb.timing.spad_rd_grant = 0.05;
  tb.timing.ar_ready = 0.3;
  tb.timing.r_valid = 0.5;
  queue_mixed(tb, a, rng, 24);
  return finish(tb, 400000);
}

// Errors on chosen bursts, each followed by a clean command on the same port
bool case_errors(Bench& tb, Allocator& a) {
  uint64_t ct0 = a.next_read_addr(kPortCt, 12);
  uint64_t ct1 = a.next_read_addr(kPortCt, 12);
  uint64_t k0 = a.next_read_addr(kPortKey0, 13);
  uint64_t k0b = a.next_read_addr(kPortKey0, 12);
  uint64_t k1 = a.next_read_addr(kPortKey1, 12);
  uint64_t k1b = a.next_read_addr(kPortKey1, 12);
  uint64_t w0 = a.next_write_addr(12);
  uint64_t w1 = a.next_write_addr(12);
  uint64_t desc0 = a.next_desc(), desc1 = a.next_desc();
  uint64_t stat0 = a.next_stat(), stat1 = a.next_stat();
  uint64_t img0 = a.next_image(), img1 = a.next_image();
  tb.error_bursts[ct0 + 3 * kBurstBytes] = kSlvErr;
  tb.error_bursts[k0 + 5 * kBurstBytes] = kSlvErr;
  tb.error_bursts[k0 + 30 * kBurstBytes] = kDecErr;
  tb.error_bursts[k0 + 31 * kBurstBytes] = kSlvErr;
  tb.error_bursts[k1 + 17 * kBurstBytes] = kDecErr;
  tb.error_bursts[w0 + 9 * kBurstBytes] = kSlvErr;
  tb.error_bursts[desc0] = kDecErr;
  tb.error_bursts[stat0] = kSlvErr;
  tb.error_bursts[img0 + 32 * kBurstBytes] = kSlvErr;
  tb.error_bursts[img0 + 7 * kBurstBytes] = kDecErr;
  tb.queue_read(kPortCt, 12, a.next_read_slot(kPortCt, 12), ct0);
  tb.queue_read(kPortCt, 12, a.next_read_slot(kPortCt, 12), ct1);
  tb.queue_read(kPortKey0, 13, a.next_read_slot(kPortKey0, 13), k0);
  tb.queue_read(kPortKey0, 12, a.next_read_slot(kPortKey0, 12), k0b);
  tb.queue_read(kPortKey1, 12, a.next_read_slot(kPortKey1, 12), k1);
  tb.queue_read(kPortKey1, 12, a.next_read_slot(kPortKey1, 12), k1b);
  tb.queue_write(12, a.next_write_slot(12), w0);
  tb.queue_write(12, a.next_write_slot(12), w1);
  tb.queue_desc(desc0);
  tb.queue_desc(desc1);
  tb.queue_stat(stat0);
  tb.queue_stat(stat1);
  tb.queue_img(img0);
  tb.queue_img(img1);
  int limb_errors = tb.error_completions, client_errors = tb.client_errors;
  bool ok = finish(tb, 200000);
  limb_errors = tb.error_completions - limb_errors;
  client_errors = tb.client_errors - client_errors;
  std::printf("    %d limb commands and %d client beats reported an error\n", limb_errors, client_errors);
  tb.check(limb_errors == 4, "limb commands with an error", limb_errors, 4);
  tb.check(client_errors == 1 + 1 + 16 + 8, "client beats with an error", client_errors, 26);
  tb.error_bursts.clear();
  return ok;
}

// A write held up by slow responses while later reads on its port finish and wait behind it
bool case_order(Bench& tb, Allocator& a) {
  tb.timing.b_valid = 0.003;
  tb.timing.lat_max = 100;
  tb.cmd_rate = 1.0;
  tb.queue_write(12, a.next_write_slot(12), a.next_write_addr(12));
  for (int i = 0; i < 10; i++) {
    tb.queue_read(kPortCt, 12, a.next_read_slot(kPortCt, 12), a.next_read_addr(kPortCt, 12));
    tb.queue_read(kPortKey0 + (i & 1), 12, a.next_read_slot(kPortKey0 + (i & 1), 12),
                  a.next_read_addr(kPortKey0 + (i & 1), 12));
  }
  tb.queue_write(12, a.next_write_slot(12), a.next_write_addr(12));
  tb.queue_stat(a.next_stat());
  return finish(tb, 100000);
}

// Reset in mid-traffic, then an access of every kind in the first cycle after reset
bool case_reset(Bench& tb, Allocator& a) {
  Rng rng(13);
  bool ok = true;
  const int offsets[3] = {900, 2100, 3000};
  for (int round = 0; round < 3; round++) {
    queue_mixed(tb, a, rng, 30);
    for (int i = 0; i < offsets[round]; i++) tb.step();
    tb.check(tb.in_flight.size() > 0, "traffic in flight at the reset", long(tb.in_flight.size()));
    std::printf("    reset %d with %zu commands in flight\n", round, tb.in_flight.size());
    tb.discard_traffic();
    tb.reset(1);
    int before = tb.done_count;
    tb.cmd_rate = 1.0;
    tb.client_rate = 1.0;
    tb.queue_read(kPortKey0, 12, a.next_read_slot(kPortKey0, 12), a.next_read_addr(kPortKey0, 12));
    tb.queue_desc(a.next_desc());
    tb.queue_stat(a.next_stat());
    tb.queue_img(a.next_image());
    for (int i = 0; i < 200; i++) tb.step();
    tb.queue_read(kPortCt, 12, a.next_read_slot(kPortCt, 12), a.next_read_addr(kPortCt, 12));
    tb.queue_write(12, a.next_write_slot(12), a.next_write_addr(12));
    tb.queue_read(kPortKey1, 12, a.next_read_slot(kPortKey1, 12), a.next_read_addr(kPortKey1, 12));
    ok = finish(tb, 100000) && ok;
    tb.check(tb.done_count - before == 4, "commands completed after the reset", tb.done_count - before, 4);
    tb.cmd_rate = 0.7;
    tb.client_rate = 0.5;
  }
  return ok;
}

// A reset of seven cycles in mid-traffic
bool case_reset_long(Bench& tb, Allocator& a) {
  Rng rng(14);
  queue_mixed(tb, a, rng, 20);
  for (int i = 0; i < 1500; i++) tb.step();
  tb.discard_traffic();
  tb.reset(7);
  tb.cmd_rate = 1.0;
  tb.queue_write(13, a.next_write_slot(13), a.next_write_addr(13));
  tb.queue_read(kPortCt, 13, a.next_read_slot(kPortCt, 13), a.next_read_addr(kPortCt, 13));
  tb.queue_img(a.next_image());
  bool ok = finish(tb, 100000);
  tb.cmd_rate = 0.7;
  return ok;
}

// Read errors while every read line buffer is full, with descriptor and image beats waiting
// behind the full ciphertext buffer
bool case_errors_full(Bench& tb, Allocator& a) {
  tb.timing.spad_wr_grant = 0.03;
  tb.timing.lat_max = 60;
  tb.cmd_rate = 1.0;
  tb.client_rate = 1.0;
  for (int p = 0; p < 3; p++) tb.port(p).clear_stats();
  uint64_t ct0 = a.next_read_addr(kPortCt, 13);
  uint64_t ct1 = a.next_read_addr(kPortCt, 12);
  uint64_t k0 = a.next_read_addr(kPortKey0, 13);
  uint64_t k0b = a.next_read_addr(kPortKey0, 12);
  uint64_t k1 = a.next_read_addr(kPortKey1, 12);
  uint64_t k1b = a.next_read_addr(kPortKey1, 12);
  uint64_t desc0 = a.next_desc(), desc1 = a.next_desc();
  uint64_t img0 = a.next_image();
  tb.error_bursts[ct0 + 20 * kBurstBytes] = kSlvErr;
  tb.error_bursts[ct0 + 35 * kBurstBytes] = kDecErr;
  tb.error_bursts[k0 + 8 * kBurstBytes] = kDecErr;
  tb.error_bursts[k1 + 17 * kBurstBytes] = kSlvErr;
  tb.error_bursts[desc0] = kSlvErr;
  tb.error_bursts[img0 + 3 * kBurstBytes] = kSlvErr;
  tb.queue_read(kPortCt, 13, a.next_read_slot(kPortCt, 13), ct0);
  tb.queue_read(kPortKey0, 13, a.next_read_slot(kPortKey0, 13), k0);
  tb.queue_read(kPortKey1, 12, a.next_read_slot(kPortKey1, 12), k1);
  tb.queue_read(kPortCt, 12, a.next_read_slot(kPortCt, 12), ct1);
  tb.queue_read(kPortKey0, 12, a.next_read_slot(kPortKey0, 12), k0b);
  tb.queue_read(kPortKey1, 12, a.next_read_slot(kPortKey1, 12), k1b);
  tb.queue_desc(desc0);
  tb.queue_desc(desc1);
  tb.queue_img(img0);
  int limb_errors = tb.error_completions, client_errors = tb.client_errors;
  bool ok = finish(tb, 400000);
  limb_errors = tb.error_completions - limb_errors;
  client_errors = tb.client_errors - client_errors;
  std::printf("    %d limb commands and %d client beats reported an error; beats held %lu, %lu, %lu cycles\n",
              limb_errors, client_errors, (unsigned long)tb.port(kPortCt).r_held,
              (unsigned long)tb.port(kPortKey0).r_held, (unsigned long)tb.port(kPortKey1).r_held);
  tb.check(limb_errors == 3, "limb commands with an error", limb_errors, 3);
  tb.check(client_errors == 1 + 16, "client beats with an error", client_errors, 17);
  for (int p = 0; p < 3; p++)
    tb.check(tb.port(p).r_held >= 100, "read beats held back by a full line buffer", long(tb.port(p).r_held), p);
  tb.error_bursts.clear();
  return ok;
}

// A reset while every read line buffer is full and lines wait for their grants, then an access
// of every kind in the first cycle after reset
bool case_reset_full(Bench& tb, Allocator& a) {
  tb.timing.spad_wr_grant = 0.02;
  tb.timing.lat_max = 60;
  tb.cmd_rate = 1.0;
  tb.client_rate = 1.0;
  for (int p = 0; p < 3; p++) tb.port(p).clear_stats();
  for (int i = 0; i < 2; i++)
    for (int p = 0; p < 3; p++) tb.queue_read(p, 13, a.next_read_slot(p, 13), a.next_read_addr(p, 13));
  tb.queue_write(13, a.next_write_slot(13), a.next_write_addr(13));
  tb.queue_desc(a.next_desc());
  tb.queue_img(a.next_image());
  uint64_t limit = tb.cycle + 20000;
  auto held = [&tb]() {
    return tb.port(kPortCt).r_held >= 50 && tb.port(kPortKey0).r_held >= 50 && tb.port(kPortKey1).r_held >= 50;
  };
  while (!held() && tb.cycle < limit) tb.step();
  tb.check(held(), "every read line buffer full before the reset");
  tb.check(tb.in_flight.size() > 0, "traffic in flight at the reset", long(tb.in_flight.size()));
  std::printf("    reset with %zu commands in flight and full line buffers\n", tb.in_flight.size());
  tb.discard_traffic();
  tb.reset(1);
  tb.timing = Timing();
  int before = tb.done_count;
  tb.queue_read(kPortKey1, 12, a.next_read_slot(kPortKey1, 12), a.next_read_addr(kPortKey1, 12));
  tb.queue_desc(a.next_desc());
  tb.queue_stat(a.next_stat());
  tb.queue_img(a.next_image());
  for (int i = 0; i < 200; i++) tb.step();
  tb.queue_read(kPortCt, 13, a.next_read_slot(kPortCt, 13), a.next_read_addr(kPortCt, 13));
  tb.queue_read(kPortKey0, 13, a.next_read_slot(kPortKey0, 13), a.next_read_addr(kPortKey0, 13));
  tb.queue_write(12, a.next_write_slot(12), a.next_write_addr(12));
  bool ok = finish(tb, 100000);
  tb.check(tb.done_count - before == 4, "commands completed after the reset", tb.done_count - before, 4);
  return ok;
}

// Full-rate streaming at a fixed latency of 500 cycles
void rate_timing(Bench& tb) {
  tb.timing = Timing();
  tb.timing.lat_min = 500;
  tb.timing.lat_max = 500;
  tb.timing.ar_ready = 0.95;
  tb.timing.aw_ready = 0.95;
  tb.timing.r_valid = 0.98;
  tb.timing.w_ready = 0.98;
  tb.timing.b_valid = 0.98;
  tb.timing.spad_wr_grant = 0.6;
  tb.timing.spad_rd_grant = 0.6;
  tb.cmd_rate = 1.0;
}

bool case_read_rate(Bench& tb, Allocator& a) {
  rate_timing(tb);
  for (int p = 0; p < 3; p++) tb.port(p).clear_stats();
  for (int i = 0; i < 4; i++)
    for (int p = 0; p < 3; p++) tb.queue_read(p, 16, a.next_read_slot(p, 16), a.next_read_addr(p, 16));
  bool ok = finish(tb, 100000);
  for (int p = 0; p < 3; p++) {
    SlavePort& sp = tb.port(p);
    double rate = double(sp.r_beats) / double(sp.r_last - sp.r_first + 1);
    std::printf("    read rate %-4s: %.3f beats/cycle (%lu beats, %lu bursts outstanding at most)\n", kPortName[p], rate,
                (unsigned long)sp.r_beats, (unsigned long)sp.max_reads);
    tb.check(rate >= 0.95, "read rate below 0.95 beats per cycle", long(rate * 1000), p);
  }
  return ok;
}

bool case_write_rate(Bench& tb, Allocator& a) {
  rate_timing(tb);
  tb.port(kPortCt).clear_stats();
  for (int i = 0; i < 4; i++) tb.queue_write(16, a.next_write_slot(16), a.next_write_addr(16));
  bool ok = finish(tb, 100000);
  SlavePort& sp = tb.port(kPortCt);
  double rate = double(sp.w_beats) / double(sp.w_last - sp.w_first + 1);
  std::printf("    write rate ct  : %.3f beats/cycle (%lu beats, %lu bursts outstanding at most)\n", rate,
              (unsigned long)sp.w_beats, (unsigned long)sp.max_writes);
  tb.check(rate >= 0.95, "write rate below 0.95 beats per cycle", long(rate * 1000));
  return ok;
}

// Step until a condition holds, at most limit cycles
template <class F>
bool step_until(Bench& tb, F cond, uint64_t limit) {
  uint64_t end = tb.cycle + limit;
  while (!cond()) {
    if (tb.cycle >= end) return false;
    tb.step();
  }
  return true;
}

// Print the cancels logged since from
void print_cancels(Bench& tb, size_t from) {
  for (size_t i = from; i < tb.cancel_log.size(); i++) {
    const Bench::CancelRecord& r = tb.cancel_log[i];
    std::printf("    cancel at burst %d beat %d: %d bursts issued, %d beats drained, busy fell %lu cycles after the "
                "pulse",
                r.bursts_at_pulse, r.beats_at_pulse, r.bursts, r.drained, (unsigned long)(r.fall - r.pulse));
    if (r.last_rlast)
      std::printf(" and %ld after the last RLAST\n", long(r.fall) - long(r.last_rlast));
    else
      std::printf(", no burst returned\n");
  }
}

// Follow a cancel with a whole read from another address
bool whole_read_after(Bench& tb, Allocator& a, int cancels_before, int done_before, bool queued) {
  if (!queued) tb.queue_img(a.next_image());
  bool ok = finish(tb, 60000);
  tb.check(tb.img_cancelled - cancels_before == 1, "reads cancelled", tb.img_cancelled - cancels_before, 1);
  tb.check(tb.img_done - done_before == 1, "whole reads after the cancel", tb.img_done - done_before, 1);
  return ok;
}

// A request offered in the cycle of a cancel is not started, even when it is taken
bool case_cancel_request(Bench& tb, Allocator& a) {
  bool ok = true;
  int taken = 0;
  tb.client_rate = 1.0;
  for (int round = 0; round < 4; round++) {
    tb.timing.ar_ready = (round & 1) ? 0.15 : 0.7;
    int dropped = tb.img_dropped, done = tb.img_done;
    for (int i = 0; i < 3 + 7 * round; i++) tb.step();
    tb.offer_img(a.next_image());
    tb.pulse_cancel();
    tb.step();
    bool was_taken = tb.img_dropped > dropped;
    taken += was_taken;
    std::printf("    round %d: request %s in the cycle of the cancel\n", round, was_taken ? "taken" : "not taken");
    // Watch for bursts or busy past the longest memory latency
    for (int i = 0; i < 600; i++) tb.step();
    tb.queue_img(a.next_image());
    ok = finish(tb, 60000) && ok;
    tb.check(tb.img_done - done == (was_taken ? 1 : 2), "whole reads after the dropped request", tb.img_done - done);
  }
  tb.check(taken > 0, "image requests taken in the cycle of a cancel", taken);
  return ok;
}

// A read cancelled at several points, each followed by a whole read from another address
bool case_cancel_mid(Bench& tb, Allocator& a) {
  enum Point { kAccepted, kBursts, kPresented, kAllIssued, kBeats };
  struct Round {
    const char* name;
    Point point;
    int count;
    double ar_ready;
    int lat_min;
    bool next_at_pulse;
  } rounds[] = {
      {"in the cycle after the request", kAccepted, 0, 0.7, 1, false},
      {"after one burst", kBursts, 1, 0.15, 1, false},
      {"after one burst, next request at the pulse", kBursts, 1, 0.7, 1, true},
      {"after 16 bursts", kBursts, 16, 0.7, 1, false},
      {"after 16 bursts, slow ARREADY, next request at the pulse", kBursts, 16, 0.15, 1, true},
      {"with an image burst held on AR", kPresented, 4, 0.05, 1, false},
      {"after the last burst, before its data", kAllIssued, 0, 0.7, 200, false},
      {"after the last burst, slow ARREADY, next request at the pulse", kAllIssued, 0, 0.15, 200, true},
      {"after 300 beats", kBeats, 300, 0.7, 1, false},
      {"with the last burst returning", kBeats, 514, 0.7, 1, true},
  };
  bool ok = true;
  tb.client_rate = 1.0;
  for (const Round& r : rounds) {
    tb.timing.ar_ready = r.ar_ready;
    tb.timing.lat_min = r.lat_min;
    int cancels = tb.img_cancelled, done = tb.img_done;
    size_t logged = tb.cancel_log.size();
    std::printf("    cancel %s\n", r.name);
    tb.queue_img(a.next_image());
    bool reached = step_until(tb, [&tb]() { return tb.img_open; }, 2000);
    switch (r.point) {
      case kAccepted:
        break;
      case kBursts:
        reached = reached && step_until(tb, [&]() { return tb.img_issued >= r.count; }, 20000);
        break;
      case kPresented:
        reached = reached && step_until(tb, [&]() {
          return tb.img_issued >= r.count && tb.dut().m_ct_arvalid && tb.dut().m_ct_arid == kImageId;
        }, 20000);
        break;
      case kAllIssued:
        reached = reached && step_until(tb, [&tb]() { return tb.img_issued == kImageBursts; }, 20000);
        reached = reached && tb.img_out > 0;
        break;
      case kBeats:
        reached = reached && step_until(tb, [&]() { return tb.img_beat >= r.count; }, 20000);
        break;
    }
    reached = reached && tb.img_open;
    tb.check(reached, "cancel point reached with the read in progress", tb.img_issued, tb.img_beat);
    if (r.next_at_pulse) tb.offer_img(a.next_image());
    tb.pulse_cancel();
    tb.step();
    ok = whole_read_after(tb, a, cancels, done, r.next_at_pulse) && ok;
    print_cancels(tb, logged);
  }
  return ok;
}

// Cancels with limb reads and writes, descriptors and status records on the ciphertext port
bool case_cancel_limbs(Bench& tb, Allocator& a) {
  Rng rng(15);
  struct Round {
    double spad_wr_grant;
    double ar_ready;
    int at_burst;
    bool reads_only;
  } rounds[] = {{0.6, 0.7, 9, false},
                {0.08, 0.15, 20, false},
                {0.6, 0.1, 31, false},
                {0.05, 0.7, 3, false},
                {0.03, 0.7, 24, true}};
  bool ok = true;
  for (const Round& r : rounds) {
    tb.timing.spad_wr_grant = r.spad_wr_grant;
    tb.timing.ar_ready = r.ar_ready;
    tb.port(kPortCt).clear_stats();
    int cancels = tb.img_cancelled, done = tb.img_done, limbs = tb.done_count;
    size_t logged = tb.cancel_log.size();
    for (int i = 0; i < 8; i++) {
      int logn = rng.range(12, 13);
      if (!r.reads_only && rng.chance(0.4))
        tb.queue_write(logn, a.next_write_slot(logn), a.next_write_addr(logn));
      else
        tb.queue_read(kPortCt, logn, a.next_read_slot(kPortCt, logn), a.next_read_addr(kPortCt, logn));
      tb.queue_desc(a.next_desc());
      tb.queue_stat(a.next_stat());
    }
    tb.queue_read(kPortKey0, 12, a.next_read_slot(kPortKey0, 12), a.next_read_addr(kPortKey0, 12));
    tb.queue_read(kPortKey1, 12, a.next_read_slot(kPortKey1, 12), a.next_read_addr(kPortKey1, 12));
    for (int i = 0; i < 60; i++) tb.step();
    tb.queue_img(a.next_image());
    bool reached = step_until(tb, [&]() { return tb.img_open && tb.img_issued >= r.at_burst; }, 40000);
    reached = reached && tb.img_open;
    tb.check(reached, "cancel point reached with the read in progress", tb.img_issued, tb.img_beat);
    tb.check(!tb.in_flight.empty(), "limb commands in flight at the cancel", long(tb.in_flight.size()));
    std::printf("    cancel after %d bursts with %zu limb commands in flight, grant %.2f, ARREADY %.2f\n",
                tb.img_issued, tb.in_flight.size(), r.spad_wr_grant, r.ar_ready);
    tb.pulse_cancel();
    tb.step();
    ok = whole_read_after(tb, a, cancels, done, false) && ok;
    tb.check(tb.done_count - limbs == 10, "limb commands completed", tb.done_count - limbs, 10);
    std::printf("    beats held on ct R %lu cycles\n", (unsigned long)tb.port(kPortCt).r_held);
    print_cancels(tb, logged);
  }
  return ok;
}

// Cancels with no read in progress: idle, in the cycle of the last beat, after it, and
// between limb commands
bool case_cancel_idle(Bench& tb, Allocator& a) {
  int ignored = tb.img_ignored, cancels = tb.img_cancelled, done = tb.img_done;
  int pulses = 0;
  auto pulse = [&tb, &pulses]() {
    tb.pulse_cancel();
    tb.step();
    pulses++;
  };
  for (int i = 0; i < 3; i++) {
    pulse();
    for (int k = 0; k < 5 + 40 * i; k++) tb.step();
  }
  tb.timing.lat_min = 100;
  for (int round = 0; round < 2; round++) {
    tb.timing.ar_ready = round ? 0.15 : 0.7;
    tb.queue_img(a.next_image());
    bool reached = step_until(tb, [&tb]() { return tb.dut().img_beat_valid && tb.dut().img_beat_last; }, 20000);
    tb.check(reached, "last image beat reached", tb.img_beat);
    // Pulse in the cycle of the last beat, then in each of the two cycles after it
    if (round == 0) pulse();
    else tb.step();
    pulse();
    pulse();
  }
  tb.timing.lat_min = 1;
  tb.timing.ar_ready = 0.7;
  Rng rng(16);
  for (int i = 0; i < 6; i++) {
    tb.queue_read(kPortCt, 12, a.next_read_slot(kPortCt, 12), a.next_read_addr(kPortCt, 12));
    tb.queue_write(12, a.next_write_slot(12), a.next_write_addr(12));
    tb.queue_desc(a.next_desc());
  }
  for (int i = 0; i < 6; i++) {
    for (int k = rng.range(20, 300); k > 0; k--) tb.step();
    pulse();
  }
  tb.queue_img(a.next_image());
  bool ok = finish(tb, 60000);
  std::printf("    %d pulses with no read in progress\n", pulses);
  tb.check(tb.img_ignored - ignored == pulses, "pulses with no read in progress", tb.img_ignored - ignored, pulses);
  tb.check(tb.img_cancelled == cancels, "reads cancelled", tb.img_cancelled - cancels, 0);
  tb.check(tb.img_done - done == 3, "whole reads", tb.img_done - done, 3);
  return ok;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const char* seed_arg = Verilated::commandArgsPlusMatch("seed=");
  if (seed_arg[0]) seed_offset = std::strtoull(seed_arg + 6, nullptr, 0);
  std::printf("seed %lu\n", (unsigned long)seed_offset);
  struct Case {
    const char* name;
    CaseFn fn;
  } cases[] = {
      {"single", case_single},     {"sizes", case_sizes},           {"mixed", case_mixed},
      {"stalls", case_stalls},     {"errors", case_errors},         {"order", case_order},         {"reset", case_reset},
      {"reset_long", case_reset_long}, {"read_rate", case_read_rate}, {"write_rate", case_write_rate},
      {"errors_full", case_errors_full}, {"reset_full", case_reset_full},
      {"cancel_request", case_cancel_request}, {"cancel_mid", case_cancel_mid},
      {"cancel_limbs", case_cancel_limbs}, {"cancel_idle", case_cancel_idle},
  };
  Bench tb(2026);
  Allocator alloc;
  int passed = 0, failed = 0;
  for (const Case& c : cases) {
    std::printf("case %s\n", c.name);
    std::fflush(stdout);
    tb.timing = Timing();
    tb.cmd_rate = 0.7;
    tb.client_rate = 0.5;
    tb.reset(4);
    tb.assertion_failed();
    Counters before = tb.count;
    tb.print_base = tb.count.failures;
    uint64_t start = tb.cycle;
    c.fn(tb, alloc);
    bool asserted = tb.assertion_failed();
    int fails = tb.count.failures - before.failures;
    bool ok = fails == 0 && !asserted;
    std::printf("  %s: %d checks, %d mismatches%s, %lu cycles\n", ok ? "PASS" : "FAIL", tb.count.checks - before.checks,
                fails, asserted ? ", assertion failed" : "", (unsigned long)(tb.cycle - start));
    std::fflush(stdout);
    (ok ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
