// Sequencer testbench
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgb_seq.h"
#include "gb_model.h"
#include "tb_util.h"
#include "verilated.h"

#ifndef ONE_LIMB_RINGS
#define ONE_LIMB_RINGS 0
#endif
#ifndef SPAD_ROWS
#define SPAD_ROWS 304
#endif
#ifndef SEQ_PERF
#define SEQ_PERF 0
#endif
#ifndef KSR
#define KSR 0
#endif

namespace {

constexpr int kTotalLines = 12 * SPAD_ROWS;
constexpr uint64_t kImageAddr = 0x10000000;
constexpr uint64_t kImageAddrBig = 0x10100000;
constexpr uint64_t kImageAddrWide = 0x10200000;
constexpr uint64_t kKeyBase = 0x20000000;
constexpr uint64_t kDataBase = 0x40000000;
// A scenario ends early when no command, launch or record happens for this long
constexpr uint64_t kWatchdogCycles = 300000;


enum UnitId { U_NTT = 0, U_BCONV, U_KMAC, U_MDOWN, U_KEXP, U_AUTO, U_DMA, U_COUNT };
const char* kUnitName[U_COUNT] = {"ntt", "bconv", "kmac", "mdown", "kexp", "auto", "dma"};

struct Pending {
  std::vector<uint32_t> data;
  uint64_t due = 0;
  uint64_t cost = 0;
  uint64_t issued_at = 0;
  std::vector<int> reads;
  std::vector<int> writes;
};

struct Unit {
  bool out_of_order = false;
  size_t capacity = 4;
  int min_delay = 1;
  int max_delay = 20;
  std::deque<Pending> queue;
  bool head_timed = false;
};

struct JobSpec {
  std::string name;
  int queue = 0;
  gbm::Desc desc;
  uint32_t index = 0;
  bool expect_aborted = false;
  bool lost_by_reset = false;
  bool compare_dest = true;
  uint64_t launch_after = 0;
};

struct Harness;

// One scenario: jobs, memory errors and an optional abort
struct Scenario {
  std::string name;
  std::vector<JobSpec> jobs;
  gbm::ErrorMap errors;
  int abort_queue = -1;
  uint64_t abort_after = 0;
  uint64_t reset_after = 0;
  uint64_t max_cycles = 4000000;
  int kexp_delay = 0;
  // When set, the first error response must come before this many write-back completions
  uint64_t error_before_writes = 0;
  // When set, the abort comes three cycles after the first write-back command is taken
  bool abort_at_write = false;
};

struct Harness {
  std::unique_ptr<Vgb_seq> top;
  std::mt19937_64 rng{12345};
  uint64_t cycle = 0;
  int failures = 0;
  std::string scenario;

  // Memory, parameters and the scratchpad
  gbm::Memory mem;
  gbm::Image image_a;
  gbm::Image image_b;
  gbm::Image image_c;
  std::vector<std::vector<uint64_t>> spad;
  std::vector<uint8_t> written;
  std::vector<std::array<int, U_COUNT>> readers;
  std::vector<std::array<int, U_COUNT>> writers;
  const gbm::ErrorOracle* oracle = nullptr;

  Unit unit[U_COUNT];
  std::array<std::vector<int>, 2> bank_accept_src;
  std::array<std::vector<int>, 2> bank_exec_src;
  std::array<int, gbm::kSlots> refs{};
  std::array<int, 2> reads_in_flight{};
  struct PrdSlot {
    bool valid = false;
    std::vector<uint32_t> data;
  };
  PrdSlot prd_pipe[2];
  bool acq_pending = false;
  bool trace = false;
  bool perf = SEQ_PERF != 0;
  std::array<uint64_t, 4> port_free{};
  uint64_t ntt_busy = 0;
  std::vector<uint64_t> record_busy;
  uint64_t ntt_idle_since = 0;
  std::map<uint32_t, uint64_t> idle_by_kind;
  struct Latency {
    uint64_t count = 0, sum = 0, min = ~uint64_t(0), max = 0;
  };
  std::map<std::string, Latency> latency;
  std::array<uint64_t, U_COUNT> issued{};
  std::vector<uint64_t> record_cycles;
  int acq_pending_slot = 0;

  // Busy cycles per rotation, for the cause table of a single rotation job
  enum Cause { C_KMAC = 0, C_KEY_B, C_KEY_A, C_WRITE, C_OTHER, C_COUNT };
  struct PassProfile {
    uint64_t cycles = 0, key_port = 0, kexp_lanes = 0, ntt = 0, write = 0;
    std::array<uint64_t, C_COUNT> idle{};
  };
  std::vector<PassProfile> passes;
  uint64_t pass_writes = 0;
  size_t pass_count = 0;
  uint64_t writes_seen = 0;
  uint64_t writes_at_error = 0;
  bool error_seen = false;
  uint64_t first_write_issue = 0;

  explicit Harness() : top(new Vgb_seq) {
    spad.assign(kTotalLines, std::vector<uint64_t>(256, 0));
    written.assign(kTotalLines, 0);
    readers.assign(kTotalLines, {});
    writers.assign(kTotalLines, {});
    unit[U_KEXP].out_of_order = true;
    unit[U_KEXP].capacity = 6;
    unit[U_KEXP].max_delay = 120;
    unit[U_DMA].out_of_order = true;
    unit[U_DMA].capacity = 8;
    unit[U_DMA].min_delay = 5;
    unit[U_DMA].max_delay = 150;
    unit[U_NTT].max_delay = 40;
    unit[U_BCONV].max_delay = 12;
  }

  void fail(const std::string& what) {
    if (failures < 20) {
      std::printf("  ERROR [%s] cycle %llu: %s\n", scenario.c_str(),
                  static_cast<unsigned long long>(cycle), what.c_str());
    }
    failures++;
  }

  void set_perf_units() {
    const size_t caps[U_COUNT] = {2, 2, 2, 2, 24, 8, 32};
    for (int u = 0; u < U_COUNT; u++) unit[u].capacity = caps[u];
  }

  int rnd(int lo, int hi) { return lo + int(rng() % uint64_t(hi - lo + 1)); }
  bool chance(int percent) { return int(rng() % 100) < percent; }

  const gbm::Image* image_of(int slot) const {
    if (slot == 0) return &image_a;
    if (slot == 1) return &image_b;
    if (slot == 3 && !perf) return &image_c;
    return nullptr;
  }

  // Scratchpad limb access
  gbm::Limb read_limb(int slot, int logn) {
    int lines = (1 << logn) / 256;
    gbm::Limb limb(size_t(1) << logn);
    for (int k = 0; k < lines; k++) {
      if (slot + k >= kTotalLines) {
        fail("limb read past the scratchpad");
        return limb;
      }
      for (int c = 0; c < 256; c++) limb[size_t(k) * 256 + c] = spad[slot + k][c];
    }
    return limb;
  }

  void write_limb(int slot, const gbm::Limb& limb) {
    int lines = int(limb.size() / 256);
    for (int k = 0; k < lines; k++) {
      if (slot + k >= kTotalLines) {
        fail("limb write past the scratchpad");
        return;
      }
      for (int c = 0; c < 256; c++) spad[slot + k][c] = limb[size_t(k) * 256 + c];
      written[slot + k] = 1;
    }
  }

  static void add_limb(std::vector<int>& lines, int slot, int logn) {
    for (int k = 0; k < (1 << logn) / 256; k++) lines.push_back(slot + k);
  }

  // Lines a command reads and writes
  void footprint(int u, const uint32_t* d, std::vector<int>& rd, std::vector<int>& wr) {
    switch (u) {
      case U_NTT: {
        int logn = int(get_bits(d, 13, 5));
        add_limb(rd, int(get_bits(d, 18, 16)), logn);
        add_limb(wr, int(get_bits(d, 34, 16)), logn);
        break;
      }
      case U_BCONV: {
        int op = int(get_bits(d, 0, 2));
        int bank = int(get_bits(d, 14, 1));
        int logn = int(get_bits(d, 15, 5));
        int src = int(get_bits(d, 51, 16));
        int dst = int(get_bits(d, 67, 16));
        if (op == 0) {
          std::vector<int> list;
          int first = int(get_bits(d, 24, 6));
          int count = int(get_bits(d, 30, 4));
          for (int i = 0; i < count; i++) list.push_back(first + i);
          if (get_bits(d, 34, 1)) list.push_back(int(get_bits(d, 35, 6)));
          bank_accept_src[bank] = list;
        } else if (op == 1) {
          add_limb(rd, src, logn);
          add_limb(wr, dst, logn);
        } else {
          int lines = (1 << logn) / 256;
          for (size_t s = 0; s < bank_accept_src[bank].size(); s++) {
            add_limb(rd, src + int(s) * lines, logn);
          }
          add_limb(wr, dst, logn);
        }
        break;
      }
      case U_KMAC: {
        int logn = int(get_bits(d, 13, 5));
        bool first = get_bits(d, 12, 1);
        add_limb(rd, int(get_bits(d, 91, 16)), logn);
        add_limb(rd, int(get_bits(d, 107, 16)), logn);
        add_limb(rd, int(get_bits(d, 123, 16)), logn);
        if (!first) {
          add_limb(rd, int(get_bits(d, 139, 16)), logn);
          add_limb(rd, int(get_bits(d, 155, 16)), logn);
        }
        add_limb(wr, int(get_bits(d, 139, 16)), logn);
        add_limb(wr, int(get_bits(d, 155, 16)), logn);
        break;
      }
      case U_MDOWN: {
        int logn = int(get_bits(d, 13, 5));
        bool combine = get_bits(d, 0, 1);
        bool use_c = get_bits(d, 19, 1);
        add_limb(rd, int(get_bits(d, 93, 16)), logn);
        if (combine) add_limb(rd, int(get_bits(d, 109, 16)), logn);
        if (use_c) add_limb(rd, int(get_bits(d, 125, 16)), logn);
        add_limb(wr, int(get_bits(d, 141, 16)), logn);
        break;
      }
      case U_KEXP:
        add_limb(wr, int(get_bits(d, 69, 16)), int(get_bits(d, 12, 5)));
        break;
      case U_AUTO: {
        int logn = int(get_bits(d, 12, 5));
        add_limb(rd, int(get_bits(d, 34, 16)), logn);
        add_limb(wr, int(get_bits(d, 50, 16)), logn);
        break;
      }
      default: {
        int logn = int(get_bits(d, 15, 5));
        if (get_bits(d, 0, 1)) {
          add_limb(rd, int(get_bits(d, 20, 16)), logn);
        } else {
          add_limb(wr, int(get_bits(d, 20, 16)), logn);
        }
        break;
      }
    }
  }

  // Check that sources are complete and destinations free at issue. Commands of one unit
  // get no exemption, so the sequencer never relies on a unit's internal order.
  void check_issue(int u, const std::vector<int>& rd, const std::vector<int>& wr) {
    for (int line : rd) {
      if (line < 0 || line >= kTotalLines) {
        fail(std::string(kUnitName[u]) + " reads outside the scratchpad");
        return;
      }
      for (int v = 0; v < U_COUNT; v++) {
        if (writers[line][v] > 0) {
          fail(std::string(kUnitName[u]) + " reads line " + std::to_string(line) +
               " while " + kUnitName[v] + " writes it");
          return;
        }
      }
      if (!written[line]) {
        fail(std::string(kUnitName[u]) + " reads unwritten line " + std::to_string(line));
        return;
      }
    }
    for (int line : wr) {
      if (line < 0 || line >= kTotalLines) {
        fail(std::string(kUnitName[u]) + " writes outside the scratchpad");
        return;
      }
      for (int v = 0; v < U_COUNT; v++) {
        if (readers[line][v] > 0 || writers[line][v] > 0) {
          fail(std::string(kUnitName[u]) + " overwrites line " + std::to_string(line) +
               " still used by " + kUnitName[v]);
          return;
        }
      }
    }
  }

  void mark(int u, const std::vector<int>& rd, const std::vector<int>& wr, int delta) {
    for (int line : rd) {
      if (line >= 0 && line < kTotalLines) readers[line][u] += delta;
    }
    for (int line : wr) {
      if (line >= 0 && line < kTotalLines) writers[line][u] += delta;
    }
  }

  static gbm::Seed seed_of(const uint32_t* d, int lsb) {
    gbm::Seed s{};
    for (int b = 0; b < 32; b++) s[b] = uint8_t(get_bits(d, lsb + 8 * b, 8));
    return s;
  }

  // Occupancy of one command in the performance mode, from the architecture's rates
  uint64_t cost_of(int u, const uint32_t* d) {
    int logn = 12;
    switch (u) {
      case U_NTT: logn = int(get_bits(d, 13, 5)); break;
      case U_BCONV: logn = int(get_bits(d, 15, 5)); break;
      case U_KMAC: logn = int(get_bits(d, 13, 5)); break;
      case U_MDOWN: logn = int(get_bits(d, 13, 5)); break;
      case U_KEXP: logn = int(get_bits(d, 12, 5)); break;
      case U_AUTO: logn = int(get_bits(d, 12, 5)); break;
      default: logn = int(get_bits(d, 15, 5)); break;
    }
    uint64_t n = uint64_t(1) << logn;
    uint64_t lines = n / 256;
    switch (u) {
      case U_NTT: return (n / 2) * uint64_t(logn) / 128;
      case U_BCONV: {
        int op = int(get_bits(d, 0, 2));
        if (op == 0) return 24;
        if (op == 1) return lines;
        return lines * bank_accept_src[get_bits(d, 14, 1)].size();
      }
      case U_KMAC: return lines * 5;
      case U_MDOWN: return lines * 4;
      case U_KEXP: return n * 5 * 24 / 168;
      case U_AUTO: return lines + 15;
      default: return n * 9 / 128;
    }
  }

  // Run one command on the scratchpad; returns the DMA response
  uint8_t execute(int u, const uint32_t* d) {
    switch (u) {
      case U_NTT: {
        int logn = int(get_bits(d, 13, 5));
        uint64_t q = get_bits(d, 50, 36);
        uint64_t mu = get_bits(d, 86, 37);
        uint64_t root = get_bits(d, 123, 36);
        if (mu != gbm::barrett_mu(q)) fail("ntt command with a wrong Barrett constant");
        gbm::Limb limb = read_limb(int(get_bits(d, 18, 16)), logn);
        if (get_bits(d, 12, 1)) {
          gbm::intt(limb, q, root, logn);
        } else {
          gbm::ntt(limb, q, root, logn);
        }
        write_limb(int(get_bits(d, 34, 16)), limb);
        return 0;
      }
      case U_BCONV: {
        int op = int(get_bits(d, 0, 2));
        int bank = int(get_bits(d, 14, 1));
        int logn = int(get_bits(d, 15, 5));
        int src = int(get_bits(d, 51, 16));
        int dst = int(get_bits(d, 67, 16));
        uint64_t q = get_bits(d, 83, 36);
        const gbm::Image& img = *image_of(int(get_bits(d, 20, 3)));
        if (op == 0) {
          std::vector<int> list;
          int first = int(get_bits(d, 24, 6));
          int count = int(get_bits(d, 30, 4));
          for (int i = 0; i < count; i++) list.push_back(first + i);
          if (get_bits(d, 34, 1)) list.push_back(int(get_bits(d, 35, 6)));
          bank_exec_src[bank] = list;
          return 0;
        }
        const std::vector<int>& list = bank_exec_src[bank];
        if (op == 1) {
          int p = int(get_bits(d, 41, 4));
          if (p >= int(list.size())) {
            fail("bconv y step past the source list");
            return 0;
          }
          if (q != img.q(list[p])) fail("bconv y step with the wrong prime");
          write_limb(dst, gbm::bconv_ystep(img, list, list[p], read_limb(src, logn)));
          return 0;
        }
        int tgt = int(get_bits(d, 45, 6));
        if (q != img.q(tgt)) fail("bconv target with the wrong prime");
        std::vector<gbm::Limb> y;
        int lines = (1 << logn) / 256;
        for (size_t s = 0; s < list.size(); s++) y.push_back(read_limb(src + int(s) * lines, logn));
        write_limb(dst, gbm::bconv_target(img, list, y, tgt));
        return 0;
      }
      case U_KMAC: {
        int logn = int(get_bits(d, 13, 5));
        uint64_t q = get_bits(d, 18, 36);
        bool first = get_bits(d, 12, 1);
        gbm::Limb x = read_limb(int(get_bits(d, 91, 16)), logn);
        gbm::Limb kb = read_limb(int(get_bits(d, 107, 16)), logn);
        gbm::Limb ka = read_limb(int(get_bits(d, 123, 16)), logn);
        int acc0 = int(get_bits(d, 139, 16));
        int acc1 = int(get_bits(d, 155, 16));
        gbm::Limb a0 = gbm::limb_mul(x, kb, q);
        gbm::Limb a1 = gbm::limb_mul(x, ka, q);
        if (!first) {
          a0 = gbm::limb_add(a0, read_limb(acc0, logn), q);
          a1 = gbm::limb_add(a1, read_limb(acc1, logn), q);
        }
        write_limb(acc0, a0);
        write_limb(acc1, a1);
        return 0;
      }
      case U_MDOWN: {
        int logn = int(get_bits(d, 13, 5));
        bool combine = get_bits(d, 0, 1);
        bool fused = get_bits(d, 18, 1);
        bool use_c = get_bits(d, 19, 1);
        uint64_t q = get_bits(d, 20, 36);
        uint64_t sa = get_bits(d, 157, 36);
        uint64_t sb = get_bits(d, 193, 36);
        gbm::Limb acc = read_limb(int(get_bits(d, 93, 16)), logn);
        gbm::Limb c;
        if (use_c) c = read_limb(int(get_bits(d, 125, 16)), logn);
        gbm::Limb r;
        if (!combine) {
          r = use_c ? gbm::limb_add(acc, gbm::limb_scale(c, sa, q), q) : acc;
        } else {
          gbm::Limb conv = read_limb(int(get_bits(d, 109, 16)), logn);
          r = gbm::limb_scale(gbm::limb_sub(acc, conv, q), sa, q);
          if (use_c) r = gbm::limb_add(r, c, q);
          if (fused) r = gbm::limb_scale(r, sb, q);
        }
        write_limb(int(get_bits(d, 141, 16)), r);
        return 0;
      }
      case U_AUTO: {
        int logn = int(get_bits(d, 12, 5));
        uint32_t k = uint32_t(get_bits(d, 17, 17));
        if ((k & 1) == 0 || k >= (2u << logn)) fail("automorphism with an illegal Galois element");
        write_limb(int(get_bits(d, 50, 16)),
                   gbm::automorphism_ntt(read_limb(int(get_bits(d, 34, 16)), logn), logn, k));
        return 0;
      }
      case U_KEXP: {
        int logn = int(get_bits(d, 12, 5));
        uint64_t q = get_bits(d, 17, 36);
        int keyset = int(get_bits(d, 53, 8));
        int digit = int(get_bits(d, 61, 8));
        gbm::Seed seed = seed_of(d, 85);
        write_limb(int(get_bits(d, 69, 16)), gbm::expand_key_a(seed, keyset, digit, q, logn));
        return 0;
      }
      default: {
        int logn = int(get_bits(d, 15, 5));
        int port = int(get_bits(d, 1, 2));
        int slot = int(get_bits(d, 20, 16));
        uint64_t addr = get_bits(d, 36, 64);
        uint64_t lb = gbm::limb_bytes(logn);
        if (get_bits(d, 0, 1)) {
          if (port != gbm::PORT_CT) fail("write-back on a key port");
          uint8_t resp = oracle->write_resp(addr, lb);
          if (resp < 2) mem.store_limb(addr, read_limb(slot, logn));
          return resp;
        }
        int ask = (port == gbm::PORT_CT) ? gbm::PORT_CT : gbm::PORT_KEY0;
        uint8_t resp = oracle->read_resp(ask, addr, lb);
        write_limb(slot, mem.load_limb(addr, logn));
        return resp;
      }
    }
  }

  // Constant read port data
  std::vector<uint32_t> prd_answer(int slot, int kind, int a, int b) {
    std::vector<uint32_t> w(8, 0);
    const gbm::Image* img = image_of(slot);
    if (img == nullptr) {
      fail("constant read of an empty slot");
      return w;
    }
    auto put = [&](uint64_t v) { set_bits(w, 0, 64, v); };
    std::vector<int> p;
    for (int k = 0; k < img->np; k++) p.push_back(img->p_index(k));
    switch (kind) {
      case 0: put(img->prime[a].q); break;
      case 1: put(img->prime[a].mu); break;
      case 2: put(img->prime[a].psi); break;
      case 3: put(img->prime[a].psi_inv); break;
      case 4:
        for (int i = 0; i < 32; i++) set_bits(w, 8 * i, 8, img->prime[a].seed[i]);
        break;
      case 5: put(img->inv(a, b)); break;
      case 6: put(gbm::prod_inv_mod(*img, p, a)); break;
      case 7: put(gbm::prod_mod(*img, p, a)); break;
      case 8:
        set_bits(w, 0, 32, gbm::kImgMagic);
        set_bits(w, 32, 8, gbm::kImgVersion);
        set_bits(w, 40, 8, img->logn);
        set_bits(w, 48, 8, img->nq);
        set_bits(w, 56, 8, img->np);
        break;
      case 9:
        set_bits(w, 0, 8, img->keyset[a].dnum);
        set_bits(w, 8, 8, img->keyset[a].lmax);
        set_bits(w, 32, 32, img->keyset[a].galois);
        set_bits(w, 64, 64, img->keyset[a].b_base);
        break;
      default: fail("unknown constant kind"); break;
    }
    return w;
  }

  // Per-unit port access
  bool cmd_valid(int u) {
    switch (u) {
      case U_NTT: return top->ntt_cmd_valid;
      case U_BCONV: return top->bconv_cmd_valid;
      case U_KMAC: return top->kmac_cmd_valid;
      case U_MDOWN: return top->mdown_cmd_valid;
      case U_KEXP: return top->kexp_cmd_valid;
      case U_AUTO: return top->auto_cmd_valid;
      default: return top->dma_cmd_valid;
    }
  }
  std::vector<uint32_t> cmd_data(int u) {
    switch (u) {
      case U_NTT: return std::vector<uint32_t>(&top->ntt_cmd_data[0], &top->ntt_cmd_data[0] + 5);
      case U_BCONV:
        return std::vector<uint32_t>(&top->bconv_cmd_data[0], &top->bconv_cmd_data[0] + 5);
      case U_KMAC: return std::vector<uint32_t>(&top->kmac_cmd_data[0], &top->kmac_cmd_data[0] + 6);
      case U_MDOWN:
        return std::vector<uint32_t>(&top->mdown_cmd_data[0], &top->mdown_cmd_data[0] + 8);
      case U_KEXP:
        return std::vector<uint32_t>(&top->kexp_cmd_data[0], &top->kexp_cmd_data[0] + 11);
      case U_AUTO:
        return std::vector<uint32_t>(&top->auto_cmd_data[0], &top->auto_cmd_data[0] + 3);
      default: return std::vector<uint32_t>(&top->dma_cmd_data[0], &top->dma_cmd_data[0] + 4);
    }
  }
  void set_ready(int u, bool r) {
    switch (u) {
      case U_NTT: top->ntt_cmd_ready = r; break;
      case U_BCONV: top->bconv_cmd_ready = r; break;
      case U_KMAC: top->kmac_cmd_ready = r; break;
      case U_MDOWN: top->mdown_cmd_ready = r; break;
      case U_KEXP: top->kexp_cmd_ready = r; break;
      case U_AUTO: top->auto_cmd_ready = r; break;
      default: top->dma_cmd_ready = r; break;
    }
  }
  void set_done(int u, bool v, uint32_t tag) {
    switch (u) {
      case U_NTT: top->ntt_done_valid = v; top->ntt_done_tag = tag; break;
      case U_BCONV: top->bconv_done_valid = v; top->bconv_done_tag = tag; break;
      case U_KMAC: top->kmac_done_valid = v; top->kmac_done_tag = tag; break;
      case U_MDOWN: top->mdown_done_valid = v; top->mdown_done_tag = tag; break;
      case U_KEXP: top->kexp_done_valid = v; top->kexp_done_tag = tag; break;
      case U_AUTO: top->auto_done_valid = v; top->auto_done_tag = tag; break;
      default: top->dma_done_valid = v; top->dma_done_tag = tag; break;
    }
  }
  // Command kind for the latency table of the performance mode
  static std::string kind_name(int u, const uint32_t* d, uint32_t tag) {
    static const char* const ntt[3] = {"ModUp INTT", "target NTT", "ModDown INTT"};
    static const char* const bconv[3] = {"SETUP", "YSTEP", "TARGET"};
    static const char* const dma[4] = {"input", "key b", "c", "write-back"};
    std::string name = std::string("gb_") + kUnitName[u];
    switch (u) {
      case U_NTT: return name + " " + ntt[std::min((tag >> 7) & 15, 2u)];
      case U_BCONV: return name + " " + bconv[std::min(uint32_t(get_bits(d, 0, 2)), 2u)];
      case U_MDOWN: return name + ((tag >> 9) & 1 ? " PRE" : " COMBINE");
      case U_DMA: return name + " " + dma[std::min((tag >> 7) & 15, 3u)];
      default: return name;
    }
  }
  static int tag_lsb(int u) { return u == U_BCONV ? 2 : (u == U_MDOWN ? 1 : (u == U_DMA ? 3 : 0)); }

  // Finish due commands, at most one per unit and cycle
  void drive_done() {
    for (int u = 0; u < U_COUNT; u++) {
      set_done(u, false, 0);
      Unit& un = unit[u];
      if (un.queue.empty()) continue;
      size_t pick = un.queue.size();
      if (un.out_of_order) {
        std::vector<size_t> ready;
        for (size_t i = 0; i < un.queue.size(); i++) {
          if (un.queue[i].due <= cycle) ready.push_back(i);
        }
        if (!ready.empty()) pick = ready[rng() % ready.size()];
      } else {
        if (!un.head_timed) {
          un.queue.front().due =
              cycle + (perf ? un.queue.front().cost : uint64_t(rnd(un.min_delay, un.max_delay)));
          if (perf && u == U_NTT) ntt_busy += un.queue.front().cost;
          un.head_timed = true;
        }
        if (un.queue.front().due <= cycle) pick = 0;
      }
      if (pick == un.queue.size()) continue;
      Pending p = un.queue[pick];
      un.queue.erase(un.queue.begin() + long(pick));
      if (u == U_NTT && un.queue.empty()) ntt_idle_since = cycle;
      if (!un.out_of_order) un.head_timed = false;
      uint8_t resp = execute(u, p.data.data());
      mark(u, p.reads, p.writes, -1);
      uint32_t tag = uint32_t(get_bits(p.data.data(), tag_lsb(u), 12));
      if (perf) {
        Latency& l = latency[kind_name(u, p.data.data(), tag)];
        uint64_t t = cycle - p.issued_at;
        l.count++;
        l.sum += t;
        l.min = std::min(l.min, t);
        l.max = std::max(l.max, t);
      }
      set_done(u, true, tag);
      if (trace) {
        std::printf("    %llu done %s tag %03x\n", static_cast<unsigned long long>(cycle),
                    kUnitName[u], unsigned(tag));
      }
      if (u == U_DMA && get_bits(p.data.data(), 0, 1)) writes_seen++;
      if (u == U_DMA && resp >= 2 && !error_seen) {
        error_seen = true;
        writes_at_error = writes_seen;
      }
      if (u == U_DMA) {
        top->dma_done_resp = resp;
        if (!get_bits(p.data.data(), 0, 1) && ((tag >> 7) & 15) == 0) {
          reads_in_flight[tag >> 11]--;
        }
      }
    }
  }

  void accept_commands() {
    for (int u = 0; u < U_COUNT; u++) {
      bool ready = false;
      switch (u) {
        case U_NTT: ready = top->ntt_cmd_ready; break;
        case U_BCONV: ready = top->bconv_cmd_ready; break;
        case U_KMAC: ready = top->kmac_cmd_ready; break;
        case U_MDOWN: ready = top->mdown_cmd_ready; break;
        case U_KEXP: ready = top->kexp_cmd_ready; break;
        case U_AUTO: ready = top->auto_cmd_ready; break;
        default: ready = top->dma_cmd_ready; break;
      }
      if (!ready || !cmd_valid(u)) continue;
      Pending p;
      p.data = cmd_data(u);
      footprint(u, p.data.data(), p.reads, p.writes);
      if (trace) {
        std::printf("    %llu issue %s tag %03x lines %d..%d\n", static_cast<unsigned long long>(cycle),
                    kUnitName[u], unsigned(get_bits(p.data.data(), tag_lsb(u), 12)),
                    p.writes.empty() ? -1 : p.writes.front(), p.writes.empty() ? -1 : p.writes.back());
      }
      check_issue(u, p.reads, p.writes);
      mark(u, p.reads, p.writes, 1);
      p.due = cycle + uint64_t(rnd(unit[u].min_delay, unit[u].max_delay));
      p.issued_at = cycle;
      if (perf && u == U_NTT && unit[u].queue.empty() && cycle > ntt_idle_since) {
        uint32_t kind = uint32_t(get_bits(p.data.data(), 7, 4));
        idle_by_kind[kind] += cycle - ntt_idle_since;
        if (trace && cycle - ntt_idle_since > 300) {
          std::printf("    gap %llu before ntt tag %03x at %llu\n",
                      static_cast<unsigned long long>(cycle - ntt_idle_since),
                      unsigned(get_bits(p.data.data(), 0, 12)), static_cast<unsigned long long>(cycle));
        }
      }
      if (perf) {
        p.cost = cost_of(u, p.data.data());
        p.due = cycle + p.cost;
        if (u == U_DMA) {
          // Reads and writes of the ciphertext port use separate AXI channels
          int port = get_bits(p.data.data(), 0, 1) ? 3 : int(get_bits(p.data.data(), 1, 2));
          port_free[port] = std::max(port_free[port], cycle) + p.cost;
          p.due = port_free[port] + 300;
        }
      }
      if (u == U_DMA) {
        uint32_t tag = uint32_t(get_bits(p.data.data(), 3, 12));
        if (get_bits(p.data.data(), 0, 1) && first_write_issue == 0) first_write_issue = cycle;
        if (get_bits(p.data.data(), 0, 1)) {
          if (reads_in_flight[tag >> 11] != 0) fail("write-back while an input read is in flight");
        } else if (((tag >> 7) & 15) == 0) {
          reads_in_flight[tag >> 11]++;
        }
      }
      issued[u]++;
      unit[u].queue.push_back(p);
    }
  }

  // Charge this cycle to the current rotation of the job
  void profile_cycle() {
    if (!perf || pass_writes == 0) return;
    size_t r = size_t(writes_seen / pass_writes);
    if (r >= passes.size()) passes.resize(r + 1);
    PassProfile& pp = passes[r];
    bool key_reads = false;
    for (const Pending& p : unit[U_DMA].queue) {
      if (!get_bits(p.data.data(), 0, 1) && get_bits(p.data.data(), 1, 2) != 0) key_reads = true;
    }
    pp.cycles++;
    pp.key_port += uint64_t(cycle < port_free[1]) + uint64_t(cycle < port_free[2]);
    pp.kexp_lanes += unit[U_KEXP].queue.size();
    pp.write += uint64_t(cycle < port_free[3]);
    if (!unit[U_NTT].queue.empty()) {
      pp.ntt++;
    } else if (!unit[U_KMAC].queue.empty()) {
      pp.idle[C_KMAC]++;
    } else if (key_reads) {
      pp.idle[C_KEY_B]++;
    } else if (!unit[U_KEXP].queue.empty()) {
      pp.idle[C_KEY_A]++;
    } else if (cycle < port_free[3] + 300) {
      pp.idle[C_WRITE]++;
    } else {
      pp.idle[C_OTHER]++;
    }
  }

  void print_passes() {
    if (passes.empty()) return;
    std::printf("  per rotation: cycles, key port busy (mean of two), kexp busy (lane-cycles / 24), "
                "butterflies busy, write-back busy; butterflies idle waiting for key inner product, "
                "key b, key a, write-back, other\n");
    for (size_t r = 0; r < passes.size() && r < pass_count; r++) {
      const PassProfile& pp = passes[r];
      std::printf("    rotation %zu: %llu %llu %llu %llu %llu; %llu %llu %llu %llu %llu\n", r,
                  (unsigned long long)pp.cycles, (unsigned long long)(pp.key_port / 2),
                  (unsigned long long)(pp.kexp_lanes / 24), (unsigned long long)pp.ntt,
                  (unsigned long long)pp.write, (unsigned long long)pp.idle[C_KMAC],
                  (unsigned long long)pp.idle[C_KEY_B], (unsigned long long)pp.idle[C_KEY_A],
                  (unsigned long long)pp.idle[C_WRITE], (unsigned long long)pp.idle[C_OTHER]);
    }
  }

  void tick() {
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
    cycle++;
  }

  void reset() {
    top->rst_n = 0;
    top->job_valid = 0;
    top->cpl_ready = 0;
    top->abort_valid = 0;
    top->acq_ok = 0;
    top->prd_req_ready = 0;
    top->prd_rsp_valid = 0;
    for (int u = 0; u < U_COUNT; u++) {
      set_ready(u, false);
      set_done(u, false, 0);
      unit[u].queue.clear();
      unit[u].head_timed = false;
    }
    for (auto& r : readers) r.fill(0);
    for (auto& w : writers) w.fill(0);
    top->clk = 0;
    top->eval();
    for (int i = 0; i < 16; i++) tick();
    top->rst_n = 1;
    prd_pipe[0].valid = prd_pipe[1].valid = false;
    acq_pending = false;
    port_free.fill(0);
    idle_by_kind.clear();
    latency.clear();
    issued.fill(0);
    ntt_idle_since = cycle + 16;
    ntt_busy = 0;
    record_cycles.clear();
    record_busy.clear();
    passes.clear();
    writes_seen = 0;
    writes_at_error = 0;
    error_seen = false;
    first_write_issue = 0;
    reads_in_flight = {0, 0};
    refs.fill(0);
  }

  // Run a scenario and compare with the model
  void run(Scenario& sc) {
    scenario = sc.name;
    oracle = &sc.errors;
    int before = failures;
    std::printf("case %s: %zu job(s)\n", sc.name.c_str(), sc.jobs.size());
    std::fflush(stdout);

    // Expected records and memory from the model, job by job in launch order
    gbm::Memory model_mem = mem;
    gbm::Engine engine(KSR != 0, SPAD_ROWS);
    engine.param_load(model_mem, 0, 0, kImageAddr);
    engine.param_load(model_mem, 0, 1, kImageAddrBig);
    if (!perf) engine.param_load(model_mem, 0, 3, kImageAddrWide);
    std::vector<gbm::Record> expect;
    for (JobSpec& j : sc.jobs) {
      uint8_t bytes[64];
      j.desc.encode(bytes);
      if (j.lost_by_reset) {
        expect.push_back(gbm::Record());
      } else if (j.expect_aborted) {
        gbm::Record r;
        r.status = gbm::ST_ABORTED;
        r.queue = uint8_t(j.queue);
        r.slot = j.desc.slot;
        r.opcode = j.desc.opcode;
        r.host_tag = j.desc.host_tag;
        r.generation = 1;
        r.desc_index = j.index;
        expect.push_back(r);
      } else {
        expect.push_back(engine.run_job(model_mem, bytes, j.queue, j.index, sc.errors));
      }
    }

    reset();
    pass_writes = 0;
    if (sc.jobs.size() == 1 && sc.jobs[0].desc.opcode == gbm::OP_ROT) {
      const gbm::Desc& d = sc.jobs[0].desc;
      pass_writes = 2 * uint64_t(d.rescale ? d.level : d.level + 1);
      pass_count = d.rots;
    }
    size_t next_job = 0;
    std::vector<gbm::Record> got(sc.jobs.size());
    std::vector<bool> have(sc.jobs.size(), false);
    std::map<int, uint32_t> last_index;
    size_t records = 0;
    uint64_t start = cycle;
    uint64_t abort_at = (sc.abort_queue >= 0 && !sc.abort_at_write) ? start + sc.abort_after : 0;
    uint64_t reset_at = sc.reset_after != 0 ? start + sc.reset_after : 0;
    uint64_t idle_cycles = 0;
    uint64_t first_launch = 0;
    uint64_t first_fetch = 0;
    uint64_t first_transform = 0;
    size_t expected = 0;
    for (const JobSpec& j : sc.jobs) expected += j.lost_by_reset ? 0 : 1;

    uint64_t last_progress = cycle;
    uint64_t progress_marks = 0;
    while (records < expected && cycle - start < sc.max_cycles) {
      // Reset in mid-traffic; the jobs already launched are forgotten
      if (reset_at != 0 && cycle == reset_at) {
        std::printf("  reset at cycle %llu\n", static_cast<unsigned long long>(cycle - start));
        reset();
        first_launch = 0;
        first_fetch = 0;
        first_transform = 0;
      }

      // Inputs for this cycle
      top->cycle = cycle;
      if (sc.abort_at_write && abort_at == 0 && first_write_issue != 0) abort_at = first_write_issue + 3;
      top->abort_valid = (sc.abort_queue >= 0 && cycle == abort_at);
      top->abort_queue = sc.abort_queue >= 0 ? sc.abort_queue : 0;
      top->cpl_ready = perf || chance(80);
      top->prd_req_ready = perf || chance(75);
      for (int u = 0; u < U_COUNT; u++) {
        set_ready(u, unit[u].queue.size() < unit[u].capacity && (perf || chance(85)));
      }
      drive_done();

      // Constant responses two cycles after acceptance
      top->prd_rsp_valid = prd_pipe[1].valid;
      if (prd_pipe[1].valid) {
        for (int i = 0; i < 8; i++) top->prd_rsp_data[i] = prd_pipe[1].data[i];
      }

      // Reference answers one cycle after the request
      top->acq_ok = 0;
      if (acq_pending) {
        bool ok = image_of(acq_pending_slot) != nullptr;
        top->acq_ok = ok;
        top->acq_image = 0;
        top->acq_gen = ok ? 1 : 0;
        if (ok) refs[acq_pending_slot]++;
        acq_pending = false;
      }

      // Offer the next job as the command unit would
      top->job_valid = 0;
      if (next_job < sc.jobs.size()) {
        JobSpec& j = sc.jobs[next_job];
        bool blocked = j.desc.fence && ((top->queue_busy >> j.queue) & 1);
        if (!j.lost_by_reset && reset_at != 0 && cycle <= reset_at) blocked = true;
        if (cycle < start + j.launch_after) blocked = true;
        if (!blocked) {
          uint8_t bytes[64];
          j.desc.encode(bytes);
          for (int i = 0; i < 16; i++) {
            uint32_t w = 0;
            for (int b = 0; b < 4; b++) w |= uint32_t(bytes[4 * i + b]) << (8 * b);
            top->job_desc[i] = w;
          }
          top->job_queue = j.queue;
          top->job_index = j.index;
          top->job_valid = 1;
        }
      }
      top->eval();

      // Sample handshakes before the edge
      bool job_fire = top->job_valid && top->job_ready;
      if (top->acq_valid) {
        if (!job_fire) fail("reference taken without a launch");
        acq_pending = true;
        acq_pending_slot = top->acq_slot;
      }
      if (top->rel_valid) {
        if (--refs[top->rel_slot] < 0) fail("reference released twice");
      }
      prd_pipe[1] = prd_pipe[0];
      prd_pipe[0].valid = false;
      if (top->prd_req_valid && top->prd_req_ready) {
        prd_pipe[0].valid = true;
        prd_pipe[0].data = prd_answer(top->prd_req_slot, top->prd_req_kind, top->prd_req_index_a,
                                      top->prd_req_index_b);
      }
      if (job_fire && first_launch == 0) first_launch = cycle;
      if (first_launch != 0 && first_fetch == 0 && top->dma_cmd_valid && top->dma_cmd_ready) {
        first_fetch = cycle;
      }
      if (first_launch != 0 && first_transform == 0 && top->ntt_cmd_valid && top->ntt_cmd_ready) {
        first_transform = cycle;
      }
      accept_commands();
      if (first_launch != 0) profile_cycle();
      if (top->dp_idle) idle_cycles++;
      if (top->cpl_valid && top->cpl_ready) {
        uint8_t bytes[64];
        for (int i = 0; i < 16; i++) {
          for (int b = 0; b < 4; b++) bytes[4 * i + b] = uint8_t(top->cpl_record[i] >> (8 * b));
        }
        gbm::Record r = gbm::Record::decode(bytes);
        uint64_t rs = get_bits(&top->cpl_record[0], 128, 64);
        uint64_t re = get_bits(&top->cpl_record[0], 192, 64);
        if (re < rs) fail("record ends before it starts");
        if (top->cpl_queue != r.queue) fail("record queue differs from cpl_queue");
        auto it = last_index.find(r.queue);
        if (it != last_index.end() && r.desc_index <= it->second) {
          fail("records of queue " + std::to_string(r.queue) + " out of order");
        }
        last_index[r.queue] = r.desc_index;
        record_cycles.push_back(cycle);
        record_busy.push_back(ntt_busy);
        bool matched = false;
        for (size_t k = 0; k < sc.jobs.size(); k++) {
          if (!have[k] && sc.jobs[k].queue == r.queue && sc.jobs[k].index == r.desc_index) {
            got[k] = r;
            have[k] = true;
            matched = true;
            if (bool(top->cpl_irq) != sc.jobs[k].desc.irq) fail("cpl_irq differs from the IRQ flag");
            bool rejected = r.status >= gbm::ST_BAD_OPCODE && r.status != gbm::ST_DESC_ERROR;
            if (rejected && rs != re) fail("rejection with START != END");
            std::printf("  record %s: status 0x%02x after %llu cycles\n",
                        sc.jobs[k].name.c_str(), r.status,
                        static_cast<unsigned long long>(re - rs));
          }
        }
        if (!matched) fail("record for an unknown descriptor");
        records++;
      }
      if (job_fire) next_job++;

      // Stop a hung scenario early
      uint64_t marks = records + next_job;
      for (int u = 0; u < U_COUNT; u++) marks += issued[u];
      if (marks != progress_marks) {
        progress_marks = marks;
        last_progress = cycle;
      } else if (cycle - last_progress > kWatchdogCycles) {
        fail("watchdog: no command, launch or record for " + std::to_string(kWatchdogCycles) +
             " cycles");
        break;
      }
      tick();
    }

    if (records < expected) fail("timed out waiting for records");

    // Drain and check the teardown
    for (int i = 0; i < 50; i++) {
      drive_done();
      top->eval();
      tick();
    }
    for (int s = 0; s < gbm::kSlots; s++) {
      if (refs[s] != 0) fail("slot " + std::to_string(s) + " keeps " + std::to_string(refs[s]) +
                             " reference(s)");
    }
    if (!top->ctx_free || top->queue_busy != 0) fail("a context is still busy");
    for (int u = 0; u < U_COUNT; u++) {
      if (!unit[u].queue.empty()) fail(std::string(kUnitName[u]) + " still holds commands");
    }

    // Records and destinations
    for (size_t k = 0; k < sc.jobs.size(); k++) {
      if (!have[k]) continue;
      gbm::Record g = got[k];
      gbm::Record e = expect[k];
      if (e.status == gbm::ST_MEM_ERROR && g.status == gbm::ST_MEM_ERROR &&
          ((e.detail >> 2) & 3) != 0 && ((g.detail >> 2) & 3) != 0) {
        g.detail = e.detail;
      }
      // An aborted rotation job reports how many outputs it wrote before the abort
      if (sc.jobs[k].expect_aborted && g.rots_done <= sc.jobs[k].desc.rots) {
        g.rots_done = e.rots_done;
      }
      if (!(g == e)) {
        fail(sc.jobs[k].name + ": record " + g.str() + " expected " + e.str());
      }
      const gbm::Desc& d = sc.jobs[k].desc;
      // After a write error the destination may be partly written
      if (sc.jobs[k].compare_dest && !sc.jobs[k].expect_aborted && d.opcode == gbm::OP_KS &&
          e.status != gbm::ST_WRITE_ERROR && image_of(d.slot) != nullptr) {
        const gbm::Image& img = *image_of(d.slot);
        int out = d.rescale ? d.level : d.level + 1;
        uint64_t len = 2 * uint64_t(out) * gbm::limb_bytes(img.logn);
        uint64_t dest = d.dest & gbm::kAddrMask;
        if (mem.read(dest, len) != model_mem.read(dest, len)) {
          fail(sc.jobs[k].name + ": destination differs from the model");
        }
      }
      // Every output of a rotation job, written or untouched, matches the model. After a
      // write error only the outputs before the failing one are defined.
      if (sc.jobs[k].compare_dest && !sc.jobs[k].expect_aborted && d.opcode == gbm::OP_ROT &&
          e.status != gbm::ST_UNSUPPORTED && image_of(d.slot) != nullptr) {
        const gbm::Image& img = *image_of(d.slot);
        int out = d.rescale ? d.level : d.level + 1;
        uint64_t len = 2 * uint64_t(out) * gbm::limb_bytes(img.logn);
        int defined = e.status == gbm::ST_WRITE_ERROR ? e.rots_done : d.rots;
        for (int r = 0; r < defined && r < gbm::kRotMax; r++) {
          uint64_t dest = (d.dest & gbm::kAddrMask) + uint64_t(r) * (d.stride & gbm::kAddrMask);
          if (mem.read(dest, len) != model_mem.read(dest, len)) {
            fail(sc.jobs[k].name + ": output " + std::to_string(r) + " differs from the model");
          }
        }
      }
    }
    mem = model_mem;
    print_passes();
    if (sc.error_before_writes != 0) {
      std::printf("  first error response after %llu write-back completions\n",
                  static_cast<unsigned long long>(writes_at_error));
      if (!error_seen || writes_at_error >= sc.error_before_writes) {
        fail("the error response did not arrive ahead of the write-back it should leave whole");
      }
    }
    // Steady state over four records, away from the start and the drain at the end
    if (perf && record_cycles.size() > 6 && first_launch != 0) {
      size_t last = record_cycles.size() - 3;
      uint64_t span = record_cycles[last] - record_cycles[last - 4];
      uint64_t busy = record_busy[last] - record_busy[last - 4];
      std::printf("  perf: first record after %llu cycles, steady state %llu cycles per job, "
                  "NTT busy %.1f%%\n",
                  static_cast<unsigned long long>(record_cycles.front() - first_launch),
                  static_cast<unsigned long long>(span / 4), 100.0 * double(busy) / double(span));
    }
    std::printf("  %s: %s, %llu cycles, %llu idle NTT cycles, launch to first fetch %lld, "
                "to first transform %lld\n",
                sc.name.c_str(), failures == before ? "pass" : "FAIL",
                static_cast<unsigned long long>(cycle - start),
                static_cast<unsigned long long>(idle_cycles),
                first_fetch ? static_cast<long long>(first_fetch - first_launch) : -1LL,
                first_transform ? static_cast<long long>(first_transform - first_launch) : -1LL);
    if (perf) {
      std::printf("  command latency, issue to completion:\n");
      for (const auto& [name, l] : latency) {
        std::printf("    %-22s %6llu  mean %6llu  min %6llu  max %6llu\n", name.c_str(),
                    static_cast<unsigned long long>(l.count),
                    static_cast<unsigned long long>(l.sum / l.count),
                    static_cast<unsigned long long>(l.min), static_cast<unsigned long long>(l.max));
      }
    }
    std::printf("  commands:");
    for (int u = 0; u < U_COUNT; u++) {
      std::printf(" %s %llu", kUnitName[u], static_cast<unsigned long long>(issued[u]));
    }
    std::printf("\n");
    std::fflush(stdout);
  }
};

// Test data: images, keys and ciphertexts
struct World {
  gbm::Image a;
  gbm::Image b;
  gbm::Image c;
  uint64_t next_addr = kDataBase;
  gbm::Rng rng{7};

  // Build a spec at N = 2^logn from the first nq + np NTT primes below 2^36
  static gbm::ImageSpec spec_with_primes(int logn, int nq, int np) {
    gbm::ImageSpec spec;
    spec.logn = logn;
    std::vector<uint64_t> primes = gbm::find_ntt_primes(logn, nq + np, uint64_t(1) << 36);
    spec.q_primes.assign(primes.begin(), primes.begin() + nq);
    spec.p_primes.assign(primes.begin() + nq, primes.end());
    return spec;
  }

  // Store relinearization keys of the sets in `relin` and, on the KSR build, rotation keys of
  // the sets in `rotations` under one secret. Draw no secret for an image without stored keys,
  // because the generator must stay in step with the seeds' earlier runs.
  void store_keys(Harness& h, const gbm::Image& img, const std::vector<int>& relin,
                  const std::vector<int>& rotations) {
    if (relin.empty() && (KSR == 0 || rotations.empty())) return;
    gbm::IntPoly secret = rng.ternary(img.n(), gbm::kSecretWeight);
    gbm::IntPoly s2 = gbm::negacyclic_mul(secret, secret);
    for (int e : relin) gbm::store_keyset(h.mem, img, e, secret, s2, rng);
    if (KSR == 0) return;
    for (int e : rotations) {
      gbm::IntPoly rotated = gbm::automorphism_coeff(secret, img.keyset[e].galois);
      gbm::store_keyset(h.mem, img, e, secret, rotated, rng);
    }
  }

  void build(Harness& h) {
    gbm::ImageSpec spec = spec_with_primes(12, 8, 4);
    spec.seed_base = 99;
    spec.keysets.resize(16);
    auto key = [&](int e, int dnum, int lmax) {
      spec.keysets[e].dnum = uint8_t(dnum);
      spec.keysets[e].lmax = uint8_t(lmax);
      spec.keysets[e].galois = 5;
      spec.keysets[e].b_base = kKeyBase + uint64_t(e) * 0x1000000;
    };
    key(0, 1, 3);
    key(1, 2, 7);
    key(2, 3, 7);
    key(3, 2, 1);
    spec.keysets[3].b_base |= 0x5A0;
    key(5, 3, 5);
    // Rotation key sets 8 to 15 share dnum and l_max, with k = 5^r
    uint32_t galois = 1;
    for (int e = 8; e < 16; e++) {
      key(e, 2, 7);
      galois = uint32_t((uint64_t(galois) * 5) % 8192);
      spec.keysets[e].galois = galois;
    }
    a = gbm::build_image(spec);
    store_keys(h, a, {0, 1, 2, 3, 5}, {8, 9, 10, 11, 12, 13, 14, 15});
    h.mem.write(kImageAddr, a.encode());

    gbm::ImageSpec big = spec_with_primes(13, 24, 8);
    big.keysets.resize(2);
    big.keysets[0].dnum = 3;
    big.keysets[0].lmax = 23;
    big.keysets[0].galois = 5;
    big.keysets[0].b_base = kKeyBase + 0x10000000;
    big.keysets[1] = big.keysets[0];
    big.keysets[1].galois = 16383;
    big.keysets[1].b_base = kKeyBase + 0x14000000;
    b = gbm::build_image(big);
    store_keys(h, b, {0}, {1});
    h.mem.write(kImageAddrBig, b.encode());

    // Slot 3: 13 Q and 5 P primes with rotation key sets 8 and 9 at dnum 5 and l_max 11, so a
    // job at level 10 has digits of 3, 3, 3 and 2 limbs and K = 5 above alpha = 3
    gbm::ImageSpec wide = spec_with_primes(12, 13, 5);
    wide.seed_base = 17;
    wide.keysets.resize(16);
    for (int e = 8; e < 10; e++) {
      wide.keysets[e].dnum = 5;
      wide.keysets[e].lmax = 11;
      wide.keysets[e].galois = e == 8 ? 25 : 8191;
      wide.keysets[e].b_base = kKeyBase + 0x18000000 + uint64_t(e - 8) * 0x1000000;
    }
    c = gbm::build_image(wide);
    store_keys(h, c, {}, {8, 9});
    h.mem.write(kImageAddrWide, c.encode());
    h.image_a = a;
    h.image_b = b;
    h.image_c = c;
  }

  // Use case 2 parameters: N = 2^13, 24 Q limbs, K = 8, dnum = 3
  void build_perf(Harness& h) {
    gbm::ImageSpec spec = spec_with_primes(13, 24, 8);
    spec.seed_base = 5;
    // Key set 0 relinearizes, 1 to 8 rotate by 5^r
    spec.keysets.resize(9);
    uint32_t galois = 1;
    for (int e = 0; e < 9; e++) {
      spec.keysets[e].dnum = 3;
      spec.keysets[e].lmax = 23;
      spec.keysets[e].galois = galois;
      spec.keysets[e].b_base = kKeyBase + uint64_t(e) * 0x1000000;
      galois = uint32_t((uint64_t(galois) * 5) % 16384);
    }
    spec.keysets[0].galois = 5;
    a = gbm::build_image(spec);
    store_keys(h, a, {0}, {1, 2, 3, 4, 5, 6, 7, 8});
    h.mem.write(kImageAddr, a.encode());

    // The largest KS job: N = 2^16, 48 Q limbs, K = 12, dnum = 4
    gbm::ImageSpec big = spec_with_primes(16, 48, 12);
    big.seed_base = 6;
    big.keysets.resize(1);
    big.keysets[0].dnum = 4;
    big.keysets[0].lmax = 47;
    big.keysets[0].galois = 25;
    big.keysets[0].b_base = kKeyBase + 0x40000000;
    b = gbm::build_image(big);
    store_keys(h, b, {0}, {});
    h.mem.write(kImageAddrBig, b.encode());
    h.image_a = a;
    h.image_b = b;
  }

  uint64_t alloc(uint64_t bytes) {
    uint64_t at = next_addr;
    next_addr += (bytes + 0xFFFF) & ~uint64_t(0xFFF);
    return at;
  }

  // A KS descriptor with fresh random input, c0 and c1
  gbm::Desc ks(Harness& h, int keyset, int level, bool rescale, bool add_c1, int slot = 0) {
    const gbm::Image& a = slot == 1 ? b : slot == 3 ? c : this->a;
    gbm::Desc d;
    d.opcode = gbm::OP_KS;
    d.slot = uint8_t(slot);
    d.keyset = uint8_t(keyset);
    d.level = uint8_t(level);
    d.rescale = rescale;
    d.add_c1 = add_c1;
    uint64_t lb = gbm::limb_bytes(a.logn);
    uint64_t poly = lb * uint64_t(level + 1);
    d.input = alloc(poly);
    d.c0 = alloc(poly);
    d.c1 = alloc(poly);
    d.dest = alloc(2 * poly);
    for (uint64_t base : {d.input, d.c0, d.c1}) {
      for (int i = 0; i <= level; i++) {
        gbm::Limb limb(a.n());
        for (auto& v : limb) v = rng.below(a.q(i));
        h.mem.store_limb(base + uint64_t(i) * lb, limb);
      }
    }
    d.host_tag = uint32_t(rng.next());
    return d;
  }

  // A ROT descriptor with R outputs one page-rounded stride apart
  gbm::Desc rot(Harness& h, int keyset, int rots, int level, bool rescale, int slot = 0) {
    gbm::Desc d = ks(h, keyset, level, rescale, false, slot);
    const gbm::Image& img = slot == 1 ? b : slot == 3 ? c : a;
    d.opcode = gbm::OP_ROT;
    d.rots = uint8_t(rots);
    uint64_t out = 2 * gbm::limb_bytes(img.logn) * uint64_t(level + 1);
    d.stride = (out + 0xFFF) & ~uint64_t(0xFFF);
    d.dest = alloc(d.stride * uint64_t(std::max(rots, 1)));
    return d;
  }
};

JobSpec job(const std::string& name, int queue, uint32_t index, const gbm::Desc& d) {
  JobSpec j;
  j.name = name;
  j.queue = queue;
  j.desc = d;
  j.index = index;
  return j;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Harness h;
  h.trace = Verilated::commandArgsPlusMatch("trace")[0] != 0;
  const char* seed_arg = Verilated::commandArgsPlusMatch("seed=");
  if (seed_arg[0] != 0) h.rng.seed(std::strtoull(seed_arg + 6, nullptr, 10));
  std::printf("testbench seed %s, ONE_LIMB_RINGS %d, SPAD_ROWS %d\n",
              seed_arg[0] != 0 ? seed_arg + 6 : "12345", ONE_LIMB_RINGS, SPAD_ROWS);
  World w;
  std::vector<Scenario> cases;
  uint32_t index = 0;
  if (h.perf) {
    h.set_perf_units();
    w.build_perf(h);
    Scenario largest;
    largest.name = "largest_ks";
    largest.jobs.push_back(job("n65536_l47_k12", 0, index++, w.ks(h, 0, 47, true, true, 1)));
    cases.push_back(largest);
    Scenario alone;
    alone.name = "uc2_single";
    alone.jobs.push_back(job("uc2_alone", 0, index++, w.ks(h, 0, 23, true, true)));
    cases.push_back(alone);
    Scenario sc;
    sc.name = "uc2_back_to_back";
    for (int k = 0; k < 10; k++) {
      sc.jobs.push_back(job("uc2_" + std::to_string(k), k % 2, index++, w.ks(h, 0, 23, true, true)));
    }
    cases.push_back(sc);
    if (KSR != 0) {
      Scenario hoisted;
      hoisted.name = "uc6_rot8";
      hoisted.jobs.push_back(job("uc6_r8", 0, index++, w.rot(h, 1, 8, 23, true)));
      cases.push_back(hoisted);
      Scenario largest_rot;
      largest_rot.name = "largest_rot_r1";
      largest_rot.jobs.push_back(job("n65536_r1", 0, index++, w.rot(h, 0, 1, 47, true, 1)));
      largest_rot.max_cycles = 8000000;
      cases.push_back(largest_rot);
    }
  } else {
    w.build(h);
  }

  auto single = [&](const std::string& name, int keyset, int level, bool rescale, bool add_c1) {
    Scenario sc;
    sc.name = name;
    sc.jobs.push_back(job(name, 0, index++, w.ks(h, keyset, level, rescale, add_c1)));
    cases.push_back(sc);
  };

  if (!h.perf) {
    single("ks_dnum1", 0, 3, false, true);
    single("ks_dnum1_rescale", 0, 3, true, true);
    single("ks_dnum2", 1, 7, false, false);
    cases.back().jobs[0].desc.input |= 0x345;
    cases.back().jobs[0].desc.c0 |= 0xFFF;
    cases.back().jobs[0].desc.dest |= 0x001;
    single("ks_dnum3_short_rescale", 2, 7, true, true);
    single("rescale_level1", 3, 1, true, false);

    {
      Scenario sc;
      sc.name = "two_queues_overlap";
      sc.jobs.push_back(job("q0_job", 0, index++, w.ks(h, 2, 7, true, true)));
      sc.jobs.push_back(job("q1_job", 1, index++, w.ks(h, 1, 7, false, true)));
      cases.push_back(sc);
    }
    {
      Scenario sc;
      sc.name = "one_queue_order";
      sc.jobs.push_back(job("long_job", 2, index++, w.ks(h, 2, 7, false, true)));
      sc.jobs.push_back(job("short_job", 2, index++, w.ks(h, 3, 1, true, true)));
      cases.push_back(sc);
    }
    {
      Scenario sc;
      sc.name = "one_queue_fence";
      gbm::Desc first = w.ks(h, 1, 7, false, true);
      gbm::Desc second = w.ks(h, 1, 7, false, true);
      second.c0 = first.dest;
      second.fence = true;
      sc.jobs.push_back(job("producer", 2, index++, first));
      sc.jobs.push_back(job("fenced_consumer", 2, index++, second));
      cases.push_back(sc);
    }
    {
      Scenario sc;
      sc.name = "key_read_error";
      gbm::Desc d = w.ks(h, 2, 7, false, true);
      const gbm::KeySetEntry& ks = w.a.keyset[2];
      uint64_t lb = gbm::limb_bytes(12);
      sc.errors.add_read(gbm::PORT_KEY0, ks.b_base + (1 * uint64_t(w.a.basis()) + 5) * lb, lb,
                         gbm::RESP_SLVERR);
      sc.jobs.push_back(job("failing", 0, index++, d));
      sc.jobs.push_back(job("next", 0, index++, w.ks(h, 1, 7, true, true)));
      cases.push_back(sc);
    }
    {
      Scenario sc;
      sc.name = "c0_read_error";
      gbm::Desc d = w.ks(h, 1, 7, true, true);
      uint64_t lb = gbm::limb_bytes(12);
      sc.errors.add_read(gbm::PORT_CT, d.c0 + 3 * lb, lb, gbm::RESP_DECERR);
      sc.jobs.push_back(job("failing", 1, index++, d));
      sc.jobs.push_back(job("next", 1, index++, w.ks(h, 0, 3, false, true)));
      cases.push_back(sc);
    }
    {
      Scenario sc;
      sc.name = "write_error";
      gbm::Desc d = w.ks(h, 0, 3, false, true);
      uint64_t lb = gbm::limb_bytes(12);
      sc.errors.add_write(d.dest + 5 * lb, lb, gbm::RESP_SLVERR);
      sc.jobs.push_back(job("failing", 3, index++, d));
      sc.jobs.push_back(job("next", 3, index++, w.ks(h, 3, 1, true, true)));
      cases.push_back(sc);
    }
    {
      Scenario sc;
      sc.name = "abort_mid_job";
      sc.jobs.push_back(job("other_queue", 0, index++, w.ks(h, 1, 7, false, true)));
      JobSpec victim = job("aborted", 3, index++, w.ks(h, 2, 7, true, true));
      victim.expect_aborted = true;
      sc.jobs.push_back(victim);
      JobSpec after = job("after_abort", 3, index++, w.ks(h, 0, 3, true, true));
      after.desc.fence = true;
      sc.jobs.push_back(after);
      sc.abort_queue = 3;
      sc.abort_after = 1200;
      cases.push_back(sc);
    }
    {
      // Abort a job in its write-back, then give its context a job of the same shape, which
      // must not see a write left over from the aborted one
      Scenario sc;
      sc.name = "abort_in_write_back";
      JobSpec victim = job("aborted", 2, index++, w.ks(h, 0, 3, true, true));
      victim.expect_aborted = true;
      sc.jobs.push_back(victim);
      JobSpec next = job("same_shape", 1, index++, w.ks(h, 0, 3, true, true));
      next.launch_after = 6000;
      sc.jobs.push_back(next);
      sc.abort_queue = 2;
      sc.abort_at_write = true;
      cases.push_back(sc);
    }
    {
      Scenario sc;
      sc.name = "abort_at_launch";
      JobSpec early = job("aborted_early", 2, index++, w.ks(h, 1, 7, false, true));
      early.expect_aborted = true;
      early.desc.irq = true;
      sc.jobs.push_back(early);
      sc.abort_queue = 2;
      sc.abort_after = 3;
      cases.push_back(sc);
    }
    {
      Scenario sc;
      sc.name = "abort_two_jobs";
      JobSpec first = job("first_aborted", 3, index++, w.ks(h, 2, 7, true, true));
      JobSpec second = job("second_aborted", 3, index++, w.ks(h, 1, 7, false, false));
      first.expect_aborted = true;
      second.expect_aborted = true;
      sc.jobs.push_back(first);
      sc.jobs.push_back(second);
      JobSpec after = job("after_both", 3, index++, w.ks(h, 3, 1, true, true));
      after.desc.fence = true;
      sc.jobs.push_back(after);
      sc.abort_queue = 3;
      sc.abort_after = 700;
      cases.push_back(sc);
    }
    // Abort one queue around the cycle in which another queue's job is taken
    for (int offset : {-1, 0, 1, 2, 5}) {
      Scenario sc;
      sc.name = "abort_beside_launch_" + std::string(offset < 0 ? "m" : "p") +
                std::to_string(offset < 0 ? -offset : offset);
      JobSpec victim = job("aborted", 0, index++, w.ks(h, 2, 7, true, true));
      victim.expect_aborted = true;
      sc.jobs.push_back(victim);
      JobSpec other = job("launched", 1, index++, w.ks(h, 1, 7, false, true));
      other.launch_after = 600;
      sc.jobs.push_back(other);
      sc.abort_queue = 0;
      sc.abort_after = uint64_t(600 + offset);
      cases.push_back(sc);
    }
    {
      Scenario sc;
      sc.name = "wait_for_space";
      sc.jobs.push_back(job("first_large", 0, index++, w.ks(h, 0, 21, true, true, 1)));
      sc.jobs.push_back(job("second_large", 1, index++, w.ks(h, 0, 22, false, true, 1)));
      cases.push_back(sc);
    }
    {
      Scenario sc;
      sc.name = "abort_while_waiting";
      sc.jobs.push_back(job("running", 0, index++, w.ks(h, 0, 21, true, false, 1)));
      JobSpec waiting = job("waiting", 1, index++, w.ks(h, 0, 21, true, true, 1));
      waiting.expect_aborted = true;
      sc.jobs.push_back(waiting);
      sc.abort_queue = 1;
      sc.abort_after = 400;
      cases.push_back(sc);
    }
    {
      Scenario sc;
      sc.name = "reset_mid_job";
      JobSpec lost = job("lost", 1, index++, w.ks(h, 2, 7, true, true));
      lost.lost_by_reset = true;
      sc.jobs.push_back(lost);
      sc.jobs.push_back(job("after_reset", 1, index++, w.ks(h, 1, 7, true, true)));
      sc.reset_after = 900;
      cases.push_back(sc);
    }
    {
      Scenario sc;
      sc.name = "launch_rejections";
      gbm::Desc base = w.ks(h, 0, 3, false, true);
      gbm::Desc rot = base;
      rot.opcode = gbm::OP_ROT;
      rot.rots = 1;
      gbm::Desc bad_slot = base;
      bad_slot.slot = 2;
      gbm::Desc bad_keyset = base;
      bad_keyset.keyset = 4;
      gbm::Desc above_lmax = base;
      above_lmax.level = 5;
      gbm::Desc above_l = base;
      above_l.keyset = 1;
      above_l.level = 8;
      gbm::Desc zero_rescale = base;
      zero_rescale.keyset = 3;
      zero_rescale.level = 0;
      zero_rescale.rescale = true;
      gbm::Desc partition = base;
      partition.keyset = 2;
      partition.level = 3;
      gbm::Desc too_large = base;
      too_large.slot = 1;
      too_large.keyset = 0;
      too_large.level = 23;
      sc.jobs.push_back(job("unsupported", 0, index++, rot));
      sc.jobs.push_back(job("bad_slot", 0, index++, bad_slot));
      sc.jobs.push_back(job("bad_keyset", 1, index++, bad_keyset));
      sc.jobs.push_back(job("level_above_lmax", 1, index++, above_lmax));
      sc.jobs.push_back(job("level_above_l", 2, index++, above_l));
      sc.jobs.push_back(job("level0_rescale", 2, index++, zero_rescale));
      sc.jobs.push_back(job("bad_partition", 3, index++, partition));
      sc.jobs.push_back(job("too_large", 3, index++, too_large));
      sc.jobs.push_back(job("accepted_after", 0, index++, w.ks(h, 0, 3, false, true)));
      cases.push_back(sc);
    }
  }

  if (!h.perf && KSR != 0) {
    auto rot_single = [&](const std::string& name, int keyset, int rots, int level, bool rescale,
                          int slot) {
      Scenario sc;
      sc.name = name;
      sc.jobs.push_back(job(name, 1, index++, w.rot(h, keyset, rots, level, rescale, slot)));
      cases.push_back(sc);
    };
    rot_single("rot_r1_rescale", 8, 1, 7, true, 0);
    rot_single("rot_r2", 9, 2, 7, false, 0);
    rot_single("rot_r8_short_rescale", 8, 8, 6, true, 0);
    rot_single("rot_big_one_limb_rings", 0, 2, 21, true, 1);
    cases.back().max_cycles = 12000000;
    // A key a expansion at N = 2^12 takes about 3,000 cycles in gb_kexp, so a plan that
    // keeps the digits beside a one-limb key a ring runs its 128 expansions one at a time.
    // One-limb rings always do, so only the deep-ring build times the case.
    rot_single("rot_r2_kept_short_wide_k", 8, 2, 10, false, 3);
    if (ONE_LIMB_RINGS == 0) {
      cases.back().kexp_delay = 3000;
      cases.back().max_cycles = 150000;
    }
    {
      Scenario sc;
      sc.name = "rot_key_error_fifth";
      gbm::Desc d = w.rot(h, 8, 8, 7, true);
      uint64_t lb = gbm::limb_bytes(12);
      sc.errors.add_read(gbm::PORT_KEY0, w.a.keyset[12].b_base + (1 * uint64_t(w.a.basis()) + 2) * lb,
                         lb, gbm::RESP_SLVERR);
      sc.jobs.push_back(job("failing", 2, index++, d));
      sc.jobs.push_back(job("next", 2, index++, w.rot(h, 10, 2, 7, false)));
      cases.push_back(sc);
    }
    {
      // Errors on the first two key b limbs of the fourth rotation, fetched while the
      // second rotation is still in its ModDown and write-back; rotations 0 to 2 complete
      Scenario sc;
      sc.name = "rot_key_error_ahead";
      gbm::Desc d = w.rot(h, 8, 8, 7, true);
      uint64_t lb = gbm::limb_bytes(12);
      uint64_t b_base = w.a.keyset[11].b_base;
      sc.errors.add_read(gbm::PORT_KEY1, b_base, lb, gbm::RESP_SLVERR);
      sc.errors.add_read(gbm::PORT_KEY0, b_base + lb, lb, gbm::RESP_DECERR);
      if (ONE_LIMB_RINGS == 0) sc.error_before_writes = 2 * 2 * uint64_t(d.level);
      sc.jobs.push_back(job("failing", 1, index++, d));
      sc.jobs.push_back(job("next", 1, index++, w.rot(h, 10, 2, 7, false)));
      cases.push_back(sc);
    }
    {
      Scenario sc;
      sc.name = "rot_c0_error";
      gbm::Desc d = w.rot(h, 9, 3, 7, false);
      uint64_t lb = gbm::limb_bytes(12);
      sc.errors.add_read(gbm::PORT_CT, d.c0 + 6 * lb, lb, gbm::RESP_DECERR);
      sc.jobs.push_back(job("failing", 0, index++, d));
      sc.jobs.push_back(job("next", 0, index++, w.ks(h, 1, 7, true, true)));
      cases.push_back(sc);
    }
    {
      Scenario sc;
      sc.name = "rot_write_error";
      gbm::Desc d = w.rot(h, 8, 3, 7, true);
      uint64_t lb = gbm::limb_bytes(12);
      sc.errors.add_write(d.dest + d.stride + 3 * lb, lb, gbm::RESP_SLVERR);
      sc.jobs.push_back(job("failing", 3, index++, d));
      sc.jobs.push_back(job("next", 3, index++, w.rot(h, 11, 1, 7, false)));
      cases.push_back(sc);
    }
    {
      Scenario sc;
      sc.name = "rot_two_contexts";
      sc.jobs.push_back(job("rot_q0", 0, index++, w.rot(h, 8, 2, 7, true)));
      sc.jobs.push_back(job("rot_q1", 1, index++, w.rot(h, 12, 3, 6, false)));
      sc.jobs.push_back(job("ks_q0", 0, index++, w.ks(h, 2, 7, true, true)));
      cases.push_back(sc);
    }
    {
      Scenario sc;
      sc.name = "rot_abort_mid_rotation";
      sc.jobs.push_back(job("other_queue", 0, index++, w.ks(h, 1, 7, false, true)));
      JobSpec victim = job("aborted", 3, index++, w.rot(h, 8, 8, 7, true));
      victim.expect_aborted = true;
      sc.jobs.push_back(victim);
      JobSpec after = job("after_abort", 3, index++, w.rot(h, 9, 2, 7, false));
      after.desc.fence = true;
      sc.jobs.push_back(after);
      sc.abort_queue = 3;
      sc.abort_after = 9000;
      cases.push_back(sc);
    }
    {
      Scenario sc;
      sc.name = "rot_launch_rejections";
      gbm::Desc base = w.rot(h, 8, 2, 7, false);
      gbm::Desc zero = base;
      zero.rots = 0;
      gbm::Desc nine = base;
      nine.rots = 9;
      gbm::Desc past_end = base;
      past_end.keyset = 10;
      past_end.rots = 7;
      gbm::Desc mixed = base;
      mixed.keyset = 5;
      mixed.level = 5;
      gbm::Desc partition = base;
      partition.level = 5;
      gbm::Desc level = base;
      level.level = 8;
      gbm::Desc over_c0 = base;
      over_c0.dest = base.c0 - base.stride;
      gbm::Desc over_input = base;
      over_input.dest = base.input + 0x1000;
      // Outputs that overlap only the input, near either end of it, with c0 far away
      uint64_t input_bytes = gbm::limb_bytes(w.a.logn) * uint64_t(base.level + 1);
      gbm::Desc over_input_end = base;
      over_input_end.c0 = base.input + 0x10000000;
      over_input_end.dest = base.input + input_bytes - 0x1000;
      gbm::Desc over_input_start = base;
      over_input_start.c0 = base.input + 0x10000000;
      over_input_start.dest = base.input + 0x1000;
      gbm::Desc one_over = base;
      one_over.rots = 1;
      one_over.dest = base.dest;
      gbm::Desc too_large = w.rot(h, 0, 1, 22, true, 1);
      gbm::Desc no_key = base;
      no_key.keyset = 6;
      sc.jobs.push_back(job("rots_zero", 0, index++, zero));
      sc.jobs.push_back(job("rots_nine", 0, index++, nine));
      sc.jobs.push_back(job("rots_past_keysets", 1, index++, past_end));
      sc.jobs.push_back(job("keysets_differ", 1, index++, mixed));
      sc.jobs.push_back(job("partition", 2, index++, partition));
      sc.jobs.push_back(job("level", 2, index++, level));
      sc.jobs.push_back(job("overlap_c0", 3, index++, over_c0));
      sc.jobs.push_back(job("overlap_input", 3, index++, over_input));
      sc.jobs.push_back(job("overlap_input_end", 3, index++, over_input_end));
      sc.jobs.push_back(job("overlap_input_start", 3, index++, over_input_start));
      sc.jobs.push_back(job("too_large", 0, index++, too_large));
      sc.jobs.push_back(job("bad_keyset", 1, index++, no_key));
      sc.jobs.push_back(job("accepted_after", 0, index++, one_over));
      cases.push_back(sc);
    }
  }

  // Run only the named case when +case= is given
  const char* case_arg = Verilated::commandArgsPlusMatch("case=");
  std::string only = case_arg[0] != 0 ? std::string(case_arg + 6) : std::string();
  int passed = 0;
  int failed = 0;
  for (Scenario& sc : cases) {
    if (!only.empty() && sc.name != only) continue;
    int before = h.failures;
    int kexp_min = h.unit[U_KEXP].min_delay;
    int kexp_max = h.unit[U_KEXP].max_delay;
    if (sc.kexp_delay != 0) {
      h.unit[U_KEXP].min_delay = sc.kexp_delay;
      h.unit[U_KEXP].max_delay = sc.kexp_delay;
    }
    h.run(sc);
    h.unit[U_KEXP].min_delay = kexp_min;
    h.unit[U_KEXP].max_delay = kexp_max;
    if (h.failures == before) {
      passed++;
    } else {
      failed++;
    }
  }
  h.top->final();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
