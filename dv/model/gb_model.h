// Goby-FHE reference model
#ifndef GB_MODEL_H
#define GB_MODEL_H

#include <array>
#include <cstddef>
#include <cstdint>
#include <string>
#include <unordered_map>
#include <vector>

#include "gb_modarith.h"

namespace gbm {

// Shared definitions
constexpr int kCoefBits = 36;
constexpr uint64_t kCoefMask = (uint64_t(1) << kCoefBits) - 1;
constexpr int kLogNMin = 12;
constexpr int kLogNMax = 16;
constexpr int kQMax = 48;
constexpr int kPMax = 12;
constexpr int kBasisMax = 60;
constexpr int kAlphaMax = 12;
constexpr int kDnumMax = 6;
constexpr int kRotMax = 8;
constexpr int kKeySets = 16;
constexpr int kSlots = 8;
constexpr int kQueues = 4;
constexpr int kSpadGroups = 12;
constexpr int kSpadRowsFull = 4864;
constexpr int kSpadRowsPnr = 304;
constexpr int kLineCoefs = 256;
constexpr int kBurstBytes = 1024;
constexpr uint64_t kAddrMask = ~uint64_t(0xFFF);

constexpr int kBeatBytes = 64;
constexpr int kImgBeats = 520;
constexpr int kImgBytes = 33280;
constexpr uint32_t kImgMagic = 0x53504247;
constexpr uint8_t kImgVersion = 0x01;
constexpr int kImgPrimeBeat0 = 1;
constexpr int kImgTableBeat0 = 61;
constexpr int kImgKeydirBeat0 = 511;
constexpr int kImgTrailerBeat = 519;
constexpr int kImgCrcOffset = kImgTrailerBeat * kBeatBytes + 60;

enum Opcode : uint8_t { OP_KS = 0x01, OP_ROT = 0x02, OP_PARAM_LOAD = 0x03 };

enum Status : uint8_t {
  ST_OK = 0x00,
  ST_ABORTED = 0x01,
  ST_MEM_ERROR = 0x02,
  ST_WRITE_ERROR = 0x03,
  ST_BAD_OPCODE = 0x04,
  ST_BAD_SLOT = 0x05,
  ST_BAD_KEYSET = 0x06,
  ST_BAD_LEVEL = 0x07,
  ST_BAD_ROTS = 0x08,
  ST_UNSUPPORTED = 0x09,
  ST_TOO_LARGE = 0x0A,
  ST_DESC_ERROR = 0x0B,
  ST_PARAM_CRC = 0x0C,
  ST_PARAM_ILLEGAL = 0x0D,
  ST_PARAM_READ = 0x0E,
  ST_BAD_PARTITION = 0x0F,
  ST_OVERLAP = 0x10
};

enum Illegal : uint8_t {
  ILL_NONE = 0x00,
  ILL_MAGIC = 0x01,
  ILL_LOGN = 0x02,
  ILL_COUNTS = 0x03,
  ILL_Q_RANGE = 0x04,
  ILL_Q_MOD = 0x05,
  ILL_BARRETT = 0x06,
  ILL_PSI = 0x07,
  ILL_PSI_INV = 0x08,
  ILL_TABLE = 0x09,
  ILL_KEYDIR = 0x0A
};

enum Port : uint8_t { PORT_CT = 0, PORT_KEY0 = 1, PORT_KEY1 = 2 };
enum Resp : uint8_t { RESP_OKAY = 0, RESP_EXOKAY = 1, RESP_SLVERR = 2, RESP_DECERR = 3 };

// One limb holds N residues in [0, q); a polynomial holds limbs in basis order.
using Limb = std::vector<uint64_t>;
using Poly = std::vector<Limb>;
using IntPoly = std::vector<int64_t>;
using Seed = std::array<uint8_t, 32>;

// Bytes of one packed limb, 4.5*N
uint64_t limb_bytes(int logn);

// Packed limb format: coefficient c at bit 36*c, little-endian
void pack_limb(const Limb& limb, uint8_t* out);
Limb unpack_limb(const uint8_t* in, int logn);

// Sparse byte-addressed memory, unwritten bytes read as zero
class Memory {
 public:
  void write(uint64_t addr, const uint8_t* data, size_t len);
  void read(uint64_t addr, uint8_t* data, size_t len) const;
  std::vector<uint8_t> read(uint64_t addr, size_t len) const;
  void write(uint64_t addr, const std::vector<uint8_t>& data);

  void store_limb(uint64_t addr, const Limb& limb);
  Limb load_limb(uint64_t addr, int logn) const;
  void store_poly(uint64_t addr, const Poly& poly);
  Poly load_poly(uint64_t addr, int logn, int limbs) const;

  // Segment files: records of u64 address, u64 length, then the bytes
  bool load_segments(const std::string& path);
  bool save_segments(const std::string& path,
                     const std::vector<std::pair<uint64_t, uint64_t>>& ranges) const;
  void clear();

 private:
  static constexpr int kPageBits = 12;
  static constexpr uint64_t kPageSize = uint64_t(1) << kPageBits;
  std::unordered_map<uint64_t, std::vector<uint8_t>> pages_;
};

// Job descriptor fields
struct Desc {
  uint8_t opcode = 0;
  uint8_t slot = 0;
  uint8_t keyset = 0;
  uint8_t rots = 0;
  uint8_t level = 0;
  bool rescale = false;
  bool add_c1 = false;
  bool fence = false;
  bool irq = false;
  uint64_t input = 0;  // image address for PARAM_LOAD
  uint64_t c0 = 0;
  uint64_t c1 = 0;
  uint64_t dest = 0;
  uint64_t stride = 0;
  uint32_t host_tag = 0;

  static Desc decode(const uint8_t bytes[64]);
  void encode(uint8_t bytes[64]) const;
};

// Status record without the time stamps and PHASE
struct Record {
  uint8_t status = ST_OK;
  uint8_t queue = 0;
  uint8_t slot = 0;
  uint8_t opcode = 0;
  uint8_t rots_done = 0;
  uint32_t host_tag = 0;
  uint32_t generation = 0;
  uint32_t detail = 0;
  uint32_t desc_index = 0;

  void encode(uint8_t bytes[64]) const;
  static Record decode(const uint8_t bytes[64]);
  std::string str() const;
  bool operator==(const Record& other) const;
};

// Error responses of the memory, by port and byte range
class ErrorOracle {
 public:
  virtual ~ErrorOracle() = default;
  // Worst response (DECERR over SLVERR over OKAY) of a read of [addr, addr+len).
  // Key reads are asked with PORT_KEY0; an oracle must treat both key ports alike.
  virtual uint8_t read_resp(int port, uint64_t addr, uint64_t len) const;
  virtual uint8_t write_resp(uint64_t addr, uint64_t len) const;
};

class ErrorMap : public ErrorOracle {
 public:
  // port PORT_KEY0 or PORT_KEY1 matches key reads on either key port
  void add_read(int port, uint64_t addr, uint64_t len, uint8_t resp);
  void add_write(uint64_t addr, uint64_t len, uint8_t resp);
  uint8_t read_resp(int port, uint64_t addr, uint64_t len) const override;
  uint8_t write_resp(uint64_t addr, uint64_t len) const override;
  void clear();

 private:
  struct Entry {
    bool write;
    int port;
    uint64_t addr;
    uint64_t len;
    uint8_t resp;
  };
  std::vector<Entry> entries_;
};

// Decoded parameter image
struct PrimeRec {
  uint64_t q = 0;
  uint64_t mu = 0;
  uint64_t psi = 0;
  uint64_t psi_inv = 0;
  Seed seed{};
};

struct KeySetEntry {
  uint8_t dnum = 0;
  uint8_t lmax = 0;
  uint32_t galois = 0;
  uint64_t b_base = 0;
};

struct Image {
  uint32_t magic = kImgMagic;
  uint8_t version = kImgVersion;
  uint8_t logn = 0;
  uint8_t nq = 0;  // L+1
  uint8_t np = 0;  // K
  std::array<PrimeRec, kBasisMax> prime{};
  std::vector<uint64_t> table = std::vector<uint64_t>(kBasisMax * kBasisMax, 0);
  std::array<KeySetEntry, kKeySets> keyset{};

  int n() const { return 1 << logn; }
  int level_max() const { return nq - 1; }                // L
  int basis() const { return nq + np; }                   // L+1+K
  int p_index(int k) const { return nq + k; }             // basis index of p_k
  uint64_t q(int m) const { return prime[m].q; }
  uint64_t inv(int k, int t) const { return table[k * kBasisMax + t]; }  // [q_k^-1]_{q_t}
  uint64_t& inv(int k, int t) { return table[k * kBasisMax + t]; }

  static Image decode(const uint8_t* bytes);
  // Encodes and writes the CRC into the trailer
  std::vector<uint8_t> encode() const;
};

// Result of the image checks: ST_OK, ST_PARAM_CRC or ST_PARAM_ILLEGAL with a code
struct ImageCheck {
  uint8_t status = ST_OK;
  uint32_t detail = 0;
};
ImageCheck check_image(const uint8_t* bytes);

// Barrett reduction
uint64_t barrett_reduce(unsigned __int128 x, uint64_t q, uint64_t mu);  // x < 2^72
int barrett_corrections(unsigned __int128 x, uint64_t q, uint64_t mu);  // subtractions used

// Transforms of one limb, N = 2^logn
void ntt(Limb& a, uint64_t q, uint64_t psi, int logn);
void intt(Limb& a, uint64_t q, uint64_t psi_inv, int logn);
// Reference evaluation a(psi^(2*bitrev(j)+1)) for one output index
uint64_t ntt_point(const Limb& a, uint64_t q, uint64_t psi, int logn, uint32_t j);

// Point-wise products and sums of limbs
Limb limb_mul(const Limb& a, const Limb& b, uint64_t q);
Limb limb_add(const Limb& a, const Limb& b, uint64_t q);
Limb limb_sub(const Limb& a, const Limb& b, uint64_t q);
Limb limb_scale(const Limb& a, uint64_t s, uint64_t q);

// CRC-32 as zlib
uint32_t crc32(const uint8_t* data, size_t len, uint32_t crc = 0);

// SHAKE128 (FIPS 202)
std::vector<uint8_t> shake128(const uint8_t* in, size_t len, size_t out_len);

// Key a-half limb from seed_m || s || j by rejection; stream_bytes gets the bytes consumed
Limb expand_key_a(const Seed& seed, int keyset, int digit, uint64_t q, int logn,
                  uint64_t* stream_bytes = nullptr);
// Expansion time of one key switch with 24 lanes, in cycles
double expansion_cycles(int dnum, int l, int k, int logn, uint64_t q);

// Automorphism X -> X^k (k odd) in the NTT domain: out[j] = in[map[j]]
std::vector<uint32_t> automorphism_map(int logn, uint32_t k);
Limb automorphism_ntt(const Limb& a, int logn, uint32_t k);
// The same map on signed integer coefficients
IntPoly automorphism_coeff(const IntPoly& a, uint32_t k);

// Digit partition of l+1 limbs: alpha limbs per digit, beta digits, the last possibly shorter
struct Digits {
  int alpha = 0;
  int beta = 0;
  int l = 0;
  int first(int j) const { return j * alpha; }
  int count(int j) const;
};
Digits digit_partition(int l, int dnum);

// Extended basis of a job: Q limbs 0..l, then the K special limbs
std::vector<int> ext_basis(const Image& img, int l);

// Basis conversion from a source list of basis indices
uint64_t bconv_y_const(const Image& img, const std::vector<int>& src, int i);        // [(S/s_i)^-1]_{s_i}
uint64_t bconv_t_const(const Image& img, const std::vector<int>& src, int i, int t);  // [S/s_i]_{q_t}
Limb bconv_ystep(const Image& img, const std::vector<int>& src, int i, const Limb& x);
Limb bconv_target(const Image& img, const std::vector<int>& src, const std::vector<Limb>& y,
                  int t);
uint64_t prod_mod(const Image& img, const std::vector<int>& factors, int t);      // [prod q_k]_{q_t}
uint64_t prod_inv_mod(const Image& img, const std::vector<int>& factors, int t);  // [prod q_k^-1]_{q_t}

// ModUp of digit j of an NTT-form input over limbs 0..l. Returns the extended digit in NTT
// form over ext_basis(img, l); coeff, when given, gets it in coefficient form.
Poly modup_digit(const Image& img, int l, int dnum, int j, const Poly& x_ntt,
                 Poly* coeff = nullptr);

// Key inner product of one digit into acc0 and acc1 (empty accumulators start at zero)
void key_inner_product(const Image& img, int l, const Poly& ext, const Poly& key_b,
                       const Poly& key_a, Poly& acc0, Poly& acc1);

// q_l pre-step of the fused path: acc_ql + [P]_{q_l} * c_ql
Limb ql_prestep(const Image& img, int l, const Limb& acc_ql, const Limb& c_ql);

// ModDown of one accumulator over ext_basis. c is the NTT-form (c0 or c1) over l+1 limbs,
// or nullptr when no c term is added. Plain: l+1 output limbs; fused: l.
Poly moddown(const Image& img, int l, const Poly& acc, const Poly* c, bool fused);

// Footprint in limbs and the launch limit; a rotation job's does not depend on rots
int64_t footprint_limbs(bool rot, int l, int alpha, int k, int rots);
bool too_large(bool rot, int l, int alpha, int k, int rots, int logn, int spad_rows);

// Builders
std::vector<uint64_t> find_ntt_primes(int logn, int count, uint64_t below,
                                      const std::vector<uint64_t>& exclude = {});
uint64_t find_psi(uint64_t q, int logn);

struct ImageSpec {
  int logn = 12;
  std::vector<uint64_t> q_primes;
  std::vector<uint64_t> p_primes;
  std::vector<uint64_t> psi;   // per basis index; empty: the smallest generator power found
  std::vector<Seed> seeds;     // per basis index; empty: derived from seed_base
  uint64_t seed_base = 1;
  std::vector<KeySetEntry> keysets;  // entry e at index e
};
Image build_image(const ImageSpec& spec);

// Deterministic sampler for secrets and errors
class Rng {
 public:
  explicit Rng(uint64_t seed);
  uint64_t next();
  uint64_t below(uint64_t n);
  IntPoly ternary(int n, int hamming_weight);
  IntPoly binomial(int n, int eta);

 private:
  uint64_t state_;
};

constexpr int kErrorEta = 21;     // centered binomial parameter of key errors
constexpr int kSecretWeight = 64;  // default Hamming weight of the ternary secret

// Negacyclic product of integer polynomials
IntPoly negacyclic_mul(const IntPoly& a, const IntPoly& b);
// Residues of an integer polynomial mod q_m in NTT form
Limb to_ntt_limb(const Image& img, int m, const IntPoly& a);

// Key b limbs of digit j of key set s over every basis index 0..L+K:
// b = -a*s + e + [P]_{q_m}*[m in digit j]*s2, digits taken over l_max
Poly build_key_b(const Image& img, int keyset, int digit, const IntPoly& secret,
                 const IntPoly& s2, const IntPoly& error);
// Writes every digit of key set s at its b_base; errors drawn from rng
void store_keyset(Memory& mem, const Image& img, int keyset, const IntPoly& secret,
                  const IntPoly& s2, Rng& rng);

// The engine
class Engine {
 public:
  Engine(bool ksr, int spad_rows = kSpadRowsFull);

  // Reads, checks and commits an image into slot's inactive image
  Record param_load(Memory& mem, int queue, int slot, uint64_t image_addr,
                    const ErrorOracle& oracle = ErrorOracle());
  // Runs one descriptor (KS, ROT or PARAM_LOAD) from launch checks to its record
  Record run_job(Memory& mem, const uint8_t desc[64], int queue, uint32_t desc_index,
                 const ErrorOracle& oracle = ErrorOracle());

  bool slot_valid(int slot) const { return slot_[slot].valid; }
  int active_image(int slot) const { return slot_[slot].active; }
  uint32_t generation(int slot) const { return slot_[slot].generation; }
  const Image& image(int slot) const { return slot_[slot].image[slot_[slot].active]; }
  void reset();

  bool ksr() const { return ksr_; }
  int spad_rows() const { return spad_rows_; }

 private:
  struct Slot {
    bool valid = false;
    int active = 0;
    uint32_t generation = 0;
    Image image[2];
  };
  uint8_t launch_check(const Desc& d) const;
  Record run_switch(Memory& mem, const Desc& d, Record rec, const ErrorOracle& oracle);

  bool ksr_;
  int spad_rows_;
  Slot slot_[kSlots];
};

}  // namespace gbm

#endif
