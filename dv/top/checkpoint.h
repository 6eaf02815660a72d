// Binary checkpoint streams
#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <random>
#include <sstream>
#include <stdexcept>
#include <string>
#include <type_traits>
#include <vector>

namespace gbtb {

struct CheckpointError : std::runtime_error {
  explicit CheckpointError(const std::string& m) : std::runtime_error(m) {}
};

class CheckpointWriter {
 public:
  explicit CheckpointWriter(const std::string& path) : path_(path) {
    file_ = std::fopen(path.c_str(), "wb");
    if (!file_) throw CheckpointError("cannot create " + path);
  }
  ~CheckpointWriter() {
    if (file_) std::fclose(file_);
  }
  CheckpointWriter(const CheckpointWriter&) = delete;
  CheckpointWriter& operator=(const CheckpointWriter&) = delete;

  // Flush and close; a short write is an error, never a partial checkpoint
  void close() {
    bool ok = std::fflush(file_) == 0;
    ok &= std::fclose(file_) == 0;
    file_ = nullptr;
    if (!ok) throw CheckpointError("write of " + path_ + " failed");
  }

  void bytes(const void* data, size_t len) {
    if (len && std::fwrite(data, 1, len, file_) != len)
      throw CheckpointError("write of " + path_ + " failed");
  }
  template <typename T>
  void pod(const T& v) {
    static_assert(std::is_trivially_copyable<T>::value, "plain data only");
    bytes(&v, sizeof v);
  }
  void str(const std::string& s) {
    pod(uint64_t(s.size()));
    bytes(s.data(), s.size());
  }
  template <typename C>
  void pods(const C& c) {
    pod(uint64_t(c.size()));
    for (const auto& v : c) pod(v);
  }
  void strs(const std::vector<std::string>& v) {
    pod(uint64_t(v.size()));
    for (const auto& s : v) str(s);
  }
  void rng(const std::mt19937_64& r) {
    std::ostringstream os;
    os << r;
    str(os.str());
  }
  // Section tag, so a reader out of step stops at once
  void tag(const char* name) { str(name); }

 private:
  std::string path_;
  std::FILE* file_ = nullptr;
};

class CheckpointReader {
 public:
  explicit CheckpointReader(const std::string& path) : path_(path) {
    file_ = std::fopen(path.c_str(), "rb");
    if (!file_) throw CheckpointError("cannot open " + path);
  }
  ~CheckpointReader() {
    if (file_) std::fclose(file_);
  }
  CheckpointReader(const CheckpointReader&) = delete;
  CheckpointReader& operator=(const CheckpointReader&) = delete;

  void bytes(void* data, size_t len) {
    if (len && std::fread(data, 1, len, file_) != len)
      throw CheckpointError(path_ + " ends early");
  }
  template <typename T>
  void pod(T& v) {
    static_assert(std::is_trivially_copyable<T>::value, "plain data only");
    bytes(&v, sizeof v);
  }
  template <typename T>
  T get() {
    T v;
    pod(v);
    return v;
  }
  void str(std::string& s) {
    uint64_t n = get<uint64_t>();
    if (n > (uint64_t(1) << 32)) throw CheckpointError(path_ + ": string length out of range");
    s.resize(n);
    bytes(&s[0], n);
  }
  template <typename C>
  void pods(C& c) {
    uint64_t n = get<uint64_t>();
    c.clear();
    for (uint64_t i = 0; i < n; i++) {
      typename C::value_type v;
      pod(v);
      c.push_back(v);
    }
  }
  void strs(std::vector<std::string>& v) {
    v.resize(get<uint64_t>());
    for (auto& s : v) str(s);
  }
  void rng(std::mt19937_64& r) {
    std::string s;
    str(s);
    std::istringstream is(s);
    is >> r;
    if (!is) throw CheckpointError(path_ + ": random state does not parse");
  }
  void tag(const char* name) {
    std::string s;
    str(s);
    if (s != name) throw CheckpointError(path_ + ": expected section " + name + ", found " + s);
  }

 private:
  std::string path_;
  std::FILE* file_ = nullptr;
};

}  // namespace gbtb
