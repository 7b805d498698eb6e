// testbench models for hv_cmd
#pragma once
#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vhv_cmd_tb.h"
#include "hv_regs.h"
#include "verilated.h"

namespace tb {

extern uint64_t g_cycle;
extern int g_errors;
extern int g_checks;

void fail(const char* fmt, ...);
void note(const char* fmt, ...);

#define TB_CHECK(cond, ...)   \
  do {                        \
    ++tb::g_checks;           \
    if (!(cond)) {            \
      tb::fail(__VA_ARGS__);  \
    }                         \
  } while (0)

struct Rng {
  std::mt19937_64 gen;
  explicit Rng(uint64_t seed) : gen(seed) {}
  uint64_t u(uint64_t lo, uint64_t hi) {  // inclusive
    return std::uniform_int_distribution<uint64_t>(lo, hi)(gen);
  }
  bool p(double prob) { return std::uniform_real_distribution<double>(0.0, 1.0)(gen) < prob; }
};

// sparse byte memory with error ranges
struct Memory {
  std::unordered_map<uint64_t, std::vector<uint8_t>> pages;
  std::vector<std::pair<uint64_t, uint64_t>> error_ranges;  // [lo, hi)
  uint8_t rd8(uint64_t a) const;
  void wr8(uint64_t a, uint8_t v);
  uint32_t rd32(uint64_t a) const;
  void wr32(uint64_t a, uint32_t v);
  bool hits_error(uint64_t a, uint64_t bytes) const;
};

struct ReqLog {
  uint64_t cycle;
  uint64_t addr;
  int beats;
};

// memory read client port of hv_mif as seen by hv_cmd
struct ReadPort {
  struct Burst {
    uint64_t addr;
    int beats;
    uint64_t due;
  };
  Memory* mem = nullptr;
  Rng* rng = nullptr;
  std::deque<Burst> queue;
  int beat = 0;
  bool sending = false;
  double ready_prob = 0.7;
  int max_latency = 300;
  bool drain = false;
  std::vector<ReqLog> log;
  std::unordered_map<uint64_t, uint64_t> last_read;  // request cycle by address
  void reset();
  void drive(Vhv_cmd_tb* top);
  void sample(Vhv_cmd_tb* top);
  bool idle() const { return queue.empty(); }
};

// expected outcome and plan of one submitted picture
struct Pic {
  int stream = 0;
  uint32_t seq = 0;
  int ring_idx = 0;
  std::array<uint32_t, 64> desc{};
  std::vector<std::array<uint32_t, 8>> entries;
  uint64_t list_addr = 0;
  uint64_t scaling = 0;
  uint64_t quant = 0;
  uint64_t huff = 0;
  uint64_t desc_addr = 0;
  int static_code = HV_CODE_OK;
  uint32_t pic_mbs = 0;
  bool started = false;
  bool completed = false;
  bool eng_aborted = false;
  bool close_pending = false;
  bool inter_slices = false;
  bool parse_error = false;
  uint32_t concealed = 0;
  bool axi_seen = false;
  bool fence_seen = false;
  bool ref_fence = false;  // an mpeg-2 reference index not below N_DPB, not reported by hv_cmd
  bool vector_seen = false;
  uint64_t push_cycle = 0;
  uint64_t start_cycle = 0;
};

struct StreamModel {
  bool open = false;
  uint32_t cfg = 0;
  uint32_t width = 0, height = 0;
  uint64_t ring_base = 0;
  uint32_t ring_size = 0;
  uint32_t tail = 0;
  std::array<uint64_t, 17> dpb{};
  std::deque<Pic> pics;       // indexed by sequence number since open
  uint32_t next_cpl = 0;      // next sequence number software expects to read
  uint32_t pushes = 0;        // records pushed since open, from the probe
  uint32_t records_read = 0;  // records popped by software
};

struct SliceTake {
  uint64_t due;
  int slot;
  bool via_dbf;
};

// parse, reconstruction and write stages reduced to handshakes and timing
struct Pipeline {
  Rng* rng = nullptr;
  bool running = false;
  bool hold = false;  // never finish the picture in flight
  int free_budget = -1;  // slot frees still allowed, or -1 for no limit
  Pic* pic = nullptr;
  size_t slices_taken = 0;
  bool last_taken = false;
  std::vector<SliceTake> frees;
  std::array<bool, 4> slot_busy{};
  uint64_t result_due = 0, done_due = 0, idle_due = 0;
  bool result_sent = false, done_sent = false;
  std::array<uint64_t, 10> unit_idle_due{};
  bool parse_error = false;
  uint32_t concealed = 0;
  struct ErrPulse {
    uint64_t due;
    int kind;  // 0..4 read client, 5 write, 6 fence, 7 vector range
  };
  std::vector<ErrPulse> errors;
  uint64_t drain_busy_until = 0;
  double slice_ready_prob = 0.6;
  uint64_t quiesce_cycle = 0;  // cycle all completion conditions held
  bool quiesce_seen = false;
  void reset();
  void start(Pic* p);
  void drive(Vhv_cmd_tb* top, const ReadPort& port);
};

}  // namespace tb
