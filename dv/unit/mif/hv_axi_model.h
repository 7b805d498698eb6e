// AXI4 slave and memory for the memory-side unit benches
#pragma once
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>
#include <type_traits>
#include <unordered_map>
#include <vector>

#include "verilated.h"

namespace hvu {

// bit access to Verilator signals of any width

template <class T>
inline uint64_t get_bits(const T& sig, int lsb, int width) {
  if constexpr (std::is_integral_v<T>) {
    uint64_t v = static_cast<uint64_t>(sig) >> lsb;
    return width >= 64 ? v : (v & ((1ull << width) - 1));
  } else {
    uint64_t v = 0;
    for (int i = 0; i < width; i++) {
      int b = lsb + i;
      if ((sig[b / 32] >> (b % 32)) & 1u) v |= 1ull << i;
    }
    return v;
  }
}

template <class T>
inline void put_bits(T& sig, int lsb, int width, uint64_t v) {
  if constexpr (std::is_integral_v<T>) {
    uint64_t mask = (width >= 64 ? ~0ull : ((1ull << width) - 1)) << lsb;
    uint64_t cur = static_cast<uint64_t>(sig);
    cur = (cur & ~mask) | ((v << lsb) & mask);
    sig = static_cast<T>(cur);
  } else {
    for (int i = 0; i < width; i++) {
      int b = lsb + i;
      uint32_t m = 1u << (b % 32);
      if ((v >> i) & 1u)
        sig[b / 32] |= m;
      else
        sig[b / 32] &= ~m;
    }
  }
}

// bytes <-> bits, byte i at bits [8i+7:8i] above lsb
template <class T>
inline void put_bytes(T& sig, int lsb, const uint8_t* bytes, int n) {
  for (int i = 0; i < n; i++) put_bits(sig, lsb + 8 * i, 8, bytes[i]);
}

template <class T>
inline void get_bytes(const T& sig, int lsb, uint8_t* bytes, int n) {
  for (int i = 0; i < n; i++) bytes[i] = static_cast<uint8_t>(get_bits(sig, lsb + 8 * i, 8));
}

inline bool g_failed = false;
inline uint64_t g_cycle = 0;

#define HVU_CHECK(cond, ...)                                          \
  do {                                                                \
    if (!(cond)) {                                                    \
      std::fprintf(stderr, "FAIL cycle %llu: ", (unsigned long long)hvu::g_cycle); \
      std::fprintf(stderr, __VA_ARGS__);                              \
      std::fprintf(stderr, "\n");                                     \
      hvu::g_failed = true;                                           \
    }                                                                 \
  } while (0)

// unwritten memory reads as a hash of the address
inline uint8_t init_byte(uint64_t addr) {
  uint64_t x = addr * 0x9e3779b97f4a7c15ull;
  x ^= x >> 29;
  x *= 0xbf58476d1ce4e5b9ull;
  x ^= x >> 32;
  return static_cast<uint8_t>(x);
}

class Memory {
 public:
  uint8_t read(uint64_t addr) const {
    auto it = bytes_.find(addr);
    return it == bytes_.end() ? init_byte(addr) : it->second;
  }
  void write(uint64_t addr, uint8_t v) { bytes_[addr] = v; }

 private:
  std::unordered_map<uint64_t, uint8_t> bytes_;
};

struct AxiSlaveCfg {
  int bus_bytes = 16;
  int max_latency = 300;
  int ready_pct = 60;     // chance per cycle of each ready
  int rvalid_gap_pct = 20;
  int bvalid_gap_pct = 20;
  int rd_error_pct = 3;   // per burst, then per beat
  int wr_error_pct = 3;
  int num_rd_ids = 5;
  int num_wr_ids = 3;
  bool check_hazards = true;
};

// what the slave saw, for the bench to match against its clients
struct ArLog {
  uint64_t addr;
  int len;
  std::vector<bool> beat_error;
};

struct AwLog {
  uint64_t addr;
  int len;
  bool error;
};

class AxiSlave {
 public:
  // pins as seen by the slave
  struct Pins {
    // master outputs
    bool awvalid = false, wvalid = false, bready = false, arvalid = false, rready = false;
    int awid = 0, arid = 0;
    uint64_t awaddr = 0, araddr = 0;
    int awlen = 0, arlen = 0, awsize = 0, arsize = 0, awburst = 0, arburst = 0;
    int awcache = 0, arcache = 0, awprot = 0, arprot = 0, awlock = 0, arlock = 0, awqos = 0, arqos = 0;
    uint8_t wdata[16] = {0};
    uint32_t wstrb = 0;
    bool wlast = false;
    // slave outputs
    bool awready = false, wready = false, arready = false, rvalid = false, bvalid = false;
    int rid = 0, bid = 0, rresp = 0, bresp = 0;
    bool rlast = false;
    uint8_t rdata[16] = {0};
  };

  AxiSlave(const AxiSlaveCfg& cfg, uint64_t seed) : cfg_(cfg), rng_(seed) {
    rq_.resize(16);
    bq_.resize(16);
    ar_log.resize(16);
    aw_log.resize(16);
  }

  Memory mem;
  std::vector<std::deque<ArLog>> ar_log;
  std::vector<std::deque<AwLog>> aw_log;
  uint64_t rd_bursts = 0, wr_bursts = 0, rd_err_bursts = 0, wr_err_bursts = 0, interleaves = 0;

  bool busy() const {
    for (auto& q : rq_)
      if (!q.empty()) return true;
    for (auto& q : bq_)
      if (!q.empty()) return true;
    return !aw_pend_.empty() || !w_done_.empty() || !w_cur_.empty() || cur_r_ >= 0 || cur_b_ >= 0;
  }

  // slave outputs for this cycle
  void drive(Pins& p) const {
    p.arready = arready_;
    p.awready = awready_;
    p.wready = wready_;
    p.rvalid = cur_r_ >= 0;
    if (cur_r_ >= 0) {
      const ReadTxn& t = rq_[cur_r_].front();
      p.rid = cur_r_;
      p.rlast = (t.beat == t.len);
      p.rresp = t.beat_error[t.beat] ? 2 : 0;
      uint64_t a = t.addr + static_cast<uint64_t>(t.beat) * cfg_.bus_bytes;
      for (int i = 0; i < cfg_.bus_bytes; i++) p.rdata[i] = mem.read(a + i);
    }
    p.bvalid = cur_b_ >= 0;
    if (cur_b_ >= 0) {
      p.bid = cur_b_;
      p.bresp = bq_[cur_b_].front().error ? 2 : 0;
    }
  }

  // handshakes of this cycle, then the choices for the next one
  void update(const Pins& p, bool in_reset) {
    uint64_t now = g_cycle;
    if (in_reset) {
      HVU_CHECK(!p.awvalid && !p.wvalid && !p.arvalid, "valid during reset");
      return;
    }
    HVU_CHECK(p.rready && p.bready, "rready/bready low after reset");

    if (p.arvalid && arready_) accept_ar(p, now);
    if (p.awvalid && awready_) accept_aw(p);
    if (p.wvalid && wready_) accept_w(p);
    pair_writes(now);

    if (cur_r_ >= 0 && p.rready) {
      ReadTxn& t = rq_[cur_r_].front();
      if (t.beat == t.len) {
        rd_inflight_.erase(rd_inflight_.begin() + find_inflight(rd_inflight_, t.serial));
        rq_[cur_r_].pop_front();
      } else {
        t.beat++;
      }
      last_r_ = cur_r_;
      cur_r_ = -1;
    }
    if (cur_b_ >= 0 && p.bready) {
      const WriteTxn& t = bq_[cur_b_].front();
      wr_inflight_.erase(wr_inflight_.begin() + find_inflight(wr_inflight_, t.serial));
      bq_[cur_b_].pop_front();
      cur_b_ = -1;
    }

    arready_ = pct(cfg_.ready_pct);
    awready_ = pct(cfg_.ready_pct);
    wready_ = pct(cfg_.ready_pct);

    if (cur_r_ < 0 && !pct(cfg_.rvalid_gap_pct)) {
      std::vector<int> cand;
      for (int id = 0; id < 16; id++)
        if (!rq_[id].empty() && rq_[id].front().ready_time <= now) cand.push_back(id);
      if (!cand.empty()) {
        cur_r_ = cand[rng_() % cand.size()];
        if (last_r_ >= 0 && last_r_ != cur_r_ && !rq_[last_r_].empty() && rq_[last_r_].front().beat > 0)
          interleaves++;
      }
    }
    if (cur_b_ < 0 && !pct(cfg_.bvalid_gap_pct)) {
      std::vector<int> cand;
      for (int id = 0; id < 16; id++)
        if (!bq_[id].empty() && bq_[id].front().ready_time <= now) cand.push_back(id);
      if (!cand.empty()) {
        cur_b_ = cand[rng_() % cand.size()];
        apply_write(bq_[cur_b_].front());
      }
    }
  }

 private:
  struct ReadTxn {
    uint64_t serial;
    uint64_t addr;
    int len;
    int beat = 0;
    uint64_t ready_time;
    std::vector<bool> beat_error;
  };
  struct AwTxn {
    uint64_t serial;
    int id;
    uint64_t addr;
    int len;
  };
  struct WBeat {
    uint8_t data[16];
    uint32_t strb;
    bool last;
  };
  struct WriteTxn {
    uint64_t serial;
    uint64_t addr;
    int len;
    std::vector<WBeat> beats;
    bool error;
    uint64_t ready_time;
    bool applied = false;
  };
  struct Range {
    uint64_t serial, lo, hi;
    int id;
  };

  bool pct(int p) { return static_cast<int>(rng_() % 100) < p; }
  int latency() { return 1 + static_cast<int>(rng_() % cfg_.max_latency); }

  static size_t find_inflight(const std::vector<Range>& v, uint64_t serial) {
    for (size_t i = 0; i < v.size(); i++)
      if (v[i].serial == serial) return i;
    std::fprintf(stderr, "internal: range not found\n");
    std::abort();
  }

  void check_common(int size, int burst, int cache, int prot, int lock, int qos, uint64_t addr, int len,
                    const char* ch) {
    int want_size = cfg_.bus_bytes == 16 ? 4 : 3;
    HVU_CHECK(size == want_size, "%s size %d", ch, size);
    HVU_CHECK(burst == 1, "%s burst %d", ch, burst);
    HVU_CHECK(cache == 3 && prot == 0 && lock == 0 && qos == 0, "%s cache/prot/lock/qos", ch);
    HVU_CHECK((addr & 15) == 0, "%s addr 0x%llx not 16-byte aligned", ch, (unsigned long long)addr);
    uint64_t bytes = static_cast<uint64_t>(len + 1) * cfg_.bus_bytes;
    HVU_CHECK(bytes <= 256, "%s burst of %llu bytes", ch, (unsigned long long)bytes);
    HVU_CHECK((addr >> 12) == ((addr + bytes - 1) >> 12), "%s crosses 4KB at 0x%llx", ch,
              (unsigned long long)addr);
  }

  void accept_ar(const Pins& p, uint64_t now) {
    check_common(p.arsize, p.arburst, p.arcache, p.arprot, p.arlock, p.arqos, p.araddr, p.arlen, "AR");
    HVU_CHECK(p.arid < cfg_.num_rd_ids, "arid %d", p.arid);
    ReadTxn t;
    t.serial = serial_++;
    t.addr = p.araddr;
    t.len = p.arlen;
    t.ready_time = now + latency();
    t.beat_error.assign(p.arlen + 1, false);
    if (pct(cfg_.rd_error_pct)) {
      rd_err_bursts++;
      for (auto&& e : t.beat_error) e = (rng_() % 2) == 0;
      t.beat_error[rng_() % t.beat_error.size()] = true;
    }
    uint64_t hi = t.addr + static_cast<uint64_t>(t.len + 1) * cfg_.bus_bytes;
    if (cfg_.check_hazards) {
      for (const Range& r : wr_inflight_)
        HVU_CHECK(hi <= r.lo || t.addr >= r.hi, "read 0x%llx overlaps a write in flight at 0x%llx",
                  (unsigned long long)t.addr, (unsigned long long)r.lo);
    }
    rd_inflight_.push_back({t.serial, t.addr, hi, p.arid});
    ar_log[p.arid].push_back({t.addr, t.len, t.beat_error});
    rq_[p.arid].push_back(std::move(t));
    rd_bursts++;
  }

  void accept_aw(const Pins& p) {
    check_common(p.awsize, p.awburst, p.awcache, p.awprot, p.awlock, p.awqos, p.awaddr, p.awlen, "AW");
    HVU_CHECK(p.awid < cfg_.num_wr_ids, "awid %d", p.awid);
    uint64_t serial = serial_++;
    uint64_t hi = p.awaddr + static_cast<uint64_t>(p.awlen + 1) * cfg_.bus_bytes;
    if (cfg_.check_hazards) {
      for (const Range& r : rd_inflight_)
        HVU_CHECK(hi <= r.lo || p.awaddr >= r.hi, "write 0x%llx overlaps a read in flight at 0x%llx",
                  (unsigned long long)p.awaddr, (unsigned long long)r.lo);
    }
    wr_inflight_.push_back({serial, p.awaddr, hi, p.awid});
    aw_pend_.push_back({serial, p.awid, p.awaddr, p.awlen});
  }

  void accept_w(const Pins& p) {
    WBeat b;
    std::copy(p.wdata, p.wdata + 16, b.data);
    b.strb = p.wstrb;
    b.last = p.wlast;
    w_cur_.push_back(b);
    HVU_CHECK(w_cur_.size() <= 256, "W burst without WLAST");
    if (p.wlast) {
      w_done_.push_back(std::move(w_cur_));
      w_cur_.clear();
    }
  }

  void pair_writes(uint64_t now) {
    while (!aw_pend_.empty() && !w_done_.empty()) {
      AwTxn a = aw_pend_.front();
      aw_pend_.pop_front();
      std::vector<WBeat> beats = std::move(w_done_.front());
      w_done_.pop_front();
      HVU_CHECK(static_cast<int>(beats.size()) == a.len + 1, "W burst of %zu beats for AWLEN %d",
                beats.size(), a.len);
      WriteTxn t;
      t.serial = a.serial;
      t.addr = a.addr;
      t.len = a.len;
      t.beats = std::move(beats);
      t.error = pct(cfg_.wr_error_pct);
      if (t.error) wr_err_bursts++;
      t.ready_time = now + latency();
      aw_log[a.id].push_back({t.addr, t.len, t.error});
      bq_[a.id].push_back(std::move(t));
      wr_bursts++;
    }
  }

  // a failed write changes nothing, a good one lands when its response is sent
  void apply_write(WriteTxn& t) {
    if (t.applied) return;
    t.applied = true;
    if (t.error) return;
    for (size_t b = 0; b < t.beats.size(); b++) {
      uint64_t a = t.addr + b * cfg_.bus_bytes;
      for (int i = 0; i < cfg_.bus_bytes; i++)
        if ((t.beats[b].strb >> i) & 1u) mem.write(a + i, t.beats[b].data[i]);
    }
  }

  AxiSlaveCfg cfg_;
  std::mt19937_64 rng_;
  uint64_t serial_ = 0;
  bool arready_ = false, awready_ = false, wready_ = false;
  int cur_r_ = -1, cur_b_ = -1, last_r_ = -1;
  std::vector<std::deque<ReadTxn>> rq_;
  std::vector<std::deque<WriteTxn>> bq_;
  std::deque<AwTxn> aw_pend_;
  std::vector<WBeat> w_cur_;
  std::deque<std::vector<WBeat>> w_done_;
  std::vector<Range> rd_inflight_, wr_inflight_;
};

// copies between a Verilated model's AXI ports and the slave's pins
template <class M>
inline void axi_sample(const M* m, AxiSlave::Pins& p, int bus_bytes) {
  p.awvalid = m->awvalid;
  p.awid = m->awid;
  p.awaddr = m->awaddr;
  p.awlen = m->awlen;
  p.awsize = m->awsize;
  p.awburst = m->awburst;
  p.awcache = m->awcache;
  p.awprot = m->awprot;
  p.awlock = m->awlock;
  p.awqos = m->awqos;
  p.wvalid = m->wvalid;
  get_bytes(m->wdata, 0, p.wdata, bus_bytes);
  p.wstrb = static_cast<uint32_t>(m->wstrb);
  p.wlast = m->wlast;
  p.bready = m->bready;
  p.arvalid = m->arvalid;
  p.arid = m->arid;
  p.araddr = m->araddr;
  p.arlen = m->arlen;
  p.arsize = m->arsize;
  p.arburst = m->arburst;
  p.arcache = m->arcache;
  p.arprot = m->arprot;
  p.arlock = m->arlock;
  p.arqos = m->arqos;
  p.rready = m->rready;
}

template <class M>
inline void axi_apply(M* m, const AxiSlave::Pins& p, int bus_bytes) {
  m->awready = p.awready;
  m->wready = p.wready;
  m->arready = p.arready;
  m->rvalid = p.rvalid;
  m->rid = p.rid;
  m->rresp = p.rresp;
  m->rlast = p.rlast;
  put_bytes(m->rdata, 0, p.rdata, bus_bytes);
  m->bvalid = p.bvalid;
  m->bid = p.bid;
  m->bresp = p.bresp;
}

}  // namespace hvu
