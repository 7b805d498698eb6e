#include <cstdio>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vhv_mif_tb.h"
#include "hv_axi_model.h"
#include "verilated.h"

using hvu::get_bits;
using hvu::put_bits;

namespace {

constexpr int NUM_RD = 5;
constexpr int NUM_WR = 3;
constexpr int NUM_DPB = 17;
constexpr int ADDR_W = 40;
constexpr int REQ_W = 48;     // addr, len
constexpr int RDATA_W = 130;  // data, last, error
constexpr int WDATA_W = 145;  // data, strb, last
constexpr int BEAT = 16;

// outstanding reads allowed per client, the reference cache (client 4) takes more
int rd_limit(int c) { return c == 4 ? 32 : 16; }

constexpr uint64_t RO_BASE = 0x3a00000000ull;
constexpr uint64_t RO_SIZE = 0x100000;
constexpr uint64_t WR_BASE = 0x5b00040000ull;
constexpr uint64_t WR_SIZE = 0x60000;

struct Beat {
  uint8_t data[BEAT];
  uint16_t strb;
  bool last;
};

struct Burst {
  uint64_t addr;
  int len;
  std::vector<Beat> beats;
  bool suppress = false;
};

struct Range {
  uint64_t lo, hi;
};

std::mt19937_64 rng;
int rnd(int n) { return static_cast<int>(rng() % static_cast<uint64_t>(n)); }
bool pct(int p) { return rnd(100) < p; }

// bench view of memory: the slave's initial contents plus every write that
// got a good response
hvu::Memory image;
std::vector<Range> readable;  // completed good writes, safe to read back
std::set<uint64_t> used_granules;

struct Fence {
  bool dpb_valid[NUM_DPB];
  uint64_t dpb_base[NUM_DPB];
  uint64_t dpb_size;
  bool out_valid;
  uint64_t luma_base, luma_end, chroma_base, chroma_end;

  bool allows(uint64_t lo, uint64_t hi) const {
    for (int i = 0; i < NUM_DPB; i++)
      if (dpb_valid[i] && lo >= dpb_base[i] && hi <= dpb_base[i] + dpb_size) return true;
    if (out_valid && lo >= luma_base && hi <= luma_end) return true;
    if (out_valid && lo >= chroma_base && hi <= chroma_end) return true;
    return false;
  }
} fence;

int max_len_at(uint64_t addr) { return std::min<int>(15, static_cast<int>((4096 - (addr & 4095)) / BEAT) - 1); }

struct ReadClient {
  bool req_valid = false;
  uint64_t addr = 0;
  int len = 0;
  int issued = 0;
  std::deque<Burst> accepted;          // data expected, in request order
  std::deque<bool> beat_error;         // per client beat, from the slave
  std::deque<Burst> sent;              // waiting for the slave to see its AR
  int beat = 0;
  int outstanding = 0;
  int peak = 0;
  uint64_t error_beats = 0, error_pulses = 0, beats = 0;
};

struct WriteClient {
  bool req_valid = false;
  Burst cur;
  int issued = 0;
  std::deque<Beat> data;               // beats of accepted bursts still to send
  std::deque<Burst> accepted;          // waiting for a response
  std::deque<Burst> to_axi;            // waiting for the slave to see its AW
  std::deque<bool> slave_error;        // from the slave, in AW order
  int outstanding = 0;
  uint64_t suppressed = 0, responses = 0;
};

ReadClient rdc[NUM_RD];
WriteClient wrc[NUM_WR];

// priority levels: slice data and reference fills, row scratch writes
const bool rd_high[NUM_RD] = {false, true, false, false, true};
const bool wr_high[NUM_WR] = {true, false, false};
int rd_passed[NUM_RD][NUM_RD] = {};
int wr_passed[NUM_WR][NUM_WR] = {};

void pick_read(ReadClient& c) {
  if (!readable.empty() && pct(30)) {
    const Range& r = readable[rnd(static_cast<int>(readable.size()))];
    int beats = static_cast<int>((r.hi - r.lo) / BEAT);
    int first = rnd(beats);
    c.addr = r.lo + static_cast<uint64_t>(first) * BEAT;
    c.len = rnd(beats - first);
  } else {
    c.addr = RO_BASE + (static_cast<uint64_t>(rnd(static_cast<int>(RO_SIZE / BEAT))) * BEAT);
    c.len = rnd(max_len_at(c.addr) + 1);
  }
  c.len = std::min(c.len, max_len_at(c.addr));
}

bool pick_write(Burst& b) {
  for (int attempt = 0; attempt < 50; attempt++) {
    uint64_t addr;
    if (pct(80)) {
      // inside a range, sometimes running past its end
      int which = rnd(NUM_DPB + 2);
      uint64_t lo, hi;
      if (which < NUM_DPB) {
        lo = fence.dpb_base[which];
        hi = lo + fence.dpb_size;
      } else if (which == NUM_DPB) {
        lo = fence.luma_base;
        hi = fence.luma_end;
      } else {
        lo = fence.chroma_base;
        hi = fence.chroma_end;
      }
      addr = lo + static_cast<uint64_t>(rnd(static_cast<int>((hi - lo) / BEAT))) * BEAT;
      if (pct(50)) {
        // edges: start at or just below the base, end at or just past the end
        int len = rnd(16);
        switch (rnd(4)) {
          case 0: addr = lo; break;
          case 1: addr = lo - BEAT; break;
          case 2: addr = hi - static_cast<uint64_t>(len + 1) * BEAT; break;
          default: addr = hi - static_cast<uint64_t>(len) * BEAT; break;
        }
      }
    } else {
      addr = WR_BASE + static_cast<uint64_t>(rnd(static_cast<int>(WR_SIZE / BEAT))) * BEAT;
    }
    int len = rnd(max_len_at(addr) + 1);
    bool clash = false;
    for (int i = 0; i <= len && !clash; i++) clash = used_granules.count(addr + i * BEAT) != 0;
    if (clash) continue;
    for (int i = 0; i <= len; i++) used_granules.insert(addr + i * BEAT);
    b.addr = addr;
    b.len = len;
    b.beats.resize(len + 1);
    for (auto& beat : b.beats) {
      for (auto& d : beat.data) d = static_cast<uint8_t>(rng());
      beat.strb = pct(70) ? 0xffff : static_cast<uint16_t>(rng());
      beat.last = false;
    }
    b.beats.back().last = true;
    b.suppress = !fence.allows(addr, addr + static_cast<uint64_t>(len + 1) * BEAT);
    return true;
  }
  return false;
}

void setup_fence() {
  fence.dpb_size = 0x2f80;
  for (int i = 0; i < NUM_DPB; i++) {
    fence.dpb_valid[i] = pct(75);
    fence.dpb_base[i] = WR_BASE + static_cast<uint64_t>(i) * 0x4000 + 0x100;
  }
  fence.out_valid = true;
  fence.luma_base = WR_BASE + 0x44000 + 0x30;
  fence.luma_end = fence.luma_base + 0x2340;
  fence.chroma_base = WR_BASE + 0x50000;
  fence.chroma_end = fence.chroma_base + 0x11a0;
}

template <class M>
void drive_fence(M* m) {
  put_bits(m->fence_dpb_valid, 0, NUM_DPB, 0);
  for (int i = 0; i < NUM_DPB; i++) {
    put_bits(m->fence_dpb_valid, i, 1, fence.dpb_valid[i]);
    put_bits(m->fence_dpb_base, i * ADDR_W, ADDR_W, fence.dpb_base[i]);
  }
  m->fence_dpb_size = fence.dpb_size;
  m->fence_out_valid = fence.out_valid;
  m->fence_luma_base = fence.luma_base;
  m->fence_luma_end = fence.luma_end;
  m->fence_chroma_base = fence.chroma_base;
  m->fence_chroma_end = fence.chroma_end;
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  uint64_t seed = 1;
  int quota = 300;
  const char* arg = ctx->commandArgsPlusMatch("seed=");
  if (arg && *arg) seed = std::strtoull(arg + 6, nullptr, 0);
  arg = ctx->commandArgsPlusMatch("quota=");
  if (arg && *arg) quota = std::atoi(arg + 7);
  rng.seed(seed);

  auto top = std::make_unique<Vhv_mif_tb>(ctx.get());
  const int bus_bytes = static_cast<int>(sizeof(top->rdata) >= 16 ? 16 : 8);
  const int ratio = BEAT / bus_bytes;

  hvu::AxiSlaveCfg scfg;
  scfg.bus_bytes = bus_bytes;
  hvu::AxiSlave slave(scfg, seed * 7 + 3);
  hvu::AxiSlave::Pins pins;

  setup_fence();
  drive_fence(top.get());

  bool drain = false;
  int drain_left = 0;
  uint64_t next_drain = 1500;
  uint64_t drains = 0, drain_idle_seen = 0;
  uint64_t fence_pulses = 0, wr_error_pulses = 0, fence_expected = 0;
  const uint64_t max_cycles = 4000000;

  for (hvu::g_cycle = 0; hvu::g_cycle < max_cycles && !hvu::g_failed; hvu::g_cycle++) {
    bool in_reset = hvu::g_cycle < 5;
    top->rst_n = !in_reset;

    // drain episodes
    if (!in_reset && !drain && hvu::g_cycle >= next_drain) {
      drain = true;
      drains++;
      drain_left = -1;
    }
    top->drain = drain;
    // phases: light traffic, saturation, writes alone, reads alone
    int phase = static_cast<int>((hvu::g_cycle / 2000) % 4);
    bool busy = phase == 1;
    bool reads_on = phase != 2;
    bool writes_on = phase != 3;

    // client requests
    for (int c = 0; c < NUM_RD; c++) {
      ReadClient& r = rdc[c];
      if (!in_reset && reads_on && !r.req_valid && r.issued < quota && pct(busy ? 100 : 20)) {
        pick_read(r);
        r.req_valid = true;
      }
      put_bits(top->rd_req_valid, c, 1, r.req_valid);
      put_bits(top->rd_req, c * REQ_W, 8, static_cast<uint64_t>(r.len));
      put_bits(top->rd_req, c * REQ_W + 8, ADDR_W, r.addr);
    }
    for (int c = 0; c < NUM_WR; c++) {
      WriteClient& w = wrc[c];
      if (!in_reset && writes_on && !w.req_valid && w.issued < quota && pct(busy ? 100 : 10)) w.req_valid = pick_write(w.cur);
      put_bits(top->wr_req_valid, c, 1, w.req_valid);
      put_bits(top->wr_req, c * REQ_W, 8, static_cast<uint64_t>(w.cur.len));
      put_bits(top->wr_req, c * REQ_W + 8, ADDR_W, w.cur.addr);
      bool dv = !w.data.empty();
      put_bits(top->wr_data_valid, c, 1, dv);
      if (dv) {
        const Beat& b = w.data.front();
        put_bits(top->wr_data, c * WDATA_W, 1, b.last);
        put_bits(top->wr_data, c * WDATA_W + 1, 16, b.strb);
        hvu::put_bytes(top->wr_data, c * WDATA_W + 17, b.data, BEAT);
      }
    }

    slave.drive(pins);
    hvu::axi_apply(top.get(), pins, bus_bytes);

    top->clk = 0;
    top->eval();

    // observe this cycle
    hvu::axi_sample(top.get(), pins, bus_bytes);

    if (!in_reset) {
      // idle is exact: every burst accepted and not fully answered counts
      int outstanding = 0;
      for (auto& r : rdc) outstanding += r.outstanding;
      for (auto& w : wrc) outstanding += w.outstanding;
      HVU_CHECK(top->idle == (outstanding == 0), "idle %d with %d bursts outstanding", top->idle, outstanding);
      if (drain && top->idle) {
        HVU_CHECK(!slave.busy(), "idle while the slave still holds a transaction");
        if (drain_left < 0) {
          drain_idle_seen++;
          drain_left = rnd(40);
        }
      }
    }

    // round robin inside a level: a client that keeps waiting while eligible
    // sees no other client of its level win twice
    if (!in_reset && !drain) {
      for (int a = 0; a < NUM_RD; a++) {
        bool granted = rdc[a].req_valid && get_bits(top->rd_req_ready, a, 1);
        for (int b = 0; b < NUM_RD; b++) {
          bool waiting = rdc[b].req_valid && !get_bits(top->rd_req_ready, b, 1) && rdc[b].outstanding < rd_limit(b);
          if (!waiting || rd_high[a] != rd_high[b] || a == b) {
            rd_passed[a][b] = 0;
            continue;
          }
          if (granted && ++rd_passed[a][b] >= 2) {
            HVU_CHECK(false, "read client %d won twice while client %d waited", a, b);
            rd_passed[a][b] = 0;
          }
        }
      }
      for (int a = 0; a < NUM_WR; a++) {
        bool granted = wrc[a].req_valid && get_bits(top->wr_req_ready, a, 1);
        for (int b = 0; b < NUM_WR; b++) {
          bool waiting = wrc[b].req_valid && !get_bits(top->wr_req_ready, b, 1) && wrc[b].outstanding < 8;
          if (!waiting || wr_high[a] != wr_high[b] || a == b) {
            wr_passed[a][b] = 0;
            continue;
          }
          if (granted && ++wr_passed[a][b] >= 2) {
            HVU_CHECK(false, "write client %d won twice while client %d waited", a, b);
            wr_passed[a][b] = 0;
          }
        }
      }
    }

    for (int c = 0; c < NUM_RD; c++) {
      ReadClient& r = rdc[c];
      bool ready = get_bits(top->rd_req_ready, c, 1);
      if (r.req_valid && ready) {
        HVU_CHECK(!drain, "read request of client %d accepted during drain", c);
        Burst b;
        b.addr = r.addr;
        b.len = r.len;
        b.beats.resize(r.len + 1);
        for (int i = 0; i <= r.len; i++)
          for (int j = 0; j < BEAT; j++) b.beats[i].data[j] = image.read(r.addr + i * BEAT + j);
        r.accepted.push_back(b);
        r.sent.push_back(b);
        r.outstanding++;
        r.issued++;
        HVU_CHECK(r.outstanding <= rd_limit(c), "client %d has %d reads outstanding", c, r.outstanding);
        r.peak = std::max(r.peak, r.outstanding);
        r.req_valid = false;
      }
      if (get_bits(top->rd_rsp_valid, c, 1)) {
        uint8_t data[BEAT];
        hvu::get_bytes(top->rd_rsp, c * RDATA_W + 2, data, BEAT);
        bool last = get_bits(top->rd_rsp, c * RDATA_W + 1, 1);
        bool err = get_bits(top->rd_rsp, c * RDATA_W, 1);
        HVU_CHECK(!r.accepted.empty(), "read response to client %d with nothing outstanding", c);
        HVU_CHECK(!r.beat_error.empty(), "read response to client %d before its AR", c);
        if (!r.accepted.empty() && !r.beat_error.empty()) {
          Burst& b = r.accepted.front();
          HVU_CHECK(std::memcmp(data, b.beats[r.beat].data, BEAT) == 0,
                    "read data mismatch client %d addr 0x%llx beat %d", c, (unsigned long long)b.addr, r.beat);
          HVU_CHECK(last == (r.beat == b.len), "read last flag client %d beat %d", c, r.beat);
          HVU_CHECK(err == r.beat_error.front(), "read error flag client %d", c);
          r.error_beats += r.beat_error.front();
          r.beat_error.pop_front();
          r.beats++;
          if (r.beat == b.len) {
            r.accepted.pop_front();
            r.beat = 0;
            r.outstanding--;
          } else {
            r.beat++;
          }
        }
      }
      if (get_bits(top->rd_error, c, 1)) r.error_pulses++;
    }

    for (int c = 0; c < NUM_WR; c++) {
      WriteClient& w = wrc[c];
      if (w.req_valid && get_bits(top->wr_req_ready, c, 1)) {
        HVU_CHECK(!drain, "write request of client %d accepted during drain", c);
        for (auto& b : w.cur.beats) w.data.push_back(b);
        w.accepted.push_back(w.cur);
        if (!w.cur.suppress) w.to_axi.push_back(w.cur);
        fence_expected += w.cur.suppress;
        w.outstanding++;
        w.issued++;
        w.req_valid = false;
      }
      if (get_bits(top->wr_data_valid, c, 1) && get_bits(top->wr_data_ready, c, 1)) w.data.pop_front();
      if (get_bits(top->wr_rsp_valid, c, 1)) {
        bool err = get_bits(top->wr_rsp_error, c, 1);
        HVU_CHECK(!w.accepted.empty(), "write response to client %d with nothing outstanding", c);
        if (!w.accepted.empty()) {
          Burst b = w.accepted.front();
          w.accepted.pop_front();
          bool want = true;
          if (!b.suppress) {
            HVU_CHECK(!w.slave_error.empty(), "write response to client %d before its AW", c);
            want = w.slave_error.empty() ? true : w.slave_error.front();
            if (!w.slave_error.empty()) w.slave_error.pop_front();
          }
          HVU_CHECK(err == want, "write response error %d, expected %d (client %d, suppressed %d)", err, want, c,
                    b.suppress);
          if (!want) {
            for (int i = 0; i <= b.len; i++)
              for (int j = 0; j < BEAT; j++)
                if ((b.beats[i].strb >> j) & 1u) image.write(b.addr + i * BEAT + j, b.beats[i].data[j]);
            readable.push_back({b.addr, b.addr + static_cast<uint64_t>(b.len + 1) * BEAT});
          }
          w.suppressed += b.suppress;
          w.responses++;
          w.outstanding--;
        }
      }
    }
    fence_pulses += top->fence_error;
    wr_error_pulses += top->wr_error;

    slave.update(pins, in_reset);

    // match what the slave saw against the clients, per id in order
    for (int c = 0; c < NUM_RD; c++) {
      auto& log = slave.ar_log[c];
      while (!log.empty()) {
        ReadClient& r = rdc[c];
        HVU_CHECK(!r.sent.empty(), "AR on id %d without a client request", c);
        if (r.sent.empty()) break;
        const Burst& b = r.sent.front();
        HVU_CHECK(log.front().addr == b.addr && log.front().len == (b.len + 1) * ratio - 1,
                  "AR id %d addr 0x%llx len %d, expected 0x%llx len %d", c, (unsigned long long)log.front().addr,
                  log.front().len, (unsigned long long)b.addr, b.len);
        for (int i = 0; i <= b.len; i++) {
          bool e = false;
          for (int k = 0; k < ratio; k++) e = e || log.front().beat_error[i * ratio + k];
          r.beat_error.push_back(e);
        }
        r.sent.pop_front();
        log.pop_front();
      }
    }
    for (int c = 0; c < NUM_WR; c++) {
      auto& log = slave.aw_log[c];
      while (!log.empty()) {
        WriteClient& w = wrc[c];
        HVU_CHECK(!w.to_axi.empty(), "AW on id %d without an allowed client burst", c);
        if (w.to_axi.empty()) break;
        const Burst& b = w.to_axi.front();
        HVU_CHECK(log.front().addr == b.addr && log.front().len == (b.len + 1) * ratio - 1,
                  "AW id %d addr 0x%llx len %d, expected 0x%llx len %d", c, (unsigned long long)log.front().addr,
                  log.front().len, (unsigned long long)b.addr, b.len);
        w.slave_error.push_back(log.front().error);
        w.to_axi.pop_front();
        log.pop_front();
      }
    }

    top->clk = 1;
    top->eval();

    if (drain && drain_left >= 0) {
      if (drain_left-- == 0) {
        drain = false;
        next_drain = hvu::g_cycle + 1000 + rnd(4000);
      }
    }
    if (drain && drain_left < 0) {
      HVU_CHECK(hvu::g_cycle < next_drain + 5000, "drain did not reach idle");
    }

    bool done = true;
    for (auto& r : rdc) done = done && r.issued >= quota && r.outstanding == 0 && !r.req_valid;
    for (auto& w : wrc) done = done && w.issued >= quota && w.outstanding == 0 && !w.req_valid;
    if (done && !drain && hvu::g_cycle > 100) break;
  }
  top->final();

  HVU_CHECK(hvu::g_cycle < max_cycles, "timeout");
  // every write landed exactly where the bench expects, suppressed ones nowhere
  uint64_t mismatches = 0;
  for (uint64_t g : used_granules)
    for (int j = 0; j < BEAT; j++)
      if (slave.mem.read(g + j) != image.read(g + j)) mismatches++;
  HVU_CHECK(mismatches == 0, "%llu bytes of memory differ from the expected image", (unsigned long long)mismatches);

  uint64_t suppressed = 0;
  for (auto& w : wrc) suppressed += w.suppressed;
  HVU_CHECK(fence_pulses == fence_expected, "fence error pulses %llu, expected %llu",
            (unsigned long long)fence_pulses, (unsigned long long)fence_expected);
  HVU_CHECK(wr_error_pulses == slave.wr_err_bursts, "write error pulses %llu, slave errors %llu",
            (unsigned long long)wr_error_pulses, (unsigned long long)slave.wr_err_bursts);
  for (int c = 0; c < NUM_RD; c++)
    HVU_CHECK(rdc[c].error_pulses == rdc[c].error_beats, "client %d read error pulses %llu, error beats %llu", c,
              (unsigned long long)rdc[c].error_pulses, (unsigned long long)rdc[c].error_beats);

  // the run must have exercised what it claims to check
  HVU_CHECK(suppressed > 0 && suppressed < fence_expected + 1, "no suppressed burst");
  HVU_CHECK(slave.rd_err_bursts > 0 && slave.wr_err_bursts > 0, "no error injected");
  HVU_CHECK(drains > 1 && drain_idle_seen == drains, "drains %llu, idle reached %llu", (unsigned long long)drains,
            (unsigned long long)drain_idle_seen);
  HVU_CHECK(slave.interleaves > 0, "no interleaved read data");
  HVU_CHECK(rdc[4].peak > 16, "the reference cache client never had more than 16 reads outstanding (peak %d)",
            rdc[4].peak);
  HVU_CHECK(!readable.empty(), "no write read back");

  std::printf("hv_mif AXI_DW=%d seed=%llu: %llu cycles, %llu AR, %llu AW, %llu suppressed, %llu/%llu error bursts, "
              "%llu drains\n",
              bus_bytes * 8, (unsigned long long)seed, (unsigned long long)hvu::g_cycle,
              (unsigned long long)slave.rd_bursts, (unsigned long long)slave.wr_bursts,
              (unsigned long long)suppressed, (unsigned long long)slave.rd_err_bursts,
              (unsigned long long)slave.wr_err_bursts, (unsigned long long)drains);
  if (hvu::g_failed) {
    std::printf("FAIL\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
