#pragma once
#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "hv_mem.h"

namespace tb {

// master to slave, sampled before a rising edge
struct AxiIn {
  bool awvalid = false;
  uint8_t awid = 0;
  uint64_t awaddr = 0;
  uint8_t awlen = 0;
  uint8_t awsize = 0;
  uint8_t awburst = 0;
  uint8_t awlock = 0;
  uint8_t awcache = 0;
  uint8_t awprot = 0;
  uint8_t awqos = 0;
  bool wvalid = false;
  uint32_t wdata[4] = {0, 0, 0, 0};
  uint16_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
  bool arvalid = false;
  uint8_t arid = 0;
  uint64_t araddr = 0;
  uint8_t arlen = 0;
  uint8_t arsize = 0;
  uint8_t arburst = 0;
  uint8_t arlock = 0;
  uint8_t arcache = 0;
  uint8_t arprot = 0;
  uint8_t arqos = 0;
  bool rready = false;
};

// slave to master, driven after a rising edge
struct AxiOut {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint8_t bid = 0;
  uint8_t bresp = 0;
  bool arready = false;
  bool rvalid = false;
  uint8_t rid = 0;
  uint32_t rdata[4] = {0, 0, 0, 0};
  uint8_t rresp = 0;
  bool rlast = false;
};

enum AxiResp : uint8_t { RESP_OKAY = 0, RESP_EXOKAY = 1, RESP_SLVERR = 2, RESP_DECERR = 3 };

struct AxiConfig {
  int data_bytes = 16;
  int lat_min = 1;
  int lat_max = 20;
  int ready_pct = 100;
  uint64_t seed = 1;
};

struct AxiRead {
  uint64_t cycle = 0;
  int id = 0;
  uint64_t addr = 0;
  int beats = 0;
  int index_in_class = 0;
  bool error = false;
};

struct AxiWriteBurst {
  uint64_t cycle = 0;
  int id = 0;
  uint64_t addr = 0;
  int beats = 0;
  int index = 0;
  bool error = false;
};

struct AxiErrorRange {
  uint64_t lo = 0;
  uint64_t hi = 0;
  bool reads = true;
  bool writes = true;
};

class AxiSlave {
 public:
  AxiSlave(Memory& memory, const AxiConfig& cfg);

  // one rising edge: takes the master's pre-edge values, returns the slave's post-edge values
  void step(const AxiIn& in, uint64_t cycle);
  const AxiOut& out() const { return out_; }
  int data_bytes() const { return cfg_.data_bytes; }

  // reset drops every transaction, as the interconnect is reset with the block
  void reset(uint64_t cycle);
  void check_reset_quiet(const AxiIn& in, uint64_t cycle);

  // error injection
  void inject_read_error(int arid, int nth) { read_err_.push_back({arid, nth}); }
  void inject_write_error(int nth) { write_err_.push_back(nth); }
  void inject_range_error(const AxiErrorRange& range) { err_ranges_.push_back(range); }
  int injected_reads() const { return injected_reads_; }
  int injected_writes() const { return injected_writes_; }
  int pending_injections() const;

  // observers
  std::function<void(const AxiRead&)> on_read;
  std::function<void(const AxiWriteBurst&)> on_write;
  std::function<void(uint64_t cycle, int id, uint64_t addr, const uint8_t* data, uint32_t strb, int bytes)> on_write_beat;
  std::function<void(uint64_t cycle, int id, bool error)> on_bresp;
  std::function<void(uint64_t cycle, int id, bool last)> on_rbeat;

  // protocol errors found so far
  const std::vector<std::string>& errors() const { return errors_; }
  bool idle() const;
  int outstanding_reads() const;
  int outstanding_writes() const;

  // statistics
  uint64_t read_bytes[16] = {};
  uint64_t read_bursts[16] = {};
  uint64_t read_beats[16] = {};
  uint64_t write_bursts = 0;
  uint64_t write_beats = 0;

 private:
  struct ReadTxn {
    int id;
    uint64_t addr;
    int beats;
    int sent;
    uint64_t ready_at;
    bool error;
    std::vector<uint8_t> data;
  };
  struct WriteTxn {
    int id;
    uint64_t addr;
    int beats;
    int got;
    bool error;
    AxiWriteBurst info;
  };
  struct BResp {
    int id;
    uint64_t ready_at;
    bool error;
  };
  struct Held {
    bool valid = false;
    std::vector<uint64_t> payload;
  };

  void protocol_error(uint64_t cycle, const std::string& what);
  void check_burst(uint64_t cycle, const char* ch, uint64_t addr, int len, int size, int burst, int lock, int cache,
                   int prot, int qos);
  void check_stable(uint64_t cycle, const char* ch, Held& held, bool valid, bool fired,
                    const std::vector<uint64_t>& payload);
  bool range_error(uint64_t addr, uint64_t bytes, bool write) const;
  bool draw_ready();
  uint64_t draw_latency();
  void accept_w(const AxiIn& in, uint64_t cycle);

  Memory& memory_;
  AxiConfig cfg_;
  std::mt19937_64 rng_;
  AxiOut out_;

  std::vector<ReadTxn> reads_;
  int active_read_ = -1;
  std::deque<WriteTxn> aw_queue_;
  std::deque<std::vector<uint8_t>> w_early_;
  std::deque<uint16_t> w_early_strb_;
  std::deque<bool> w_early_last_;
  std::vector<BResp> bresps_;
  int active_b_ = -1;

  int read_count_[16] = {};
  int write_count_ = 0;
  std::vector<std::pair<int, int>> read_err_;
  std::vector<int> write_err_;
  std::vector<AxiErrorRange> err_ranges_;
  int injected_reads_ = 0;
  int injected_writes_ = 0;

  int low_run_[5] = {};
  Held held_ar_, held_aw_, held_w_;
  std::vector<std::string> errors_;
};

}  // namespace tb
