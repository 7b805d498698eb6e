#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <iterator>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_mcu_top.h"
#include "hv_jpeg.h"
#include "verilated.h"

namespace {

namespace jp = hv::jpeg;

constexpr int kTableWords = 128;
constexpr int kKindConceal = 8;
constexpr int kKindIntraDct = 9;
constexpr int kCoefBlkCb = 19;
constexpr int kCoefBlkCr = 23;
constexpr int kSliceNumMask = (1 << 17) - 1;
constexpr int kChromaMono = 0;
constexpr int kChroma420 = 1;
constexpr int kChroma422 = 2;
constexpr int kChroma444 = 3;
constexpr int kStdJpeg = 3;
constexpr uint64_t kDataBase = 0x12340000ull;

std::mt19937_64 rng;

int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }

struct Traffic {
  int latency_min = 2;
  int latency_max = 6;
  double rsp_gap = 0.0;
  double req_ready = 1.0;
  double coef_ready = 1.0;
  double mb_ready = 1.0;
};

// one coefficient block as the link carries it
struct Quad {
  int blk = 0;
  std::array<int16_t, 16> coef{};
  bool operator==(const Quad& other) const { return blk == other.blk && coef == other.coef; }
};

struct Expected {
  int kind = kKindIntraDct;
  int interval = 0;
  uint32_t sent = 0;
  std::vector<Quad> quads;
};

// quadrants of every block in MCU order, quadrant 0 always and the others when not zero
Expected expect_record(const jp::McuRecord& rec, const std::vector<jp::BlockSlot>& slots) {
  Expected want;
  want.interval = rec.interval;
  if (rec.concealed) {
    want.kind = kKindConceal;
    return want;
  }
  for (size_t b = 0; b < slots.size(); b++) {
    int base = slots[b].component == 0 ? 4 * slots[b].kind
               : slots[b].component == 1 ? kCoefBlkCb
                                         : kCoefBlkCr;
    for (int q = 0; q < 4; q++) {
      Quad quad;
      quad.blk = base + q;
      bool any = false;
      for (int r = 0; r < 4; r++) {
        for (int c = 0; c < 4; c++) {
          int16_t level = rec.blocks[b].levels[8 * (4 * (q / 2) + r) + 4 * (q % 2) + c];
          quad.coef[4 * r + c] = level;
          any = any || level != 0;
        }
      }
      if (q == 0 || any) {
        want.quads.push_back(quad);
        want.sent |= 1u << quad.blk;
      }
    }
  }
  return want;
}

struct Case {
  std::string name;
  jp::Picture picture;
  std::vector<uint8_t> stored;  // scan bytes from the data address to the end address
  int chroma = 0;
  int columns = 0;  // MCU grid of the descriptor, the image rounded up to the sampling's MCU
  int rows = 0;
  bool entry_error = false;
  bool clear_midway = false;
};

struct Stats {
  int failures = 0;
  uint64_t records = 0;
  uint64_t concealed = 0;
  uint64_t quads = 0;
  uint64_t error_pictures = 0;
};

class Bench {
 public:
  Bench() : top_(std::make_unique<Vtb_mcu_top>()) {
    top_->clk = 0;
    top_->rst_n = 0;
    idle_inputs();
    top_->eval();
  }
  ~Bench() { top_->final(); }

  Stats& stats() { return stats_; }
  uint64_t cycle() const { return cycle_; }

  // a case of the known-failure list reports its first failure and does not fail the run
  void fail(const std::string& what) {
    if (known_) {
      if (!known_seen_) {
        std::printf("known failure %s: %s (cycle %llu)\n", name_.c_str(), what.c_str(),
                    (unsigned long long)cycle_);
      }
      known_seen_ = true;
      return;
    }
    if (stats_.failures < 30) {
      std::printf("FAIL %s: %s (cycle %llu)\n", name_.c_str(), what.c_str(),
                  (unsigned long long)cycle_);
    }
    stats_.failures++;
  }

  void set_known(bool known) {
    known_ = known;
    known_seen_ = false;
  }
  bool known_seen() const { return known_seen_; }
  void fail_always(const std::string& what) {
    bool known = known_;
    known_ = false;
    fail(what);
    known_ = known;
  }

  void reset(int cycles) {
    top_->rst_n = 0;
    idle_inputs();
    pending_.clear();
    beat_ = 0;
    for (int i = 0; i < cycles; i++) {
      top_->eval();
      if (top_->slice_ready || top_->rd_req_valid || top_->coef_valid || top_->mb_valid) {
        fail("port active in reset");
      }
      edge();
    }
    top_->rst_n = 1;
  }

  void load_tables(const jp::Picture& picture) {
    const jp::HuffTable* tables[4] = {&picture.dc[0], &picture.dc[1], &picture.ac[0],
                                      &picture.ac[1]};
    for (int t = 0; t < 4; t++) {
      std::vector<uint8_t> bytes(4 * kTableWords, 0);
      if (tables[t]->present) {
        std::copy(tables[t]->bits.begin(), tables[t]->bits.end(), bytes.begin());
        std::copy(tables[t]->values.begin(), tables[t]->values.end(), bytes.begin() + 16);
      }
      for (int w = 0; w < kTableWords; w++) {
        uint32_t data = 0;
        for (int b = 0; b < 4; b++) data |= uint32_t(bytes[4 * w + b]) << (8 * b);
        top_->tbl_wr_addr = uint32_t(t * kTableWords + w);
        top_->tbl_wr_data = data;
        top_->tbl_wr_valid = 1;
        cycle_idle();
      }
    }
    top_->tbl_wr_valid = 0;
  }

  // decodes one picture and compares every record, block and the result with the model;
  // returns the cycles from the start to the result
  uint64_t run(const Case& c, const jp::ScanResult& model, const Traffic& traffic, int offset) {
    name_ = c.name;
    int model_columns = 0;
    int model_rows = 0;
    std::vector<jp::BlockSlot> slots = jp::mcu_blocks(c.picture, model_columns, model_rows);
    const int columns = c.columns;
    const int rows = c.rows;
    const int total = columns * rows;
    uint64_t address = kDataBase + uint64_t(offset);
    memory_.clear();
    for (size_t i = 0; i < c.stored.size(); i++) memory_[address + i] = c.stored[i];
    // bytes around the data that the fetch may read but must not use
    for (int i = 1; i <= 32; i++) {
      memory_[address - uint64_t(i)] = uint8_t(rand_int(0, 254));
      memory_[address + c.stored.size() + uint64_t(i) - 1] = 0xFF;
    }
    traffic_ = traffic;

    top_->cfg_standard = kStdJpeg;
    top_->cfg_chroma = uint32_t(c.chroma);
    top_->cfg_width_mbs = uint32_t(columns);
    top_->cfg_height_mbs = uint32_t(rows);
    top_->cfg_pic_mbs = uint32_t(total);
    top_->cfg_restart = uint32_t(c.picture.restart_interval);
    uint32_t dc = 0;
    uint32_t ac = 0;
    for (size_t s = 0; s < c.picture.scan.size(); s++) {
      dc |= uint32_t(c.picture.scan[s].dc_table) << s;
      ac |= uint32_t(c.picture.scan[s].ac_table) << s;
    }
    top_->cfg_dc_table = dc;
    top_->cfg_ac_table = ac;
    load_tables(c.picture);
    for (int i = rand_int(0, 3); i > 0; i--) cycle_idle();

    top_->pic_start = 1;
    cycle_idle();
    top_->pic_start = 0;
    uint64_t start = cycle_;
    uint64_t limit = 5000ull * uint64_t(total) + 100000ull;
    int slot = rand_int(0, 3);
    bool slice_sent = false;
    size_t record = 0;
    std::vector<Quad> quads;
    bool done = false;
    bool cleared = !c.clear_midway;
    uint64_t clear_at = start + uint64_t(rand_int(50, 50 + 20 * total));

    while (!done) {
      if (cycle_ - start > limit) {
        fail("no result within " + std::to_string(limit) + " cycles");
        break;
      }
      if (!cleared && cycle_ >= clear_at) {
        // an engine clear in mid picture, then the same picture again
        top_->eng_clear = 1;
        cycle_idle();
        top_->eng_clear = 0;
        pending_.clear();
        beat_ = 0;
        cycle_idle();
        if (!top_->vld_idle) fail("parse stage not idle after the clear");
        Case again = c;
        again.name = c.name + " after clear";
        again.clear_midway = false;
        return run(again, model, traffic, offset);
      }
      top_->slice_valid = !slice_sent;
      top_->slice_slot = uint32_t(slot);
      top_->slice_entry_error = c.entry_error;
      top_->slice_addr = address;
      top_->slice_end = address + c.stored.size();
      top_->coef_ready = chance(traffic.coef_ready);
      top_->mb_ready = chance(traffic.mb_ready);
      top_->rd_req_ready = chance(traffic.req_ready);
      drive_response();
      top_->eval();

      if (top_->slice_valid && top_->slice_ready) slice_sent = true;
      if (top_->slot_free_valid) fail("slot freed by the parse stage");
      if (top_->nbr_wr_valid) fail("upper-row write in a JPEG picture");
      if (top_->rd_req_valid && top_->rd_req_ready) {
        Request req;
        req.addr = top_->rd_req_addr;
        req.beats = int(top_->rd_req_len) + 1;
        req.due = cycle_ + uint64_t(rand_int(traffic.latency_min, traffic.latency_max));
        if ((req.addr & 15) != 0 || req.beats > 16) fail("bad read request");
        pending_.push_back(req);
      }
      if (top_->coef_valid && top_->coef_ready) {
        Quad quad;
        quad.blk = int(top_->coef_blk);
        for (int i = 0; i < 16; i++) {
          quad.coef[i] = int16_t((top_->coef_data[i / 2] >> (16 * (i % 2))) & 0xFFFF);
        }
        quads.push_back(quad);
        stats_.quads++;
      }
      if (top_->mb_valid && top_->mb_ready) {
        check_record(record, total, columns, slot, model, slots, quads);
        quads.clear();
        record++;
      }
      if (top_->result_valid) {
        if (record != size_t(total)) {
          fail("result after " + std::to_string(record) + " of " + std::to_string(total) +
               " records");
        }
        if (int(top_->result_mbs) != total) fail("result mbs " + std::to_string(top_->result_mbs));
        if (int(top_->result_concealed) != model.concealed) {
          fail("result concealed " + std::to_string(top_->result_concealed) + ", model " +
               std::to_string(model.concealed));
        }
        if (bool(top_->result_error) != model.error) {
          fail("result error " + std::to_string(top_->result_error) + ", model " +
               std::to_string(model.error));
        }
        done = true;
      }
      edge();
    }
    uint64_t cycles = cycle_ - start;
    for (int i = 0; i < 8 && !top_->vld_idle; i++) cycle_idle();
    if (!top_->vld_idle) fail("parse stage not idle after the result");
    if (model.error) stats_.error_pictures++;
    return cycles;
  }

 private:
  struct Request {
    uint64_t addr = 0;
    int beats = 0;
    uint64_t due = 0;
  };

  void check_record(size_t index, int total, int columns, int slot, const jp::ScanResult& model,
                    const std::vector<jp::BlockSlot>& slots, const std::vector<Quad>& quads) {
    std::string where = "record " + std::to_string(index);
    stats_.records++;
    if (index >= model.mcus.size()) {
      fail(where + " beyond the picture");
      return;
    }
    Expected want = expect_record(model.mcus[index], slots);
    int kind = int(top_->mb_kind);
    if (kind == kKindConceal) stats_.concealed++;
    if (kind != want.kind) {
      fail(where + " kind " + std::to_string(kind) + ", model " + std::to_string(want.kind));
    }
    if (int(top_->mb_x) != int(index) % columns || int(top_->mb_y) != int(index) / columns) {
      fail(where + " at " + std::to_string(top_->mb_x) + "," + std::to_string(top_->mb_y));
    }
    if (int(top_->mb_slice_num) != (want.interval & kSliceNumMask)) {
      fail(where + " interval " + std::to_string(top_->mb_slice_num) + ", model " +
           std::to_string(want.interval));
    }
    if (int(top_->mb_slot) != slot) fail(where + " slot");
    int flags = (index == 0 ? 4 : 0) | (index + 1 == size_t(total) ? 3 : 0);
    if (int(top_->mb_flags) != flags) fail(where + " flags " + std::to_string(top_->mb_flags));
    if (top_->mb_coef_sent != want.sent) fail(where + " coef_sent");
    if (quads.size() != want.quads.size()) {
      fail(where + " has " + std::to_string(quads.size()) + " blocks, model " +
           std::to_string(want.quads.size()));
      return;
    }
    for (size_t q = 0; q < quads.size(); q++) {
      if (!(quads[q] == want.quads[q])) {
        fail(where + " block " + std::to_string(quads[q].blk) + " differs from the model's " +
             std::to_string(want.quads[q].blk));
        return;
      }
    }
  }

  void drive_response() {
    top_->rd_rsp_valid = 0;
    if (pending_.empty() || pending_.front().due > cycle_ || chance(traffic_.rsp_gap)) return;
    Request& req = pending_.front();
    uint64_t addr = req.addr + uint64_t(16 * beat_);
    for (int w = 0; w < 4; w++) {
      uint32_t word = 0;
      for (int b = 0; b < 4; b++) {
        auto it = memory_.find(addr + uint64_t(4 * w + b));
        word |= uint32_t(it == memory_.end() ? 0xA5 : it->second) << (8 * b);
      }
      top_->rd_rsp_data[w] = word;
    }
    top_->rd_rsp_last = (beat_ == req.beats - 1);
    top_->rd_rsp_valid = 1;
    if (++beat_ == req.beats) {
      beat_ = 0;
      pending_.pop_front();
    }
  }

  void idle_inputs() {
    top_->pic_start = 0;
    top_->eng_clear = 0;
    top_->slice_valid = 0;
    top_->tbl_wr_valid = 0;
    top_->rd_req_ready = 0;
    top_->rd_rsp_valid = 0;
    top_->coef_ready = 0;
    top_->mb_ready = 0;
    beat_ = 0;
  }

  void cycle_idle() {
    top_->rd_rsp_valid = 0;
    top_->eval();
    edge();
  }

  void edge() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    cycle_++;
  }

  std::unique_ptr<Vtb_mcu_top> top_;
  uint64_t cycle_ = 0;
  Stats stats_;
  std::string name_;
  bool known_ = false;
  bool known_seen_ = false;
  std::map<uint64_t, uint8_t> memory_;
  std::deque<Request> pending_;
  int beat_ = 0;
  Traffic traffic_;
};

bool read_file(const std::string& path, std::vector<uint8_t>& data) {
  std::ifstream file(path, std::ios::binary);
  if (!file) return false;
  data.assign(std::istreambuf_iterator<char>(file), std::istreambuf_iterator<char>());
  return true;
}

// sampling of the descriptor from the ratio of the luma and chroma factors, -1 when it has none
int sampling(const jp::Picture& picture) {
  if (picture.scan.size() == 1 && picture.components.size() == 1) return kChromaMono;
  if (picture.scan.size() != 3) return -1;
  const jp::FrameComponent& y = picture.components[picture.scan[0].frame_index];
  const jp::FrameComponent& cb = picture.components[picture.scan[1].frame_index];
  const jp::FrameComponent& cr = picture.components[picture.scan[2].frame_index];
  if (cb.h != cr.h || cb.v != cr.v || y.h % cb.h || y.v % cb.v) return -1;
  int h = y.h / cb.h;
  int v = y.v / cb.v;
  if (h == 2 && v == 2) return kChroma420;
  if (h == 2 && v == 1) return kChroma422;
  if (h == 1 && v == 1) return kChroma444;
  return -1;
}

// positions of the RSTn markers in the stored scan
std::vector<size_t> markers(const std::vector<uint8_t>& stored) {
  std::vector<size_t> found;
  for (size_t i = 0; i + 1 < stored.size(); i++) {
    if (stored[i] == 0xFF && stored[i + 1] >= 0xD0 && stored[i + 1] <= 0xD7) found.push_back(i);
  }
  return found;
}

// the first marker at or after a byte of the stored scan, the size when there is none
size_t next_marker(const std::vector<uint8_t>& stored, size_t from) {
  for (size_t i = from; i + 1 < stored.size(); i++) {
    if (stored[i] == 0xFF && stored[i + 1] != 0x00) return i;
  }
  return stored.size();
}

bool same_result(const jp::ScanResult& a, const jp::ScanResult& b) {
  if (a.concealed != b.concealed || a.error != b.error || a.mcus.size() != b.mcus.size()) return false;
  for (size_t m = 0; m < a.mcus.size(); m++) {
    const jp::McuRecord& x = a.mcus[m];
    const jp::McuRecord& y = b.mcus[m];
    if (x.concealed != y.concealed || x.interval != y.interval || x.blocks.size() != y.blocks.size()) {
      return false;
    }
    for (size_t k = 0; k < x.blocks.size(); k++) {
      if (x.blocks[k].levels != y.blocks[k].levels) return false;
    }
  }
  return true;
}

// Records of damaged data by the rule of the interface specification, with the model's entropy
// decoder. An MCU that needs bits at or beyond the next marker or the end address fails, and the
// marker search starts at that marker when the failing MCU has read past it.
jp::ScanResult rule_scan(const jp::Picture& picture, const std::vector<uint8_t>& stored) {
  jp::ScanResult result;
  std::vector<jp::BlockSlot> slots = jp::mcu_blocks(picture, result.columns, result.rows);
  const int total = result.columns * result.rows;
  const int restart = picture.restart_interval;

  std::vector<uint8_t> kept;
  std::vector<size_t> kept_at;
  std::vector<size_t> kept_before(stored.size() + 1);
  for (size_t i = 0; i < stored.size(); i++) {
    kept_before[i] = kept.size();
    if (stored[i] == 0x00 && i > 0 && stored[i - 1] == 0xFF) continue;
    kept.push_back(stored[i]);
    kept_at.push_back(i);
  }
  kept_before[stored.size()] = kept.size();

  int mcu = 0;
  int interval = 0;
  int in_interval = 0;
  auto record = [&](bool concealed, std::vector<jp::Block> blocks) {
    jp::McuRecord rec;
    rec.concealed = concealed;
    rec.interval = interval;
    rec.blocks = std::move(blocks);
    result.mcus.push_back(std::move(rec));
    if (concealed) result.concealed++;
    mcu++;
    if (restart && ++in_interval == restart) {
      in_interval = 0;
      interval++;
    }
  };
  auto conceal_to_end = [&]() {
    result.error = true;
    while (mcu < total) record(true, {});
  };

  jp::EntropyDecoder decoder(picture);
  size_t bit_pos = 0;
  size_t marker = next_marker(stored, 0);
  while (mcu < total) {
    decoder.reset_predictors();
    size_t limit = kept_before[marker] * 8;
    bool failed = false;
    while (mcu < total && !failed) {
      std::vector<jp::Block> blocks;
      for (const jp::BlockSlot& slot : slots) {
        jp::Block block;
        if (!decoder.decode_block(kept, bit_pos, slot, block) || bit_pos > limit) {
          failed = true;
          break;
        }
        blocks.push_back(block);
      }
      if (failed) break;
      record(false, std::move(blocks));
      if (restart && in_interval == 0) break;
    }
    if (mcu >= total) break;
    if (failed && !restart) {
      conceal_to_end();
      break;
    }

    size_t first_kept = (bit_pos + 7) / 8;
    size_t at = first_kept < kept.size() ? kept_at[first_kept] : stored.size();
    at = std::min(at, marker);
    int base = failed ? interval + 1 : interval;
    bool resumed = false;
    while (!resumed) {
      while (at + 1 < stored.size() &&
             !(stored[at] == 0xFF && stored[at + 1] != 0x00 && stored[at + 1] != 0xFF)) {
        at++;
      }
      if (at + 1 >= stored.size() || stored[at + 1] == 0xD9) break;
      int code = stored[at + 1];
      if (code >= 0xD0 && code <= 0xD7) {
        int ahead = ((code & 7) + 1 - base) & 7;
        if (failed || ahead != 0) result.error = true;
        int target = base + ahead;
        while (mcu < total && !(interval == target && in_interval == 0)) record(true, {});
        bit_pos = kept_before[at + 2] * 8;
        marker = next_marker(stored, at + 2);
        resumed = true;
      } else {
        at += 2;
      }
    }
    if (!resumed) {
      conceal_to_end();
      break;
    }
  }
  return result;
}

// a byte of the clean scan as the model's segments hold it
struct ScanPos {
  int segment = 0;
  size_t kept = 0;
};

ScanPos scan_pos(const std::vector<uint8_t>& stored, size_t at) {
  ScanPos pos;
  for (size_t i = 0; i < at; i++) {
    if (stored[i] == 0xFF && i + 1 < stored.size() && stored[i + 1] >= 0xD0 && stored[i + 1] <= 0xD7) {
      pos.segment++;
      pos.kept = 0;
      i++;
    } else if (stored[i] == 0xFF && i + 1 < stored.size() && stored[i + 1] == 0x00) {
      pos.kept++;
      i++;
    } else {
      pos.kept++;
    }
  }
  return pos;
}

// where each MCU of the clean picture ends: its segment and the bit after its last code
struct McuEnd {
  int segment = 0;
  size_t bits = 0;
};

std::vector<McuEnd> mcu_ends(const jp::Picture& picture, size_t mcus) {
  int columns = 0;
  int rows = 0;
  size_t per_mcu = jp::mcu_blocks(picture, columns, rows).size();
  std::vector<jp::BlockSlot> order = jp::block_order(picture);
  jp::EntropyDecoder decoder(picture);
  std::vector<McuEnd> ends(mcus);
  size_t bit_pos = 0;
  for (size_t b = 0; b < order.size() && b / per_mcu < mcus; b++) {
    if (order[b].interval_start) {
      decoder.reset_predictors();
      bit_pos = 0;
    }
    jp::Block block;
    decoder.decode_block(picture.segments[size_t(order[b].segment)], bit_pos, order[b], block);
    ends[b / per_mcu] = McuEnd{order[b].segment, bit_pos};
  }
  return ends;
}

// Records when the data reaches a marker at a byte of the clean scan. The first MCU whose data
// ends beyond that byte fails, and the MCUs from it to the end of its interval are concealed, or
// to the end of the picture without intervals or when the marker is EOI.
jp::ScanResult marker_rule(const jp::ScanResult& clean, const std::vector<McuEnd>& ends,
                           ScanPos pos, int restart, bool eoi, int& failing) {
  jp::ScanResult want = clean;
  int total = int(clean.mcus.size());
  failing = -1;
  for (int m = 0; m < total; m++) {
    if (ends[size_t(m)].segment == pos.segment && ends[size_t(m)].bits > 8 * pos.kept) {
      failing = m;
      break;
    }
  }
  if (failing < 0) return want;
  int last = (restart && !eoi) ? std::min(total, (failing / restart + 1) * restart) : total;
  for (int m = failing; m < last; m++) {
    want.mcus[size_t(m)].concealed = true;
    want.mcus[size_t(m)].blocks.clear();
    want.concealed++;
  }
  want.error = true;
  return want;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string seed_arg = "1";
  std::vector<std::string> lists;
  std::string dir_arg;
  std::string known_arg;
  std::string large_arg;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed_arg = arg.substr(6);
    if (arg.rfind("+list=", 0) == 0) lists.push_back(arg.substr(6));
    if (arg.rfind("+large=", 0) == 0) {
      large_arg = arg.substr(7);
      lists.push_back(large_arg);
    }
    if (arg.rfind("+dir=", 0) == 0) dir_arg = arg.substr(5);
    if (arg.rfind("+known=", 0) == 0) known_arg = arg.substr(7);
  }
  std::map<std::string, std::string> known_cases;
  if (!known_arg.empty()) {
    std::ifstream known_file(known_arg);
    if (!known_file) {
      std::printf("FAIL cannot read %s\n", known_arg.c_str());
      return 1;
    }
    for (std::string line; std::getline(known_file, line);) {
      if (line.empty() || line[0] == '#') continue;
      size_t space = line.find_first_of(" \t");
      known_cases[line.substr(0, space)] = space == std::string::npos ? "" : line.substr(space + 1);
    }
  }
  rng.seed(std::stoull(seed_arg));
  // large pictures run once without stalls
  std::vector<std::string> names;
  std::map<std::string, bool> large;
  for (const std::string& list_path : lists) {
    std::ifstream list(list_path);
    if (!list) {
      std::printf("FAIL cannot read %s\n", list_path.c_str());
      return 1;
    }
    for (std::string line; std::getline(list, line);) {
      if (line.empty() || line[0] == '#') continue;
      names.push_back(line.substr(0, line.find_first_of(" \t")));
      large[names.back()] = list_path == large_arg;
    }
  }
  if (names.empty()) {
    std::printf("FAIL no pictures\n");
    return 1;
  }

  const Traffic kTraffics[] = {
      {2, 6, 0.0, 1.0, 1.0, 1.0},
      {20, 80, 0.2, 0.5, 0.6, 0.5},
      {60, 300, 0.1, 0.8, 0.3, 0.9},
      {1, 10, 0.5, 0.3, 0.9, 0.2},
  };
  // the data address takes every byte offset of a beat over the run
  std::array<int, 16> offsets_seen{};
  auto data_offset = [&]() {
    int offset = rand_int(0, 15);
    offsets_seen[size_t(offset)]++;
    return offset;
  };
  Bench bench;
  bench.reset(3);
  uint64_t rate_cycles = 0;
  uint64_t rate_mcus = 0;
  uint64_t rate_blocks = 0;
  int pictures = 0;
  int damaged = 0;
  int known_failures = 0;
  int columns_unused = 0;
  int rows_unused = 0;
  int inserted_seen[6][2] = {};
  int marker_runs = 0;
  int marker_runs_failed = 0;
  int early_seen[2][2] = {};
  int ff_run_seen[2][2] = {};
  int ff_runs = 0;
  int ff_runs_failed = 0;
  int fill_runs = 0;
  int fill_runs_failed = 0;
  int early_fill_seen[2] = {};

  for (const std::string& name : names) {
    std::vector<uint8_t> file;
    std::string path = dir_arg + "/" + name + ".jpg";
    if (!read_file(path, file)) {
      bench.fail("missing picture " + path);
      continue;
    }
    Case base;
    base.name = name;
    std::string error;
    if (!jp::parse(file, base.picture, error)) {
      bench.fail(name + ": " + error);
      continue;
    }
    base.chroma = sampling(base.picture);
    if (base.chroma < 0) {
      bench.fail(name + ": sampling outside the parse stage's four");
      continue;
    }
    int mcu_width = (base.chroma == kChroma420 || base.chroma == kChroma422) ? 16 : 8;
    int mcu_height = base.chroma == kChroma420 ? 16 : 8;
    base.columns = (base.picture.width + mcu_width - 1) / mcu_width;
    base.rows = (base.picture.height + mcu_height - 1) / mcu_height;
    base.stored.assign(file.begin() + long(base.picture.scan_offset), file.end());
    bool known = known_cases.count(name) != 0;
    bench.set_known(known);
    jp::ScanResult model = jp::decode_scan(base.picture, base.stored);
    if (model.error || model.concealed) bench.fail(name + ": the model finds an error");

    // the scan decoder agrees with the blocks of the segments between the markers
    {
      std::vector<jp::BlockSlot> order = jp::block_order(base.picture);
      jp::EntropyDecoder segment_decoder(base.picture);
      size_t per_mcu = jp::mcu_blocks(base.picture, columns_unused, rows_unused).size();
      size_t bit_pos = 0;
      for (size_t b = 0; b < order.size() && b / per_mcu < model.mcus.size(); b++) {
        if (order[b].interval_start) {
          segment_decoder.reset_predictors();
          bit_pos = 0;
        }
        jp::Block block;
        segment_decoder.decode_block(base.picture.segments[size_t(order[b].segment)], bit_pos,
                                     order[b], block);
        const jp::McuRecord& rec = model.mcus[b / per_mcu];
        if (rec.concealed || rec.blocks[b % per_mcu].levels != block.levels) {
          bench.fail(name + ": scan decoder differs from the segment decoder at block " +
                     std::to_string(b));
          break;
        }
      }
    }
    int columns = 0;
    int rows = 0;
    uint64_t blocks_per_mcu = jp::mcu_blocks(base.picture, columns, rows).size();
    int total = base.columns * base.rows;
    pictures++;

    if (large[name]) {
      Case run = base;
      run.name = name + " traffic 0";
      uint64_t cycles = bench.run(run, model, kTraffics[0], data_offset());
      std::printf("%s: %d MCUs, %.2f cycles per MCU\n", name.c_str(), total,
                  double(cycles) / double(total));
      continue;
    }

    // every traffic pattern and a data address at every byte offset over the pictures
    for (size_t t = 0; t < std::size(kTraffics); t++) {
      Case run = base;
      run.name = name + " traffic " + std::to_string(t);
      uint64_t cycles = bench.run(run, model, kTraffics[t], data_offset());
      if (t == 0 && !known) {
        rate_cycles += cycles;
        rate_mcus += uint64_t(total);
        rate_blocks += uint64_t(total) * blocks_per_mcu;
      }
    }
    Case cleared = base;
    cleared.name = name + " clear";
    cleared.clear_midway = true;
    bench.run(cleared, model, kTraffics[1], data_offset());

    // damaged data: bit flips, a run of ones, a cut end, a wrong or lost RSTn, an early EOI
    std::vector<size_t> rst = markers(base.stored);
    for (int trial = 0; trial < 7; trial++) {
      Case bad = base;
      bad.name = name + " damaged " + std::to_string(trial);
      std::vector<uint8_t>& data = bad.stored;
      size_t size = data.size();
      switch (trial) {
        case 0:
          for (int flip = 0; flip < 3; flip++) {
            data[size_t(rand_int(0, int(size) - 3))] ^= uint8_t(1 << rand_int(0, 7));
          }
          break;
        case 1: {
          size_t at = size_t(rand_int(0, int(size) / 2));
          std::fill(data.begin() + long(at), data.begin() + long(std::min(at + 8, size - 2)),
                    uint8_t(0xFF));
          break;
        }
        case 2:
          data.resize(size_t(rand_int(1, int(size) - 1)));
          break;
        case 3:
          if (rst.empty()) continue;
          data[rst[size_t(rand_int(0, int(rst.size()) - 1))] + 1] ^= uint8_t(rand_int(1, 7));
          break;
        case 4: {
          if (rst.empty()) continue;
          long at = long(rst[size_t(rand_int(0, int(rst.size()) - 1))]);
          data.erase(data.begin() + at, data.begin() + at + 2);
          break;
        }
        case 5:
          if (rst.empty()) {
            size_t at = size_t(rand_int(1, int(size) / 2));
            data.insert(data.begin() + long(at), {0xFF, 0xD9});
          } else {
            data[rst[size_t(rand_int(0, int(rst.size()) - 1))] + 1] = 0xD9;
          }
          break;
        default:
          bad.entry_error = true;
          break;
      }
      jp::ScanResult bad_model = jp::decode_scan(bad.picture, bad.stored);
      if (!bad.entry_error && !same_result(bad_model, rule_scan(bad.picture, bad.stored))) {
        bench.fail_always(bad.name + ": the model differs from the rule on the damaged data");
      }
      if (bad.entry_error) {
        bad_model.mcus.assign(size_t(total), jp::McuRecord{true, 0, {}});
        int restart = base.picture.restart_interval;
        for (int m = 0; m < total; m++) bad_model.mcus[size_t(m)].interval = restart ? m / restart : 0;
        bad_model.concealed = total;
        bad_model.error = true;
      }
      bench.run(bad, bad_model, kTraffics[size_t(rand_int(0, 3))], data_offset());
      damaged++;
    }
    // a marker inserted into the data, and an RSTn or EOI that an MCU reaches early because the
    // data in front of it was cut
    size_t eoi = base.stored.size();
    for (size_t i = 0; i + 1 < base.stored.size(); i++) {
      if (base.stored[i] == 0xFF && base.stored[i + 1] == 0xD9) eoi = i;
    }
    std::vector<McuEnd> ends = mcu_ends(base.picture, model.mcus.size());
    const int restart = base.picture.restart_interval;
    auto marker_run = [&](Case& bad, size_t at, bool eoi_reached, int& failing) {
      jp::ScanResult want = jp::decode_scan(bad.picture, bad.stored);
      if (!same_result(want, marker_rule(model, ends, scan_pos(base.stored, at), restart, eoi_reached,
                                         failing))) {
        bench.fail_always(bad.name +
                          ": the model differs from the rule on the MCU ends of the clean picture");
      }
      if (!same_result(want, rule_scan(bad.picture, bad.stored))) {
        bench.fail_always(bad.name + ": the model differs from the rule on the damaged data");
      }
      int before = bench.stats().failures;
      bench.run(bad, want, kTraffics[size_t(rand_int(0, 3))], data_offset());
      damaged++;
      return bench.stats().failures != before;
    };

    std::vector<size_t> inside;
    for (size_t at = 0; at < eoi; at++) {
      bool after_ff = at >= 1 && base.stored[at - 1] == 0xFF;
      bool after_pair = at >= 2 && base.stored[at - 2] == 0xFF;
      if (base.stored[at] != 0xFF && !after_ff && !after_pair) inside.push_back(at);
    }
    static const uint8_t kCodes[] = {0x01, 0x02, 0x80, 0xC4, 0xE0, 0xFE};
    for (size_t kind = 0; kind < std::size(kCodes) && !inside.empty(); kind++) {
      size_t at = inside[size_t(rand_int(0, int(inside.size()) - 1))];
      Case bad = base;
      char code[8];
      std::snprintf(code, sizeof code, "FF%02X", kCodes[kind]);
      bad.name = name + " marker " + code + " at byte " + std::to_string(at);
      bad.stored.insert(bad.stored.begin() + long(at), {uint8_t(0xFF), kCodes[kind]});
      int failing = -1;
      marker_runs++;
      if (marker_run(bad, at, false, failing)) marker_runs_failed++;
      if (failing >= 0) inserted_seen[kind][restart ? 1 : 0]++;
    }

    // FF FF 00 and FF FF FF 00, which end the data at their first FF as a marker does
    for (int run = 2; run <= 3 && !inside.empty(); run++) {
      size_t at = inside[size_t(rand_int(0, int(inside.size()) - 1))];
      Case bad = base;
      bad.name = name + " " + std::to_string(run) + " FF bytes and 00 at byte " + std::to_string(at);
      bad.stored.insert(bad.stored.begin() + long(at), size_t(run), uint8_t(0xFF));
      bad.stored.insert(bad.stored.begin() + long(at) + run, uint8_t(0x00));
      int failing = -1;
      ff_runs++;
      if (marker_run(bad, at, false, failing)) ff_runs_failed++;
      if (failing >= 0) ff_run_seen[run - 2][restart ? 1 : 0]++;
    }

    // one to four fill bytes in front of every RSTn and of EOI, which change no record
    {
      Case fill = base;
      fill.name = name + " fill bytes before every marker";
      std::vector<size_t> at = rst;
      if (eoi < base.stored.size()) at.push_back(eoi);
      for (size_t k = at.size(); k-- > 0;) {
        fill.stored.insert(fill.stored.begin() + long(at[k]), size_t(rand_int(1, 4)), uint8_t(0xFF));
      }
      jp::ScanResult want = jp::decode_scan(fill.picture, fill.stored);
      if (!same_result(want, model)) {
        bench.fail_always(fill.name + ": the model differs from the clean picture");
      }
      if (!same_result(want, rule_scan(fill.picture, fill.stored))) {
        bench.fail_always(fill.name + ": the model differs from the rule on the data");
      }
      int before = bench.stats().failures;
      bench.run(fill, want, kTraffics[size_t(rand_int(0, 3))], data_offset());
      fill_runs++;
      if (bench.stats().failures != before) fill_runs_failed++;
    }

    // the segment ends: every RSTn, then EOI, the second time behind fill bytes
    std::vector<size_t> segment_end = rst;
    segment_end.push_back(eoi);
    for (int trial = 0; trial < 4; trial++) {
      bool eoi_reached = trial % 2 == 1;
      int fill = trial < 2 ? 0 : rand_int(1, 4);
      if (!eoi_reached && rst.empty()) continue;
      size_t segment = eoi_reached ? rst.size() : size_t(rand_int(0, int(rst.size()) - 1));
      size_t end = segment_end[segment];
      size_t first = segment == 0 ? 0 : segment_end[segment - 1] + 2;
      size_t last_bits = 0;
      for (const McuEnd& mcu_end : ends) {
        if (size_t(mcu_end.segment) == segment) last_bits = std::max(last_bits, mcu_end.bits);
      }
      std::vector<size_t> cuts;
      for (size_t at = first; at < end; at++) {
        bool after_ff = at > first && base.stored[at - 1] == 0xFF;
        if (!after_ff && 8 * scan_pos(base.stored, at).kept < last_bits) cuts.push_back(at);
      }
      if (cuts.empty()) continue;
      size_t at = cuts[size_t(rand_int(0, int(cuts.size()) - 1))];
      Case bad = base;
      bad.name = name + (eoi_reached ? " EOI" : " RST") + " early, cut at byte " + std::to_string(at);
      bad.stored.erase(bad.stored.begin() + long(at), bad.stored.begin() + long(end));
      if (fill) {
        bad.name += " with " + std::to_string(fill) + " fill bytes";
        bad.stored.insert(bad.stored.begin() + long(at), size_t(fill), uint8_t(0xFF));
      }
      int failing = -1;
      marker_runs++;
      if (marker_run(bad, at, eoi_reached, failing)) marker_runs_failed++;
      if (failing >= 0 && !fill) early_seen[eoi_reached ? 1 : 0][restart ? 1 : 0]++;
      if (failing >= 0 && fill && (eoi_reached || restart)) early_fill_seen[eoi_reached ? 1 : 0]++;
    }

    if (known) {
      known_failures++;
      if (!bench.known_seen()) bench.fail_always(name + " is listed as a known failure but passes");
      bench.set_known(false);
      bench.reset(3);
    }
  }

  Stats& stats = bench.stats();
  std::printf("pictures %d, damaged runs %d (%llu with an error), records %llu, concealed %llu, "
              "blocks %llu\n",
              pictures, damaged, (unsigned long long)stats.error_pictures,
              (unsigned long long)stats.records, (unsigned long long)stats.concealed,
              (unsigned long long)stats.quads);
  std::printf("known failures %d\n", known_failures);
  std::printf("runs with a marker in the data %d, %d of them failing\n", marker_runs,
              marker_runs_failed);
  std::printf("runs with FF FF 00 or FF FF FF 00 in the data %d, %d of them failing\n", ff_runs,
              ff_runs_failed);
  std::printf("runs with fill bytes before every marker %d, %d of them failing\n", fill_runs,
              fill_runs_failed);
  if (rate_mcus) {
    std::printf("cycles per MCU %.2f, cycles per 8x8 block %.2f (traffic 0, %llu MCUs)\n",
                double(rate_cycles) / double(rate_mcus), double(rate_cycles) / double(rate_blocks),
                (unsigned long long)rate_mcus);
  }
  if (stats.concealed == 0) bench.fail("no MCU concealed");
  for (int kind = 0; kind < 6; kind++) {
    for (int with_restart = 0; with_restart < 2; with_restart++) {
      if (inserted_seen[kind][with_restart] == 0) {
        bench.fail("no failing MCU at inserted marker " + std::to_string(kind) +
                   (with_restart ? " with" : " without") + " restart intervals");
      }
    }
  }
  for (int with_restart = 0; with_restart < 2; with_restart++) {
    if (early_seen[0][1] == 0 || early_seen[1][with_restart] == 0) {
      bench.fail(std::string("no MCU reaching RSTn or EOI") +
                 (with_restart ? " with" : " without") + " restart intervals");
    }
    for (int run = 0; run < 2; run++) {
      if (ff_run_seen[run][with_restart] == 0) {
        bench.fail("no failing MCU at " + std::to_string(run + 2) + " FF bytes and 00" +
                   (with_restart ? " with" : " without") + " restart intervals");
      }
    }
  }
  if (early_fill_seen[0] == 0 || early_fill_seen[1] == 0) {
    bench.fail("no MCU reaching the fill bytes of an RSTn and of EOI");
  }
  for (size_t offset = 0; offset < offsets_seen.size(); offset++) {
    if (offsets_seen[offset] == 0) {
      bench.fail("no picture at byte offset " + std::to_string(offset) + " of a beat");
    }
  }
  if (stats.failures) {
    std::printf("FAIL unit_jpeg_mcu: %d failures\n", stats.failures);
    return 1;
  }
  std::printf("PASS unit_jpeg_mcu\n");
  return 0;
}
