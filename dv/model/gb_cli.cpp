// Goby-FHE model command line
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iostream>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "gb_model.h"

namespace {

uint64_t number(const std::string& text) { return std::strtoull(text.c_str(), nullptr, 0); }

void usage() {
  std::cerr << "usage: gbm_cli run SCRIPT\n"
               "script lines:\n"
               "  engine KSR SPAD_ROWS\n"
               "  mem-load FILE\n"
               "  mem-save FILE ADDR LEN [ADDR LEN ...]\n"
               "  err-read PORT ADDR LEN RESP | err-write ADDR LEN RESP | err-clear\n"
               "  job QUEUE INDEX DESC_ADDR\n"
               "  slot SLOT\n"
               "  modup SLOT LEVEL DNUM DIGIT INPUT_ADDR NTT_ADDR COEFF_ADDR\n"
               "  ntt SLOT M ADDR | intt SLOT M ADDR\n"
               "  kexp SLOT KEYSET DIGIT M ADDR\n"
               "  auto SLOT K ADDR LIMBS\n"
               "  crc ADDR LEN\n";
}

int run_script(const std::string& path) {
  std::ifstream in(path);
  if (!in) {
    std::cerr << "cannot open " << path << "\n";
    return 2;
  }
  auto engine = std::make_unique<gbm::Engine>(false, gbm::kSpadRowsFull);
  gbm::Memory mem;
  gbm::ErrorMap errors;
  std::string line;
  int line_no = 0;
  while (std::getline(in, line)) {
    line_no++;
    std::istringstream words(line);
    std::vector<std::string> w;
    std::string word;
    while (words >> word) w.push_back(word);
    if (w.empty() || w[0][0] == '#') continue;
    const std::string& cmd = w[0];
    auto need = [&](size_t count) {
      if (w.size() < count) {
        std::cerr << path << ":" << line_no << ": too few arguments\n";
        std::exit(2);
      }
    };

    if (cmd == "engine") {
      need(3);
      engine = std::make_unique<gbm::Engine>(number(w[1]) != 0, int(number(w[2])));
    } else if (cmd == "mem-load") {
      need(2);
      if (!mem.load_segments(w[1])) {
        std::cerr << "cannot read " << w[1] << "\n";
        return 2;
      }
    } else if (cmd == "mem-save") {
      need(4);
      std::vector<std::pair<uint64_t, uint64_t>> ranges;
      for (size_t i = 2; i + 1 < w.size(); i += 2) ranges.push_back({number(w[i]), number(w[i + 1])});
      if (!mem.save_segments(w[1], ranges)) {
        std::cerr << "cannot write " << w[1] << "\n";
        return 2;
      }
    } else if (cmd == "err-read") {
      need(5);
      errors.add_read(int(number(w[1])), number(w[2]), number(w[3]), uint8_t(number(w[4])));
    } else if (cmd == "err-write") {
      need(4);
      errors.add_write(number(w[1]), number(w[2]), uint8_t(number(w[3])));
    } else if (cmd == "err-clear") {
      errors.clear();
    } else if (cmd == "job") {
      need(4);
      std::vector<uint8_t> desc = mem.read(number(w[3]), 64);
      gbm::Record rec =
          engine->run_job(mem, desc.data(), int(number(w[1])), uint32_t(number(w[2])), errors);
      std::cout << "record " << rec.str() << "\n";
    } else if (cmd == "slot") {
      need(2);
      int s = int(number(w[1]));
      std::cout << "slot " << s << " valid=" << engine->slot_valid(s)
                << " active=" << engine->active_image(s) << " gen=" << engine->generation(s)
                << "\n";
    } else if (cmd == "modup") {
      need(8);
      const gbm::Image& img = engine->image(int(number(w[1])));
      int l = int(number(w[2]));
      gbm::Poly x = mem.load_poly(number(w[5]), img.logn, l + 1);
      gbm::Poly coeff;
      gbm::Poly ext =
          gbm::modup_digit(img, l, int(number(w[3])), int(number(w[4])), x, &coeff);
      mem.store_poly(number(w[6]), ext);
      mem.store_poly(number(w[7]), coeff);
      std::cout << "modup limbs=" << ext.size() << "\n";
    } else if (cmd == "ntt" || cmd == "intt") {
      need(4);
      const gbm::Image& img = engine->image(int(number(w[1])));
      int m = int(number(w[2]));
      gbm::Limb a = mem.load_limb(number(w[3]), img.logn);
      if (cmd == "ntt") {
        gbm::ntt(a, img.q(m), img.prime[m].psi, img.logn);
      } else {
        gbm::intt(a, img.q(m), img.prime[m].psi_inv, img.logn);
      }
      mem.store_limb(number(w[3]), a);
      std::cout << cmd << " done\n";
    } else if (cmd == "kexp") {
      need(6);
      const gbm::Image& img = engine->image(int(number(w[1])));
      int m = int(number(w[4]));
      uint64_t used = 0;
      gbm::Limb a = gbm::expand_key_a(img.prime[m].seed, int(number(w[2])), int(number(w[3])),
                                      img.q(m), img.logn, &used);
      mem.store_limb(number(w[5]), a);
      std::cout << "kexp bytes=" << used << "\n";
    } else if (cmd == "auto") {
      need(5);
      const gbm::Image& img = engine->image(int(number(w[1])));
      uint64_t addr = number(w[3]);
      for (uint64_t i = 0; i < number(w[4]); i++) {
        uint64_t at = addr + i * gbm::limb_bytes(img.logn);
        mem.store_limb(at, gbm::automorphism_ntt(mem.load_limb(at, img.logn), img.logn,
                                                 uint32_t(number(w[2]))));
      }
      std::cout << "auto done\n";
    } else if (cmd == "crc") {
      need(3);
      std::vector<uint8_t> bytes = mem.read(number(w[1]), number(w[2]));
      std::cout << "crc " << gbm::crc32(bytes.data(), bytes.size()) << "\n";
    } else {
      std::cerr << path << ":" << line_no << ": unknown command " << cmd << "\n";
      return 2;
    }
    std::cout.flush();
  }
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 3 || std::string(argv[1]) != "run") {
    usage();
    return 2;
  }
  return run_script(argv[2]);
}
