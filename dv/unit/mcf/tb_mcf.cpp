#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <unordered_set>
#include <vector>

#include "Vhv_mcf_tb.h"
#include "verilated.h"

namespace {

std::mt19937_64 rng;
uint64_t cycle = 0;

int rnd(int n) { return n <= 1 ? 0 : static_cast<int>(rng() % static_cast<uint64_t>(n)); }
int rnd_range(int lo, int hi) { return lo + rnd(hi - lo + 1); }
bool pct(int p) { return rnd(100) < p; }
int clamp(int v, int lo, int hi) { return v < lo ? lo : (v > hi ? hi : v); }

#define CHECK(cond, ...)                                                          \
  do {                                                                            \
    if (!(cond)) {                                                                \
      std::fprintf(stderr, "FAIL cycle %llu: ", static_cast<unsigned long long>(cycle)); \
      std::fprintf(stderr, __VA_ARGS__);                                          \
      std::fprintf(stderr, "\n");                                                 \
      std::exit(1);                                                               \
    }                                                                             \
  } while (0)

constexpr int kMaxDpb = 17;
constexpr int kRowSamples = 24;
// rows this wide or narrower come two to a transfer
constexpr int kPairSamples = 13;
constexpr int kMaxFills = 32;
// a fetch command names one of 32 buffers, of which at most kMaxDpb exist
constexpr int kDpbIndexes = 32;
constexpr uint8_t kGray = 128;

uint64_t mix(uint64_t v) {
  v += 0x9e3779b97f4a7c15ull;
  v = (v ^ (v >> 30)) * 0xbf58476d1ce4e5b9ull;
  v = (v ^ (v >> 27)) * 0x94d049bb133111ebull;
  return v ^ (v >> 31);
}

// reference pictures are a function of address and picture epoch
uint8_t mem_byte(uint64_t addr, uint32_t epoch) { return static_cast<uint8_t>(mix(addr ^ (uint64_t(epoch) << 44)) >> 17); }

struct Picture {
  int width_mbs = 0;
  int height_mbs = 0;
  bool interlaced = false;
  int num_dpb = 1;
  uint32_t assigned = 1;
  uint64_t base[kMaxDpb] = {};
  uint64_t chroma_offset = 0;
  uint32_t epoch = 0;
  int error_permille = 0;
};

Picture pic;
Picture prev_pic;

bool assigned(const Picture& p, int dpb) { return dpb < kMaxDpb && ((p.assigned >> dpb) & 1); }

// stored rows that the commands name, for the lower bounds of the traffic
std::unordered_set<uint64_t>* touched_picture = nullptr;
std::unordered_set<uint64_t>* touched_mb_row = nullptr;

bool row_has_error(uint64_t row_addr) {
  if (pic.error_permille == 0) return false;
  return static_cast<int>(mix(row_addr * 7 + pic.epoch) % 1000) < pic.error_permille;
}

struct Cmd {
  int dpb = 0;
  bool chroma = false;
  bool field = false;
  bool bottom = false;
  int x = 0, y = 0, width = 4, height = 4;
};

struct Row {
  uint8_t pix[kRowSamples];
  bool last;
  bool error;
  Cmd cmd;
  int index;
};

// expected rows from the picture, clamped as the standard pads the reference
void expect_rows(const Cmd& c, std::deque<Row>& out) {
  if (!assigned(pic, c.dpb)) {
    for (int t = 0; t < c.height; t++) {
      Row row{};
      for (int j = 0; j < kRowSamples; j++) row.pix[j] = (c.chroma ? j / 2 : j) < c.width ? kGray : 0;
      row.error = true;
      row.last = (t == c.height - 1);
      row.cmd = c;
      row.index = t;
      out.push_back(row);
    }
    return;
  }
  int mb_h = c.chroma ? 8 : 16;
  int plane_w = (c.chroma ? 8 : 16) * pic.width_mbs;
  // field row j of either parity is frame row 2j + parity, whatever the storage
  int access_h = mb_h * pic.height_mbs / (c.field ? 2 : 1);
  for (int t = 0; t < c.height; t++) {
    int yy = clamp(c.y + t, 0, access_h - 1);
    int frame_row = c.field ? 2 * yy + (c.bottom ? 1 : 0) : yy;
    int m = frame_row / mb_h;
    int r = frame_row % mb_h;
    int slot = pic.interlaced ? r / 2 + (r % 2) * (mb_h / 2) : r;
    Row row{};
    for (int j = 0; j < kRowSamples; j++) {
      int unit = c.chroma ? j / 2 : j;
      if (unit >= c.width) continue;
      int xx = clamp(c.x + unit, 0, plane_w - 1);
      uint64_t addr;
      if (c.chroma) {
        addr = pic.base[c.dpb] + pic.chroma_offset + 128ull * (uint64_t(m) * pic.width_mbs + xx / 8) + 16 * slot +
               2 * (xx % 8) + (j % 2);
      } else {
        addr = pic.base[c.dpb] + 256ull * (uint64_t(m) * pic.width_mbs + xx / 16) + 16 * slot + (xx % 16);
      }
      row.pix[j] = mem_byte(addr, pic.epoch);
      if (touched_picture) touched_picture->insert(addr & ~15ull);
      if (touched_mb_row) touched_mb_row->insert(addr & ~15ull);
      row.error = row.error || row_has_error(addr & ~15ull);
    }
    row.last = (t == c.height - 1);
    row.cmd = c;
    row.index = t;
    out.push_back(row);
  }
}

// memory client port of hv_mif, bursts in order after a random latency
struct Burst {
  uint64_t addr;
  int beats;
  uint32_t epoch;
  uint64_t due;
};

struct Memory {
  std::deque<Burst> bursts;
  int beat = 0;
  int lat_min = 1, lat_max = 300;
  int ready_pct = 80;
  int gap_pct = 20;
  bool hold = false;
  int max_out = kMaxFills;
  uint64_t bytes = 0;
  uint64_t count = 0;
  // accepted bursts, recorded while a case looks at them
  std::vector<Burst>* log = nullptr;

  void reset() {
    bursts.clear();
    beat = 0;
  }

  // requests offered before a picture start may still be taken after it
  bool in_range(uint64_t lo, uint64_t hi) const { return in_picture(pic, lo, hi) || in_picture(prev_pic, lo, hi); }

  static bool in_picture(const Picture& pic, uint64_t lo, uint64_t hi) {
    for (int d = 0; d < pic.num_dpb; d++) {
      if (!assigned(pic, d)) continue;
      uint64_t luma = pic.base[d];
      uint64_t luma_end = luma + 256ull * pic.width_mbs * pic.height_mbs;
      uint64_t chroma = luma + pic.chroma_offset;
      uint64_t chroma_end = chroma + 128ull * pic.width_mbs * pic.height_mbs;
      if (lo >= luma && hi <= luma_end) return true;
      if (lo >= chroma && hi <= chroma_end) return true;
    }
    return false;
  }

  void accept(uint64_t addr, int len) {
    int beats = len + 1;
    if (std::getenv("MCF_TRACE")) std::printf("%llu req %llx %d\n", (unsigned long long)cycle, (unsigned long long)addr, beats);
    CHECK((addr & 15) == 0, "fill address %llx not on a beat", (unsigned long long)addr);
    CHECK(beats <= 16, "fill of %d beats", beats);
    CHECK((addr >> 12) == ((addr + 16 * beats - 1) >> 12), "fill at %llx crosses 4 KB", (unsigned long long)addr);
    if (!in_range(addr, addr + 16ull * beats)) {
      std::fprintf(stderr, "picture %dx%d interlaced %d dpb %d chroma offset %llx\n", pic.width_mbs, pic.height_mbs,
                   pic.interlaced, pic.num_dpb, (unsigned long long)pic.chroma_offset);
      for (int d = 0; d < pic.num_dpb; d++) std::fprintf(stderr, "  base %d %llx\n", d, (unsigned long long)pic.base[d]);
    }
    CHECK(in_range(addr, addr + 16ull * beats), "fill at %llx of %d beats outside every reference plane",
          (unsigned long long)addr, beats);
    CHECK(static_cast<int>(bursts.size()) < kMaxFills, "more than %d fills outstanding", kMaxFills);
    uint64_t due = cycle + rnd_range(lat_min, lat_max);
    if (!bursts.empty()) due = std::max(due, bursts.back().due + 1);
    bursts.push_back({addr, beats, pic.epoch, due});
    if (log) log->push_back(bursts.back());
    bytes += 16ull * beats;
    count++;
  }
};

class Bench {
 public:
  explicit Bench(VerilatedContext* ctx) : top(new Vhv_mcf_tb(ctx)) {}

  std::unique_ptr<Vhv_mcf_tb> top;
  Memory mem;
  std::deque<Cmd> to_send;
  std::deque<Row> expected;
  int row_ready_pct = 80;
  int fetch_valid_pct = 80;
  bool pic_start_now = false;
  bool eng_clear_now = false;
  bool invalidate_now = false;
  // commands of unassigned buffers, their rows delivered and their error pulses
  uint64_t gray_done = 0;
  uint64_t gray_pulses = 0;
  uint64_t gray_total = 0;
  bool in_reset = false;
  uint64_t rows_out = 0;
  uint64_t transfers_out = 0;
  uint64_t commands_out = 0;
  uint64_t double_misses = 0;
  uint64_t double_same_way = 0;
  uint64_t double_replace_same_way = 0;
  uint64_t rows_checked_error = 0;
  uint64_t last_row_cycle = 0;
  bool fetch_valid_q = false;

  void tick() {
    auto* t = top.get();
    t->rst_n = !in_reset;
    t->pic_start = pic_start_now;
    t->eng_clear = eng_clear_now;
    t->invalidate = invalidate_now;
    t->dpb_valid = pic.assigned;
    t->width_mbs = pic.width_mbs;
    t->height_mbs = pic.height_mbs;
    t->interlaced = pic.interlaced;
    t->chroma_offset = pic.chroma_offset;
    for (int w = 0; w < (kMaxDpb * 40 + 31) / 32; w++) t->dpb_bases[w] = 0;
    for (int d = 0; d < kMaxDpb; d++) {
      for (int b = 0; b < 40; b++) {
        if ((pic.base[d] >> b) & 1) t->dpb_bases[(d * 40 + b) / 32] |= 1u << ((d * 40 + b) % 32);
      }
    }

    // fetch commands, held once offered
    bool offer = !to_send.empty() && !in_reset && (fetch_valid_q || pct(fetch_valid_pct));
    t->fetch_valid = offer;
    if (offer) {
      const Cmd& c = to_send.front();
      t->fetch_dpb = c.dpb;
      t->fetch_chroma = c.chroma;
      t->fetch_field = c.field;
      t->fetch_bottom = c.bottom;
      t->fetch_x = static_cast<uint16_t>(c.x);
      t->fetch_y = static_cast<uint16_t>(c.y);
      t->fetch_width = c.width;
      t->fetch_height = c.height;
    }
    t->row_ready = pct(row_ready_pct);
    t->req_ready = !mem.hold && pct(mem.ready_pct) && static_cast<int>(mem.bursts.size()) < mem.max_out;

    // response beat
    bool beat = false;
    if (!mem.bursts.empty() && mem.bursts.front().due <= cycle && !pct(mem.gap_pct) && !in_reset) {
      const Burst& b = mem.bursts.front();
      uint64_t addr = b.addr + 16ull * mem.beat;
      for (int w = 0; w < 4; w++) {
        uint32_t word = 0;
        for (int k = 0; k < 4; k++) word |= uint32_t(mem_byte(addr + 4 * w + k, b.epoch)) << (8 * k);
        t->rsp_data[w] = word;
      }
      Picture saved = pic;
      pic.epoch = b.epoch;
      t->rsp_error = row_has_error(addr);
      pic = saved;
      t->rsp_last = (mem.beat == b.beats - 1);
      beat = true;
    }
    t->rsp_valid = beat;

    t->clk = 0;
    t->eval();

    // two lookups of one cycle, both missing
    if (!in_reset && t->lookup_miss == 3) {
      bool same = (t->lookup_way & 3) == (t->lookup_way >> 2);
      double_misses++;
      double_same_way += same;
      double_replace_same_way += same && t->lookup_replace == 3;
    }

    // handshakes of this cycle
    if (!in_reset) {
      if (t->dpb_error) gray_pulses++;
      CHECK(expected.empty() || !t->idle, "idle with %zu rows still to deliver", expected.size());
      fetch_valid_q = offer && !t->fetch_ready;
      if (offer && t->fetch_ready) {
        if (std::getenv("MCF_TRACE")) {
          const Cmd& c = to_send.front();
          std::printf("%llu cmd dpb %d chroma %d field %d bottom %d x %d y %d w %d h %d\n", (unsigned long long)cycle, c.dpb,
                      c.chroma, c.field, c.bottom, c.x, c.y, c.width, c.height);
        }
        expect_rows(to_send.front(), expected);
        to_send.pop_front();
      }
      if (t->row_valid && t->row_ready) check_row();
      if (t->req_valid && t->req_ready) mem.accept(t->req_addr, t->req_len);
      if (beat) {
        if (++mem.beat == mem.bursts.front().beats) {
          mem.bursts.pop_front();
          mem.beat = 0;
        }
      }
      if (pic_start_now || eng_clear_now) expected.clear();
    }

    t->clk = 1;
    t->eval();
    cycle++;
  }

  // one transfer, the row at the front of the queue and, for a narrow command, the row below it
  void check_row() {
    auto* t = top.get();
    CHECK(!expected.empty(), "row without a command");
    const Cmd& c = expected.front().cmd;
    bool paired = (c.chroma ? 2 * c.width : c.width) <= kPairSamples;
    int count = (paired && !expected.front().last) ? 2 : 1;
    const uint8_t* planes[2] = {reinterpret_cast<const uint8_t*>(&t->row_pix[0]),
                                reinterpret_cast<const uint8_t*>(&t->row_pix_below[0])};
    bool last = false;
    bool error = false;
    for (int part = 0; part < count; part++) {
      const Row& e = expected.front();
      char what[180];
      std::snprintf(what, sizeof what,
                    "picture %dx%d interlaced %d: dpb %d chroma %d field %d bottom %d x %d y %d w %d h %d row %d",
                    pic.width_mbs, pic.height_mbs, pic.interlaced, c.dpb, c.chroma, c.field, c.bottom, c.x, c.y,
                    c.width, c.height, e.index);
      const uint8_t* got = planes[part];
      if (std::memcmp(got, e.pix, kRowSamples) != 0) {
        std::deque<Row> rows;
        Cmd probe = c;
        probe.y -= 40;
        probe.height = 24;
        for (int k = 0; k < 4; k++) {
          rows.clear();
          expect_rows(probe, rows);
          for (size_t i = 0; i < rows.size(); i++) {
            if (std::memcmp(rows[i].pix, got, c.chroma ? 2 * c.width : c.width) == 0)
              std::fprintf(stderr, "got matches row y %d\n", probe.y + static_cast<int>(i));
          }
          probe.y += 24;
        }
        for (int j = 0; j < kRowSamples; j++) std::fprintf(stderr, "%02x/%02x ", got[j], e.pix[j]);
        std::fprintf(stderr, "\n");
      }
      for (int j = 0; j < kRowSamples; j++) {
        CHECK(got[j] == e.pix[j], "row %llu sample %d is %02x, expected %02x (%s)", (unsigned long long)rows_out, j,
              got[j], e.pix[j], what);
      }
      last = e.last;
      error = error || e.error;
      if (e.last && !assigned(pic, c.dpb)) {
        gray_done++;
        gray_total++;
      }
      rows_checked_error += e.error;
      expected.pop_front();
      rows_out++;
    }
    if (count == 1) {
      for (int j = 0; j < kRowSamples; j++) {
        CHECK(planes[1][j] == 0, "transfer %llu carries a second row sample %d of %02x with none due",
              (unsigned long long)transfers_out, j, planes[1][j]);
      }
    }
    CHECK(t->row_last == last, "transfer %llu last %d, expected %d", (unsigned long long)transfers_out, t->row_last,
          last);
    CHECK(t->row_error == error, "transfer %llu error %d, expected %d", (unsigned long long)transfers_out,
          t->row_error, error);
    transfers_out++;
    if (last) commands_out++;
    last_row_cycle = cycle;
  }

  // everything sent has come back and the unit reports idle
  void drain(uint64_t limit = 400000) {
    uint64_t start = cycle;
    while (!to_send.empty() || !expected.empty() || !top->idle) {
      tick();
      CHECK(cycle - start < limit, "no progress: %zu commands to send, %zu rows expected, idle %d", to_send.size(),
            expected.size(), top->idle);
    }
    CHECK(mem.bursts.empty(), "idle with fills outstanding");
    CHECK(gray_pulses == gray_done, "%llu error pulses for %llu commands of unassigned buffers",
          (unsigned long long)gray_pulses, (unsigned long long)gray_done);
  }

  void reset(int cycles) {
    in_reset = true;
    for (int i = 0; i < cycles; i++) tick();
    in_reset = false;
    mem.reset();
    expected.clear();
    fetch_valid_q = false;
    gray_done = 0;
    gray_pulses = 0;
  }

  // As hv_cmd does, the lines are invalidated a few cycles before an idle picture start. A start
  // that cuts a picture short invalidates in the same cycle.
  void start_picture() {
    bool busy = !top->idle || !expected.empty();
    if (!busy) {
      invalidate_now = true;
      tick();
      invalidate_now = false;
      for (int i = rnd(4); i > 0; i--) tick();
    }
    invalidate_now = busy;
    pic_start_now = true;
    tick();
    pic_start_now = false;
    invalidate_now = false;
    gray_done = 0;
    gray_pulses = 0;
  }
};

// a new picture with its own buffers
void new_picture(Bench& bench, int width_mbs, int height_mbs, bool interlaced, int num_dpb, int error_permille,
                 int holes = 0) {
  prev_pic = pic;
  pic.width_mbs = width_mbs;
  pic.height_mbs = height_mbs;
  pic.interlaced = interlaced;
  pic.num_dpb = num_dpb;
  pic.error_permille = error_permille;
  pic.epoch++;
  int stream_w = width_mbs + rnd(3);
  int stream_h = height_mbs + rnd(3);
  uint64_t n = uint64_t(stream_w) * stream_h;
  pic.chroma_offset = 256 * n;
  uint64_t bytes = 640 * n + 512ull * stream_w;
  uint64_t addr = (uint64_t(rnd(1 << 20)) << 12) | (uint64_t(rnd(16)) << 8);
  for (int d = 0; d < kMaxDpb; d++) {
    pic.base[d] = addr;
    addr += (bytes + 255) / 256 * 256 + 256ull * rnd(4);
  }
  // reverse the order now and then so a buffer index names another address
  if (pct(50)) std::reverse(pic.base, pic.base + num_dpb);
  pic.assigned = (num_dpb >= 32) ? ~0u : (1u << num_dpb) - 1;
  for (int h = 0; h < holes; h++) pic.assigned &= ~(1u << rnd(num_dpb));
  bench.start_picture();
}

// random commands over every edge, set and buffer
struct Mix {
  int cursor_x = 0, cursor_y = 0;
  std::vector<Cmd> recent;

  int unassigned_pct = 0;

  Cmd make() {
    Cmd c;
    c.dpb = rnd(pic.num_dpb);
    if (pct(unassigned_pct)) {
      do {
        c.dpb = rnd(kDpbIndexes);
      } while (assigned(pic, c.dpb));
    }
    c.chroma = pct(30);
    // blocks of 4 to 21 with their margins, and now and then the largest rectangle allowed
    int largest = pct(10) ? 24 : 21;
    c.width = c.chroma ? rnd_range(2, 12) : rnd_range(4, largest);
    c.height = c.chroma ? rnd_range(2, 12) : rnd_range(4, largest);
    if (pct(pic.interlaced ? 50 : 30)) {
      c.field = true;
      c.bottom = pct(50);
    }
    int scale = c.chroma ? 8 : 16;
    int plane_w = scale * pic.width_mbs;
    int plane_h = scale * pic.height_mbs;
    int kind = rnd(100);
    if (kind < 15 && !recent.empty()) {
      c = recent[rnd(static_cast<int>(recent.size()))];
      c.dpb %= pic.num_dpb;
      if (pct(50)) {
        c.x += rnd_range(-3, 3);
        c.y += rnd_range(-3, 3);
      }
    } else if (kind < 27) {
      // far outside one or two edges
      int far = rnd_range(1, 30000);
      switch (rnd(8)) {
        case 0: c.x = -far; c.y = rnd(plane_h); break;
        case 1: c.x = std::min(32000, plane_w + far); c.y = rnd(plane_h); break;
        case 2: c.y = -far; c.x = rnd(plane_w); break;
        case 3: c.y = std::min(32000, plane_h + far); c.x = rnd(plane_w); break;
        case 4: c.x = -far; c.y = -rnd_range(1, 30000); break;
        case 5: c.x = std::min(32000, plane_w + far); c.y = std::min(32000, plane_h + rnd(30000)); break;
        case 6: c.x = -32768; c.y = 32767 - 24; break;
        default: c.x = plane_w - rnd(c.width); c.y = plane_h - rnd(c.height); break;
      }
    } else if (kind < 42) {
      // the same sets through other buffers, rows and columns
      int col = (cursor_x / scale) % 4 + 4 * rnd(std::max(1, pic.width_mbs / 4));
      int line = rnd(4) + 16 * rnd(std::max(1, pic.height_mbs / 4));
      c.x = col * scale + rnd(scale);
      c.y = line * 4 % std::max(1, plane_h);
    } else {
      if (pct(10)) {
        cursor_x = rnd(plane_w);
        cursor_y = rnd(plane_h);
      }
      cursor_x = (cursor_x + rnd_range(0, 16)) % std::max(1, plane_w);
      c.x = cursor_x + rnd_range(-12, 12);
      c.y = cursor_y + rnd_range(-12, 12);
    }
    c.x = clamp(c.x, -32768, 32767 - 24);
    c.y = clamp(c.y, -32768, 32767 - 24);
    recent.push_back(c);
    if (recent.size() > 8) recent.erase(recent.begin());
    return c;
  }
};

void run_random(Bench& bench, int pictures) {
  Mix mix;
  mix.unassigned_pct = 3;
  for (int p = 0; p < pictures; p++) {
    bool small = pct(50);
    int w = small ? rnd_range(3, 8) : rnd_range(3, 80);
    int h = small ? rnd_range(3, 8) : rnd_range(3, 45);
    bool interlaced = pct(35);
    if (interlaced) h += h % 2;
    new_picture(bench, w, h, interlaced, rnd_range(1, kMaxDpb), pct(50) ? 0 : rnd_range(1, 30),
                pct(25) ? rnd_range(1, 2) : 0);
    bench.mem.lat_min = 1;
    bench.mem.lat_max = pct(50) ? 300 : 40;
    bench.mem.ready_pct = rnd_range(30, 100);
    bench.mem.gap_pct = rnd(40);
    bench.row_ready_pct = rnd_range(20, 100);
    bench.fetch_valid_pct = rnd_range(20, 100);
    int count = rnd_range(200, 1500);
    for (int i = 0; i < count; i++) bench.to_send.push_back(mix.make());
    // a third of the pictures end with fills outstanding
    if (pct(33)) {
      uint64_t stop = cycle + rnd_range(50, 3000);
      while (cycle < stop && !(bench.to_send.empty() && bench.expected.empty())) bench.tick();
      while (bench.mem.bursts.empty() && !(bench.to_send.empty() && bench.expected.empty())) bench.tick();
      bench.to_send.clear();
      bench.start_picture();
      continue;
    }
    bench.drain();
  }
  bench.to_send.clear();
}

// Buffers reassigned between pictures with the invalidate strobe alone: every line must be
// fetched again and carry the new contents, while the same commands without it hit.
void run_reassign(Bench& bench) {
  new_picture(bench, 20, 12, pct(50), 4, 0);
  bench.row_ready_pct = 100;
  bench.fetch_valid_pct = 100;
  bench.mem.ready_pct = 100;
  bench.mem.gap_pct = 0;
  std::vector<Cmd> cmds;
  for (int i = 0; i < 8; i++) {
    Cmd c;
    c.dpb = i % 4;
    c.chroma = (i % 3) == 2;
    c.x = (c.chroma ? 8 : 16) * (1 + 2 * (i % 4));
    c.y = (c.chroma ? 8 : 16) * (1 + i / 4);
    c.width = c.chroma ? 8 : 16;
    c.height = c.chroma ? 8 : 16;
    cmds.push_back(c);
  }
  for (int round = 0; round < 4; round++) {
    uint64_t fills = bench.mem.count;
    for (const Cmd& c : cmds) bench.to_send.push_back(c);
    bench.drain();
    uint64_t first = bench.mem.count - fills;
    fills = bench.mem.count;
    for (const Cmd& c : cmds) bench.to_send.push_back(c);
    bench.drain();
    CHECK(first > 0 && bench.mem.count == fills, "round %d: %llu fills, then %llu for the same commands", round,
          (unsigned long long)first, (unsigned long long)(bench.mem.count - fills));

    // new contents, and every other round the buffers trade addresses
    pic.epoch++;
    if (round % 2) std::rotate(pic.base, pic.base + 1, pic.base + pic.num_dpb);
    bench.invalidate_now = true;
    bench.tick();
    bench.invalidate_now = false;
  }
  std::printf("reassign: 4 rounds of the same commands over invalidated buffers\n");
}

// the engine clear follows a drain of the memory client
void run_engine_clear(Bench& bench) {
  Mix mix;
  for (int i = 0; i < 300; i++) bench.to_send.push_back(mix.make());
  uint64_t stop = cycle + rnd_range(100, 2000);
  while (cycle < stop) bench.tick();
  bench.mem.hold = true;
  while (!bench.mem.bursts.empty()) bench.tick();
  bench.to_send.clear();
  bench.eng_clear_now = true;
  bench.tick();
  bench.eng_clear_now = false;
  bench.mem.hold = false;
  CHECK(bench.top->bytes_read == 0 && bench.top->bursts == 0, "counters kept over the engine clear");
  bench.mem.bytes = 0;
  bench.mem.count = 0;
  new_picture(bench, rnd_range(3, 20), rnd_range(3, 20), false, rnd_range(1, kMaxDpb), 0);
  for (int i = 0; i < 300; i++) bench.to_send.push_back(mix.make());
  bench.drain();
}

void run_reset(Bench& bench) {
  Mix mix;
  for (int i = 0; i < 400; i++) bench.to_send.push_back(mix.make());
  uint64_t stop = cycle + rnd_range(100, 3000);
  while (cycle < stop) bench.tick();
  bench.to_send.clear();
  bench.reset(rnd_range(1, 6));
  bench.mem.bytes = 0;
  bench.mem.count = 0;
  // a command in the first cycle after reset
  bench.fetch_valid_pct = 100;
  for (int i = 0; i < 300; i++) bench.to_send.push_back(mix.make());
  bench.drain();
}

// Tall rectangles of a few buffers that share their sets, with rows taken slowly so lines stay
// pinned: the two lines of a step often miss together, and often into the same way of their sets.
void run_pair_misses(Bench& bench, int pictures) {
  uint64_t misses_before = bench.double_misses;
  uint64_t replaces_before = bench.double_replace_same_way;
  uint64_t same_before = bench.double_same_way;
  for (int p = 0; p < pictures; p++) {
    new_picture(bench, rnd_range(8, 24), rnd_range(8, 16), pct(30), kMaxDpb, pct(50) ? 0 : 20);
    bench.mem.lat_min = 1;
    bench.mem.lat_max = 300;
    bench.mem.ready_pct = rnd_range(50, 100);
    bench.mem.gap_pct = rnd(30);
    bench.row_ready_pct = rnd_range(10, 40);
    bench.fetch_valid_pct = 100;
    const int buffers[] = {0, 8, 16, 1, 9};
    for (int i = 0; i < 600; i++) {
      Cmd c;
      c.dpb = buffers[rnd(5)];
      c.chroma = pct(25);
      int scale = c.chroma ? 8 : 16;
      int tall = c.chroma ? 12 : 24;
      c.width = rnd_range(tall - 6, tall);
      c.height = rnd_range(tall - 4, tall);
      if (pct(50)) {
        c.field = true;
        c.bottom = pct(50);
      }
      c.x = 4 * scale * rnd(std::max(1, pic.width_mbs / 4)) + rnd(scale);
      c.y = 4 * scale * rnd(std::max(1, pic.height_mbs / 4)) + rnd(8);
      bench.to_send.push_back(c);
    }
    if (pct(25)) {
      uint64_t stop = cycle + rnd_range(500, 5000);
      while (cycle < stop && !(bench.to_send.empty() && bench.expected.empty())) bench.tick();
      bench.to_send.clear();
      bench.start_picture();
      continue;
    }
    bench.drain(2000000);
  }
  uint64_t misses = bench.double_misses - misses_before;
  uint64_t same = bench.double_same_way - same_before;
  uint64_t replaces = bench.double_replace_same_way - replaces_before;
  std::printf("pair misses: %llu steps with two misses, %llu into the same way, %llu replacing two lines of one "
              "way\n",
              (unsigned long long)misses, (unsigned long long)same, (unsigned long long)replaces);
  CHECK(misses >= 1000, "only %llu steps with two misses", (unsigned long long)misses);
  CHECK(replaces >= 20, "only %llu steps replacing two lines of the same way", (unsigned long long)replaces);
}

// Field commands in pictures without field-separated macroblocks, as MPEG-2 field prediction in a
// frame picture of a stream opened without S_CFG.INTERLACED sends them. The rectangles crowd the
// picture edges, and half of them are narrow enough to send two rows per transfer.
void run_weave(Bench& bench, int pictures) {
  uint64_t total = 0, bottom = 0, chroma = 0, paired = 0, above = 0, below = 0;
  for (int p = 0; p < pictures; p++) {
    bool small = pct(50);
    int w = small ? rnd_range(3, 8) : rnd_range(3, 40);
    int h = small ? rnd_range(3, 8) : rnd_range(3, 30);
    new_picture(bench, w, h, false, rnd_range(1, kMaxDpb), pct(50) ? 0 : rnd_range(1, 30));
    bench.mem.lat_min = 1;
    bench.mem.lat_max = pct(50) ? 300 : 40;
    bench.mem.ready_pct = rnd_range(30, 100);
    bench.mem.gap_pct = rnd(40);
    bench.row_ready_pct = rnd_range(20, 100);
    bench.fetch_valid_pct = rnd_range(20, 100);
    int count = rnd_range(300, 1000);
    for (int i = 0; i < count; i++) {
      Cmd c;
      c.dpb = rnd(pic.num_dpb);
      c.chroma = pct(35);
      c.field = true;
      c.bottom = pct(50);
      bool narrow = pct(50);
      int pair_limit = c.chroma ? kPairSamples / 2 : kPairSamples;
      int widest = c.chroma ? 12 : 24;
      c.width = narrow ? rnd_range(c.chroma ? 2 : 4, pair_limit) : rnd_range(pair_limit + 1, widest);
      c.height = c.chroma ? rnd_range(2, 12) : rnd_range(4, 24);
      int plane_w = (c.chroma ? 8 : 16) * pic.width_mbs;
      int field_h = (c.chroma ? 4 : 8) * pic.height_mbs;
      switch (rnd(10)) {
        case 0: case 1: case 2: c.y = rnd_range(-c.height - 3, 3); break;
        case 3: case 4: case 5: c.y = rnd_range(field_h - c.height - 3, field_h + 3); break;
        case 6: c.y = pct(50) ? -rnd_range(1, 30000) : field_h + rnd(30000); break;
        default: c.y = rnd_range(-4, field_h); break;
      }
      switch (rnd(4)) {
        case 0: c.x = rnd_range(-c.width - 3, 3); break;
        case 1: c.x = rnd_range(plane_w - c.width - 3, plane_w + 3); break;
        default: c.x = rnd_range(-4, plane_w); break;
      }
      c.y = clamp(c.y, -32768, 32767 - 24);
      total++;
      bottom += c.bottom;
      chroma += c.chroma;
      paired += narrow && c.height > 1;
      above += c.y < 0;
      below += c.y + c.height > field_h;
      bench.to_send.push_back(c);
    }
    if (pct(20)) {
      uint64_t stop = cycle + rnd_range(50, 3000);
      while (cycle < stop && !(bench.to_send.empty() && bench.expected.empty())) bench.tick();
      bench.to_send.clear();
      bench.start_picture();
      continue;
    }
    bench.drain();
  }
  std::printf("weave: %llu field commands in frame-ordered pictures, %llu bottom, %llu chroma, %llu paired, %llu "
              "above and %llu below the field\n",
              (unsigned long long)total, (unsigned long long)bottom, (unsigned long long)chroma,
              (unsigned long long)paired, (unsigned long long)above, (unsigned long long)below);
  CHECK(bottom >= total / 4 && total - bottom >= total / 4, "%llu of %llu commands of the bottom field",
        (unsigned long long)bottom, (unsigned long long)total);
  CHECK(chroma >= total / 5 && paired >= total / 4 && above >= total / 5 && below >= total / 5,
        "too few chroma, paired or clamped field commands");
}

// Field commands in a 4x3 picture stored in frame order, each with rows worked out by hand from
// the storage format: field row j of parity p is frame row 2j + p, slot (2j + p) % 16 of
// macroblock row (2j + p) / 16 for luma, and % 8 and / 8 for chroma.
void run_weave_directed(Bench& bench) {
  new_picture(bench, 4, 3, false, 2, 0);
  bench.row_ready_pct = 100;
  bench.fetch_valid_pct = 100;
  bench.mem.ready_pct = 100;
  bench.mem.gap_pct = 0;
  bench.mem.lat_min = 1;
  bench.mem.lat_max = 40;
  struct Probe {
    int row;
    int mb;
    int slot;
    int byte;
  };
  struct Case {
    Cmd cmd;
    std::vector<Probe> probes;
  };
  auto make = [](bool chroma, bool bottom, int x, int y, int width, int height) {
    Cmd c;
    c.dpb = 1;
    c.chroma = chroma;
    c.field = true;
    c.bottom = bottom;
    c.x = x;
    c.y = y;
    c.width = width;
    c.height = height;
    return c;
  };
  const std::vector<Case> cases = {
      // top field of macroblock column 1, as a field prediction without a vertical phase
      {make(false, false, 16, 0, 16, 8), {{0, 1, 0, 0}, {3, 1, 6, 0}, {7, 1, 14, 0}}},
      // bottom field with a half-sample margin, over three macroblock rows
      {make(false, true, 16, 4, 21, 13), {{0, 1, 9, 0}, {4, 5, 1, 0}, {12, 9, 1, 0}}},
      // paired rows clamped at the last bottom field row (frame row 47)
      {make(false, true, 40, 20, 9, 9), {{0, 10, 9, 8}, {3, 10, 15, 8}, {4, 10, 15, 8}, {8, 10, 15, 8}}},
      // paired rows clamped at the first top field row
      {make(false, false, 60, -3, 8, 6), {{0, 3, 0, 12}, {3, 3, 0, 12}, {5, 3, 4, 12}}},
      // chroma top field over two chroma macroblock rows
      {make(true, false, 8, 2, 8, 5), {{0, 1, 4, 0}, {2, 5, 0, 0}, {4, 5, 4, 0}}},
      // paired chroma rows clamped at the last bottom field row (frame row 23)
      {make(true, true, 0, 9, 5, 5), {{0, 8, 3, 0}, {2, 8, 7, 0}, {4, 8, 7, 0}}},
      // paired chroma rows clamped at the top left corner
      {make(true, true, -1, -2, 3, 3), {{0, 0, 1, 0}, {2, 0, 1, 0}}},
  };
  for (const Case& k : cases) {
    std::deque<Row> rows;
    expect_rows(k.cmd, rows);
    for (const Probe& probe : k.probes) {
      uint64_t plane = pic.base[k.cmd.dpb] + (k.cmd.chroma ? pic.chroma_offset : 0);
      uint64_t addr = plane + (k.cmd.chroma ? 128 : 256) * uint64_t(probe.mb) + 16 * probe.slot + probe.byte;
      CHECK(rows[probe.row].pix[0] == mem_byte(addr, pic.epoch),
            "model row %d of field command y %d is not macroblock %d slot %d", probe.row, k.cmd.y, probe.mb,
            probe.slot);
    }
  }

  // the first case alone reads only the macroblock that holds its rows, and at least its eight rows
  std::vector<Burst> log;
  bench.mem.log = &log;
  uint64_t bytes_before = bench.mem.bytes;
  bench.to_send.push_back(cases[0].cmd);
  bench.drain();
  bench.mem.log = nullptr;
  uint64_t mb = pic.base[1] + 256;
  for (const Burst& b : log) {
    CHECK(b.addr >= mb && b.addr + 16ull * b.beats <= mb + 256, "fill at %llx of %d beats outside macroblock 1",
          (unsigned long long)b.addr, b.beats);
  }
  uint64_t bytes = bench.mem.bytes - bytes_before;
  CHECK(bytes >= 128 && bytes <= 256, "%llu bytes read for the eight top field rows of one macroblock",
        (unsigned long long)bytes);

  for (const Case& k : cases) bench.to_send.push_back(k.cmd);
  bench.drain();
  std::printf("weave directed: %zu field commands in a 4x3 frame-ordered picture, %llu bytes in %zu bursts for the "
              "first\n",
              cases.size(), (unsigned long long)bytes, log.size());
}

// transfers and rows per cycle while every line hits, partitions of 16, 8 and 4 with their margins,
// as frame rows or as bottom field rows of a frame-ordered picture
void run_hit_rate(Bench& bench, int width, int height, double min_transfers_per_cycle, double min_rows_per_cycle,
                  bool field = false) {
  new_picture(bench, 80, 45, false, 2, 0);
  bench.row_ready_pct = 100;
  bench.fetch_valid_pct = 100;
  bench.mem.ready_pct = 100;
  bench.mem.gap_pct = 0;
  Cmd c;
  c.dpb = 1;
  c.x = 37;
  c.y = 21;
  c.width = width;
  c.height = height;
  c.field = field;
  c.bottom = field;
  bench.to_send.push_back(c);
  bench.drain();
  const int blocks = 64;
  for (int i = 0; i < blocks; i++) bench.to_send.push_back(c);
  uint64_t rows_before = bench.rows_out;
  uint64_t transfers_before = bench.transfers_out;
  uint64_t start = cycle;
  while (bench.rows_out == rows_before) bench.tick();
  uint64_t first = bench.last_row_cycle;
  uint64_t first_rows = bench.rows_out - rows_before;
  bench.drain();
  uint64_t rows = bench.rows_out - rows_before;
  uint64_t transfers = bench.transfers_out - transfers_before;
  double cycles = double(bench.last_row_cycle - first);
  double transfer_rate = double(transfers - 1) / cycles;
  double row_rate = double(rows - first_rows) / cycles;
  std::printf("hit %dx%d%s: %.3f transfers and %.3f rows per cycle (%llu rows, first row %llu cycles after the "
              "first command)\n",
              width, height, field ? " field" : "", transfer_rate, row_rate, (unsigned long long)rows,
              (unsigned long long)(first - start));
  CHECK(transfer_rate >= min_transfers_per_cycle, "hits give %.3f transfers per cycle, %.2f needed", transfer_rate,
        min_transfers_per_cycle);
  CHECK(row_rate >= min_rows_per_cycle, "hits give %.3f rows per cycle, %.2f needed", row_rate, min_rows_per_cycle);
}

// Bi-predicted macroblock of sixteen 4x4 partitions with every phase fractional, each partition and list
// with its own vector, so hv_mvp sends 16 commands of a 9x9 luma and a 3x3 chroma fetch per list.
// The vectors make every luma rectangle span two line columns and every chroma one two columns and
// two line rows. Returns the cycles per macroblock between the last rows of the first and last copy.
double run_mb_rate(Bench& bench, int copies, double max_cycles) {
  new_picture(bench, 80, 45, false, 2, 0);
  bench.row_ready_pct = 100;
  bench.fetch_valid_pct = 100;
  bench.mem.ready_pct = 100;
  bench.mem.gap_pct = 0;
  const int mb_x = 21, mb_y = 11;
  std::vector<Cmd> mb;
  for (int blk = 0; blk < 16; blk++) {
    int bx = mb_x * 16 + ((blk >> 2) & 1) * 8 + (blk & 1) * 4;
    int by = mb_y * 16 + ((blk >> 3) & 1) * 8 + ((blk >> 1) & 1) * 4;
    for (int list = 0; list < 2; list++) {
      Cmd l, ch;
      for (;;) {
        int mvx = rnd_range(-32, 32), mvy = rnd_range(-32, 32);
        if ((mvx & 3) == 0 || (mvy & 3) == 0 || (mvx & 7) == 0 || (mvy & 7) == 0) continue;
        l.dpb = list;
        l.x = bx + (mvx >> 2) - 2;
        l.y = by + (mvy >> 2) - 2;
        l.width = 9;
        l.height = 9;
        ch = l;
        ch.chroma = true;
        ch.x = bx / 2 + (mvx >> 3);
        ch.y = by / 2 + (mvy >> 3);
        ch.width = 3;
        ch.height = 3;
        if (l.x % 16 >= 8 && ch.x % 8 >= 6 && ch.y % 4 >= 2) break;
      }
      mb.push_back(l);
      mb.push_back(ch);
    }
  }
  for (const Cmd& c : mb) bench.to_send.push_back(c);
  bench.drain();

  uint64_t bursts_before = bench.mem.count;
  uint64_t commands_before = bench.commands_out;
  for (int i = 0; i < copies; i++) {
    for (const Cmd& c : mb) bench.to_send.push_back(c);
  }
  uint64_t first_done = 0;
  uint64_t last_done = 0;
  while (!bench.to_send.empty() || !bench.expected.empty() || !bench.top->idle) {
    uint64_t commands = bench.commands_out;
    bench.tick();
    if (bench.commands_out != commands && (bench.commands_out - commands_before) % mb.size() == 0) {
      if (first_done == 0) first_done = cycle;
      last_done = cycle;
    }
    CHECK(cycle - first_done < 100000 || first_done == 0, "macroblocks stopped");
  }
  CHECK(bench.mem.count == bursts_before, "%llu fills in a macroblock that should hit in every line",
        (unsigned long long)(bench.mem.count - bursts_before));
  double per_mb = double(last_done - first_done) / double(copies - 1);
  std::printf("hit bi-predicted 16 x 4x4: %zu fetches, %.1f cycles per macroblock\n", mb.size(), per_mb);
  CHECK(per_mb <= max_cycles, "bi-predicted 16 x 4x4 takes %.1f cycles per macroblock, at most %.0f allowed", per_mb,
        max_cycles);
  return per_mb;
}

// 720p stream of 16x16 and 8x8 blocks with small vectors, one or two lists.
// The mixed stream draws the reference and vector of every partition afresh,
// the uniform one moves the whole picture by one vector.
void run_perf(Bench& bench, uint32_t seed_tag, bool mixed, bool simple = false) {
  new_picture(bench, 80, 45, false, 4, 0);
  bench.row_ready_pct = 100;
  bench.fetch_valid_pct = 100;
  bench.mem.lat_min = 60;
  bench.mem.lat_max = 300;
  bench.mem.ready_pct = 100;
  bench.mem.gap_pct = 10;
  uint64_t bytes0 = bench.top->bytes_read;
  uint64_t bursts0 = bench.top->bursts;
  uint64_t start = cycle;
  uint64_t requested = 0;
  int gx = rnd_range(-24, 24), gy = rnd_range(-12, 12);
  int mbs = 0;
  std::unordered_set<uint64_t> picture_rows, mb_row_rows;
  uint64_t mb_row_bytes = 0;
  touched_picture = &picture_rows;
  touched_mb_row = &mb_row_rows;
  for (int my = 0; my < pic.height_mbs; my++) {
    mb_row_bytes += 16 * mb_row_rows.size();
    mb_row_rows.clear();
    for (int mx = 0; mx < pic.width_mbs; mx++) {
      bool split = simple ? false : pct(40);
      bool bi = simple ? false : pct(50);
      int parts = split ? 4 : 1;
      int size = split ? 8 : 16;
      int mb_ref[2] = {pct(80) || simple ? 0 : 1, pct(80) || simple ? 2 : 3};
      int mb_mvx[2] = {4 * gx + rnd_range(-8, 8), 4 * gx + rnd_range(-8, 8)};
      int mb_mvy[2] = {4 * gy + rnd_range(-8, 8), 4 * gy + rnd_range(-8, 8)};
      for (int part = 0; part < parts; part++) {
        int bx = mx * 16 + (part % 2) * 8;
        int by = my * 16 + (part / 2) * 8;
        for (int list = 0; list < (bi ? 2 : 1); list++) {
          int mvx = mixed ? 4 * gx + rnd_range(-16, 16) : mb_mvx[list] + rnd_range(-4, 4);
          int mvy = mixed ? 4 * gy + rnd_range(-16, 16) : mb_mvy[list] + rnd_range(-4, 4);
          if (simple) {
            mvx = 4 * gx + 1;
            mvy = 4 * gy + 1;
          }
          Cmd l;
          l.dpb = mixed ? (list == 0 ? rnd(2) : 2 + rnd(2)) : mb_ref[list];
          bool fx = (mvx & 3) != 0, fy = (mvy & 3) != 0;
          l.x = bx + (mvx >> 2) - (fx ? 2 : 0);
          l.y = by + (mvy >> 2) - (fy ? 2 : 0);
          l.width = size + (fx ? 5 : 0);
          l.height = size + (fy ? 5 : 0);
          Cmd ch = l;
          ch.chroma = true;
          bool cfx = (mvx & 7) != 0, cfy = (mvy & 7) != 0;
          ch.x = bx / 2 + (mvx >> 3);
          ch.y = by / 2 + (mvy >> 3);
          ch.width = size / 2 + (cfx ? 1 : 0);
          ch.height = size / 2 + (cfy ? 1 : 0);
          bench.to_send.push_back(l);
          bench.to_send.push_back(ch);
          requested += l.width * l.height + 2 * ch.width * ch.height;
        }
      }
      mbs++;
      if (bench.to_send.size() > 256) {
        while (bench.to_send.size() > 64) bench.tick();
      }
    }
  }
  bench.drain(4000000);
  mb_row_bytes += 16 * mb_row_rows.size();
  touched_picture = nullptr;
  touched_mb_row = nullptr;
  uint64_t bytes = bench.top->bytes_read - bytes0;
  uint64_t bursts = bench.top->bursts - bursts0;
  double per_pixel = double(bytes) / (256.0 * mbs);
  double per_sample = double(bytes) / double(requested);
  double beats = double(bytes) / 16.0 / double(bursts);
  double cycles = double(cycle - start) / mbs;
  std::printf("perf seed %u, %s stream: 1280x720, %d macroblocks, %llu bytes in %llu bursts\n", seed_tag,
              simple ? "uniform" : (mixed ? "mixed" : "realistic"), mbs,
              (unsigned long long)bytes, (unsigned long long)bursts);
  std::printf("perf bytes per output luma pixel %.3f, bytes per requested sample %.3f, mean burst %.2f beats, "
              "%.1f cycles per macroblock\n",
              per_pixel, per_sample, beats, cycles);
  std::printf("perf bound: every stored row named once per picture %.3f, once per macroblock row %.3f bytes per pixel\n",
              16.0 * picture_rows.size() / (256.0 * mbs), double(mb_row_bytes) / (256.0 * mbs));
}

// 720p frame picture of MPEG-2 field predictions: every macroblock takes its top and bottom lines from
// a field of its own choice per list, with half-sample vectors in field units. The same commands read
// a frame-ordered picture or one of field-separated macroblocks.
void run_perf_field(Bench& bench, uint32_t seed_tag, bool interlaced) {
  new_picture(bench, 80, 45, interlaced, 4, 0);
  bench.row_ready_pct = 100;
  bench.fetch_valid_pct = 100;
  bench.mem.lat_min = 60;
  bench.mem.lat_max = 300;
  bench.mem.ready_pct = 100;
  bench.mem.gap_pct = 10;
  uint64_t bytes0 = bench.top->bytes_read;
  uint64_t bursts0 = bench.top->bursts;
  uint64_t start = cycle;
  int gx = rnd_range(-24, 24), gy = rnd_range(-6, 6);
  int mbs = 0;
  for (int my = 0; my < pic.height_mbs; my++) {
    for (int mx = 0; mx < pic.width_mbs; mx++) {
      bool bi = pct(50);
      for (int list = 0; list < (bi ? 2 : 1); list++) {
        for (int lines = 0; lines < 2; lines++) {
          int vx = 2 * gx + rnd_range(-4, 4);
          int vy = 2 * gy + rnd_range(-4, 4);
          Cmd l;
          l.dpb = list == 0 ? 0 : 2;
          l.field = true;
          l.bottom = pct(50);
          l.x = mx * 16 + (vx >> 1) - ((vx & 1) ? 2 : 0);
          l.y = my * 8 + (vy >> 1) - ((vy & 1) ? 2 : 0);
          l.width = 16 + ((vx & 1) ? 5 : 0);
          l.height = 8 + ((vy & 1) ? 5 : 0);
          int cvx = vx / 2, cvy = vy / 2;
          Cmd ch = l;
          ch.chroma = true;
          ch.x = mx * 8 + (cvx >> 1);
          ch.y = my * 4 + (cvy >> 1);
          ch.width = 8 + (cvx & 1);
          ch.height = 4 + (cvy & 1);
          bench.to_send.push_back(l);
          bench.to_send.push_back(ch);
        }
      }
      mbs++;
      if (bench.to_send.size() > 256) {
        while (bench.to_send.size() > 64) bench.tick();
      }
    }
  }
  bench.drain(4000000);
  uint64_t bytes = bench.top->bytes_read - bytes0;
  uint64_t bursts = bench.top->bursts - bursts0;
  std::printf("perf seed %u, field prediction stream, %s macroblocks: 1280x720, %d macroblocks, %llu bytes in %llu "
              "bursts\n",
              seed_tag, interlaced ? "field-separated" : "frame-ordered", mbs, (unsigned long long)bytes,
              (unsigned long long)bursts);
  std::printf("perf bytes per output luma pixel %.3f, mean burst %.2f beats, %.1f cycles per macroblock\n",
              double(bytes) / (256.0 * mbs), double(bytes) / 16.0 / double(bursts), double(cycle - start) / mbs);
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  uint64_t seed = 1;
  const char* arg = ctx->commandArgsPlusMatch("seed=");
  if (arg && *arg) seed = std::strtoull(arg + 6, nullptr, 0);
  const char* mode_arg = ctx->commandArgsPlusMatch("perf=");
  int perf = (mode_arg && *mode_arg) ? std::atoi(mode_arg + 6) : 0;
  rng.seed(seed);

  Bench bench(ctx.get());
  const char* limit_arg = ctx->commandArgsPlusMatch("max_fills=");
  if (limit_arg && *limit_arg) bench.mem.max_out = std::atoi(limit_arg + 11);
  pic.width_mbs = 3;
  pic.height_mbs = 3;
  bench.reset(4);

  if (perf >= 4) {
    run_perf_field(bench, static_cast<uint32_t>(seed), perf == 5);
  } else if (perf) {
    run_perf(bench, static_cast<uint32_t>(seed), perf == 2, perf == 3);
  } else {
    run_random(bench, 12);
    run_reset(bench);
    run_random(bench, 4);
    run_engine_clear(bench);
    run_reassign(bench);
    run_pair_misses(bench, 6);
    run_weave_directed(bench);
    run_weave(bench, 8);
    // an 8x8 partition predicts eight luma samples per cycle when its 13 rows arrive in 8 cycles
    run_hit_rate(bench, 21, 21, 0.99, 0.99);
    run_hit_rate(bench, 13, 13, 0.99, 13.0 / 8.0);
    run_hit_rate(bench, 9, 9, 0.99, 9.0 / 6.0);
    // field rows of a frame-ordered picture: paired rows share a RAM and take two cycles
    run_hit_rate(bench, 21, 13, 0.99, 0.99, true);
    run_hit_rate(bench, 13, 13, 0.5, 0.99, true);
    run_hit_rate(bench, 9, 9, 0.5, 0.99, true);
    run_mb_rate(bench, 16, 300.0);
    run_random(bench, 4);
    CHECK(bench.top->bytes_read == bench.mem.bytes, "byte counter %u, memory saw %llu", bench.top->bytes_read,
          (unsigned long long)bench.mem.bytes);
    CHECK(bench.top->bursts == bench.mem.count, "burst counter %u, memory saw %llu", bench.top->bursts,
          (unsigned long long)bench.mem.count);
  }
  bench.top->final();
  std::printf("PASS seed %llu: %llu rows checked (%llu with the error flag), %llu commands of unassigned buffers, "
              "%llu cycles\n",
              (unsigned long long)seed, (unsigned long long)bench.rows_out,
              (unsigned long long)bench.rows_checked_error, (unsigned long long)bench.gray_total,
              (unsigned long long)cycle);
  return 0;
}
