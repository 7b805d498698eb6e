#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <iterator>
#include <map>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_m2_top.h"
#include "hv_mpeg2.h"
#include "verilated.h"

namespace {

namespace m2 = hv::mpeg2;

constexpr int kKindConceal = 8;
constexpr uint64_t kStreamBase = 0x23450000ull;
constexpr int kSliceNumMask = (1 << 17) - 1;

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

struct Quad {
  int blk = 0;
  std::array<int16_t, 16> coef{};
  bool operator==(const Quad& other) const { return blk == other.blk && coef == other.coef; }
};

// what the record port must carry for one macroblock, from the model
struct Expected {
  int kind = kKindConceal;
  int mb_x = 0, mb_y = 0;
  int slice_num = 0;
  int flags = 0;
  uint32_t sent = 0;
  int cbp = 0, qp = 0, dct_field = 0, partition = 0, sub_type = 0, field_select = 0;
  int mvd_l0[3][2] = {};
  int mvd_l1[2][2] = {};
  std::vector<Quad> quads;
};

std::vector<Expected> expect_picture(const m2::Job& job, const std::vector<hv::MbRecord>& records,
                                     const std::vector<m2::MbInfo>& info) {
  std::vector<Expected> out(records.size());
  for (size_t a = 0; a < records.size(); a++) {
    const hv::MbRecord& r = records[a];
    const m2::MbInfo& i = info[a];
    Expected& e = out[a];
    e.kind = r.kind;
    e.mb_x = r.mb_x;
    e.mb_y = r.mb_y;
    e.slice_num = r.slice_num & kSliceNumMask;
    const bool first = r.first_in_slice && !r.concealed;
    const bool last = a + 1 == records.size();
    e.flags = (first ? 4 : 0) | (last ? 3 : 0);
    if (r.concealed) continue;
    for (int b = 0; b < 6; b++)
      if (i.coded_block_pattern & (32 >> b)) e.cbp |= 1 << b;
    e.qp = i.quantiser_scale_code;
    e.dct_field = i.dct_type;
    e.partition = i.motion_type;
    const bool intra = i.macroblock_type & m2::MBT_INTRA;
    e.sub_type = ((i.macroblock_type & m2::MBT_FORWARD) ? 1 : 0) | ((i.macroblock_type & m2::MBT_BACKWARD) ? 2 : 0) |
                 ((intra && job.concealment_motion_vectors) ? 4 : 0);
    e.field_select = i.field_select[0][0] | (i.field_select[0][1] << 1) | (i.field_select[1][0] << 2) |
                     (i.field_select[1][1] << 3);
    for (int rr = 0; rr < 2; rr++)
      for (int t = 0; t < 2; t++) {
        e.mvd_l0[rr][t] = i.delta[rr][0][t];
        e.mvd_l1[rr][t] = i.delta[rr][1][t];
      }
    e.mvd_l0[2][0] = i.dmvector[0];
    e.mvd_l0[2][1] = i.dmvector[1];
    e.sent = r.coef_sent;
    for (int blk = 0; blk < 27; blk++) {
      if (!(r.coef_sent & (1u << blk))) continue;
      Quad q;
      q.blk = blk;
      for (int k = 0; k < 16; k++) q.coef[k] = r.coef[blk][k];
      e.quads.push_back(q);
    }
  }
  return out;
}

struct Stats {
  int failures = 0;
  uint64_t records = 0;
  uint64_t concealed = 0;
  uint64_t skipped = 0;
  uint64_t quads = 0;
  uint64_t pictures = 0;
  uint64_t error_pictures = 0;
  uint64_t clears = 0;
  uint64_t escapes = 0;
  uint64_t timed_mbs = 0;
  uint64_t timed_cycles = 0;
  double worst_picture = 0;
  uint64_t worst_gap = 0;
};

class Bench {
 public:
  Bench() : top_(std::make_unique<Vtb_m2_top>()) {
    top_->clk = 0;
    top_->rst_n = 0;
    idle_inputs();
    top_->eval();
  }
  ~Bench() { top_->final(); }

  Stats& stats() { return stats_; }

  void fail(const std::string& what) {
    if (stats_.failures < 40)
      std::printf("FAIL %s: %s (cycle %llu)\n", name_.c_str(), what.c_str(), (unsigned long long)cycle_);
    stats_.failures++;
  }

  void reset(int cycles) {
    top_->rst_n = 0;
    idle_inputs();
    pending_.clear();
    for (int i = 0; i < cycles; i++) {
      top_->eval();
      edge();
    }
    top_->rst_n = 1;
  }

  // one picture from the memory image, every record, block and the result compared with the model
  void run(const std::string& name, const m2::Job& job, bool entry_error, const std::vector<uint8_t>& memory,
           const std::vector<Expected>& want, const m2::Mpeg2Result& model, const Traffic& traffic, bool timed,
           bool clear_midway) {
    name_ = name;
    memory_ = &memory;
    traffic_ = traffic;
    const int total = int(want.size());

    top_->cfg_width_mbs = uint32_t(job.width_mbs);
    top_->cfg_height_mbs = uint32_t(job.height_mbs);
    top_->cfg_pic_mbs = uint32_t(job.pic_mbs());
    top_->cfg_structure = uint32_t(job.structure);
    top_->cfg_coding_type = job.picture_coding_type == m2::CODING_P ? 0 : job.picture_coding_type == m2::CODING_B ? 1 : 2;
    top_->cfg_dc_precision = uint32_t(job.intra_dc_precision);
    top_->cfg_flags = (job.q_scale_type << 5) | (job.alternate_scan << 4) | (job.intra_vlc_format << 3) |
                      (job.frame_pred_frame_dct << 2) | (job.concealment_motion_vectors << 1) | job.top_field_first;
    uint32_t f_code = 0;
    for (int s = 0; s < 2; s++)
      for (int t = 0; t < 2; t++) f_code |= uint32_t(job.f_code[s][t] & 15) << (4 * (2 * s + t));
    top_->cfg_f_code = f_code;
    for (int i = rand_int(0, 3); i > 0; i--) cycle_idle();

    top_->pic_start = 1;
    cycle_idle();
    top_->pic_start = 0;
    const uint64_t start = cycle_;
    const int failures_before = stats_.failures;
    const uint64_t limit = 3000ull * uint64_t(total) + 200000ull;
    const int slot = rand_int(0, 3);
    bool slice_sent = false;
    size_t record = 0;
    std::vector<Quad> quads;
    bool done = false;
    uint64_t last_record = start;
    const uint64_t clear_at = start + uint64_t(rand_int(20, 20 + 40 * total));

    while (!done) {
      if (clear_midway && cycle_ >= clear_at) {
        // an engine clear in mid picture, then the same picture again
        top_->eng_clear = 1;
        cycle_idle();
        top_->eng_clear = 0;
        pending_.clear();
        beat_ = 0;
        cycle_idle();
        if (!top_->vld_idle) fail("parse stage not idle after the clear");
        stats_.clears++;
        run(name + " after a clear", job, entry_error, memory, want, model, traffic, timed, false);
        return;
      }
      if (cycle_ - start > limit) {
        fail("no result within " + std::to_string(limit) + " cycles");
        break;
      }
      top_->slice_valid = !slice_sent;
      top_->slice_slot = uint32_t(slot);
      top_->slice_entry_error = entry_error;
      top_->slice_quant = uint32_t(job.initial_quant & 31);
      top_->slice_addr = job.data_addr;
      top_->slice_end = job.end_addr;
      top_->coef_ready = chance(traffic.coef_ready);
      top_->mb_ready = chance(traffic.mb_ready);
      top_->rd_req_ready = chance(traffic.req_ready);
      drive_response();
      top_->eval();

      if (top_->slice_valid && top_->slice_ready) slice_sent = true;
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
        for (int i = 0; i < 16; i++) quad.coef[i] = int16_t((top_->coef_data[i / 2] >> (16 * (i % 2))) & 0xFFFF);
        quads.push_back(quad);
        stats_.quads++;
      }
      if (top_->mb_valid && top_->mb_ready) {
        if (record < want.size()) check_record(record, slot, want[record], quads);
        else fail("record " + std::to_string(record) + " beyond the picture");
        if (timed) stats_.worst_gap = std::max<uint64_t>(stats_.worst_gap, cycle_ - last_record);
        last_record = cycle_;
        quads.clear();
        record++;
      }
      if (top_->result_valid) {
        if (record != size_t(total))
          fail("result after " + std::to_string(record) + " of " + std::to_string(total) + " records");
        if (int(top_->result_mbs) != total) fail("result mbs " + std::to_string(top_->result_mbs));
        if (int(top_->result_concealed) != model.concealed)
          fail("result concealed " + std::to_string(top_->result_concealed) + ", model " +
               std::to_string(model.concealed));
        if (bool(top_->result_error) != model.parse_error)
          fail("result error " + std::to_string(top_->result_error) + ", model " + std::to_string(model.parse_error));
        done = true;
      }
      edge();
    }
    const uint64_t cycles = cycle_ - start;
    if (stats_.failures > failures_before)
      for (const std::string& e : model.errors) std::printf("  model: %s\n", e.c_str());
    for (int i = 0; i < 8 && !top_->vld_idle; i++) cycle_idle();
    if (!top_->vld_idle) fail("parse stage not idle after the result");
    stats_.pictures++;
    if (model.parse_error) stats_.error_pictures++;
    if (timed && !model.parse_error) {
      stats_.timed_mbs += uint64_t(total);
      stats_.timed_cycles += cycles;
      stats_.worst_picture = std::max(stats_.worst_picture, double(cycles) / total);
    }
  }

 private:
  struct Request {
    uint64_t addr = 0;
    int beats = 0;
    uint64_t due = 0;
  };

  static int field16(const uint32_t* words, int bit) { return int16_t((words[bit / 32] >> (bit % 32)) & 0xFFFF); }

  void check_record(size_t index, int slot, const Expected& want, const std::vector<Quad>& quads) {
    std::string where = "record " + std::to_string(index);
    stats_.records++;
    const int kind = int(top_->mb_kind);
    if (kind == kKindConceal) stats_.concealed++;
    if (kind == 6 || kind == 7) stats_.skipped++;
    auto check = [&](const char* field, int got, int model) {
      if (got != model)
        fail(where + " (" + std::to_string(want.mb_x) + "," + std::to_string(want.mb_y) + ") " + field + " " +
             std::to_string(got) + ", model " + std::to_string(model));
    };
    check("kind", kind, want.kind);
    check("mb_x", int(top_->mb_x), want.mb_x);
    check("mb_y", int(top_->mb_y), want.mb_y);
    check("slice_num", int(top_->mb_slice_num), want.slice_num);
    check("slot", int(top_->mb_slot), slot);
    check("flags", int(top_->mb_flags), want.flags);
    check("cbp", int(top_->mb_cbp), want.cbp);
    check("qp", int(top_->mb_qp), want.qp);
    check("dct_field", int(top_->mb_dct_field), want.dct_field);
    check("partition", int(top_->mb_partition), want.partition);
    check("sub_type", int(top_->mb_sub_type), want.sub_type);
    check("field_select", int(top_->mb_field_select), want.field_select);
    for (int r = 0; r < 3; r++)
      for (int t = 0; t < 2; t++)
        check(("mvd_l0[" + std::to_string(r) + "][" + std::to_string(t) + "]").c_str(),
              field16(top_->mb_mvd_l0.data(), 32 * r + 16 * t), want.mvd_l0[r][t]);
    const uint32_t l1[2] = {uint32_t(top_->mb_mvd_l1), uint32_t(top_->mb_mvd_l1 >> 32)};
    for (int r = 0; r < 2; r++)
      for (int t = 0; t < 2; t++)
        check(("mvd_l1[" + std::to_string(r) + "][" + std::to_string(t) + "]").c_str(),
              field16(l1, 32 * r + 16 * t), want.mvd_l1[r][t]);
    if (!top_->mb_rest_zero) fail(where + " has a field set that the MPEG-2 record leaves zero");
    if (top_->mb_coef_sent != want.sent) fail(where + " coef_sent");
    if (quads.size() != want.quads.size()) {
      fail(where + " has " + std::to_string(quads.size()) + " blocks, model " + std::to_string(want.quads.size()));
      return;
    }
    for (size_t q = 0; q < quads.size(); q++) {
      if (!(quads[q] == want.quads[q])) {
        std::string detail;
        for (int k = 0; k < 16; k++)
          detail += " " + std::to_string(quads[q].coef[k]) + "/" + std::to_string(want.quads[q].coef[k]);
        fail(where + " block " + std::to_string(quads[q].blk) + " differs from the model's " +
             std::to_string(want.quads[q].blk) + ":" + detail);
        return;
      }
    }
  }

  void drive_response() {
    top_->rd_rsp_valid = 0;
    if (pending_.empty() || pending_.front().due > cycle_ || chance(traffic_.rsp_gap)) return;
    Request& req = pending_.front();
    const uint64_t addr = req.addr + uint64_t(16 * beat_);
    for (int w = 0; w < 4; w++) {
      uint32_t word = 0;
      for (int b = 0; b < 4; b++) {
        const uint64_t at = addr + uint64_t(4 * w + b);
        const uint8_t byte =
            (at >= kStreamBase && at - kStreamBase < memory_->size()) ? (*memory_)[at - kStreamBase] : 0xA5;
        word |= uint32_t(byte) << (8 * b);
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

  std::unique_ptr<Vtb_m2_top> top_;
  uint64_t cycle_ = 0;
  Stats stats_;
  std::string name_;
  const std::vector<uint8_t>* memory_ = nullptr;
  Traffic traffic_;
  std::deque<Request> pending_;
  int beat_ = 0;
};

bool read_file(const std::string& path, std::vector<uint8_t>& out) {
  std::ifstream f(path, std::ios::binary);
  if (!f) return false;
  out.assign(std::istreambuf_iterator<char>(f), std::istreambuf_iterator<char>());
  return true;
}

// slice start codes of a picture's data, as offsets of the first 00 byte from the stream start
std::vector<size_t> slice_offsets(const std::vector<uint8_t>& bytes, const m2::Job& job) {
  std::vector<size_t> out;
  const size_t begin = job.data_addr - kStreamBase, end = job.end_addr - kStreamBase;
  for (size_t at = begin; at + 4 <= end; at++)
    if (bytes[at] == 0 && bytes[at + 1] == 0 && bytes[at + 2] == 1 && bytes[at + 3] >= 1 && bytes[at + 3] <= 0xaf)
      out.push_back(at);
  return out;
}

// a damaged copy of the picture's data, the kind of damage by its number
std::string damage(int how, std::vector<uint8_t>& bytes, m2::Job& job, bool& entry_error) {
  const std::vector<size_t> slices = slice_offsets(bytes, job);
  const size_t begin = job.data_addr - kStreamBase, end = job.end_addr - kStreamBase;
  if (slices.size() < 2 || end - begin < 64) return "";
  const size_t pick = slices[size_t(rand_int(1, int(slices.size()) - 1))];
  switch (how) {
    case 0: {
      const int flips = rand_int(1, 3);
      for (int k = 0; k < flips; k++) {
        const size_t at = size_t(rand_int(int(begin) + 8, int(end) - 1));
        bytes[at] ^= uint8_t(rand_int(1, 255));
      }
      return "flipped bytes";
    }
    case 1:
      job.end_addr = job.data_addr + uint64_t(rand_int(8, int(end - begin) - 1));
      return "truncated";
    case 2:
      bytes[pick + 3] = 1;
      return "slice row backward";
    case 3:
      bytes[pick + 4] &= 0x07;
      return "quantiser_scale_code 0";
    case 4:
      entry_error = true;
      return "entry error";
    case 5:
      bytes[pick + 3] = 0xaf;
      return "slice row beyond the picture";
    case 6:
      bytes[pick + 2] = 2;
      return "slice start code hidden";
    case 7: {
      // eight macroblock_stuffing codes (88 bits) after a plain slice header keep the data aligned
      if (job.height_mbs > 175 || (bytes[pick + 4] & 0x04)) return "";
      std::vector<int> bits;
      const uint8_t header = bytes[pick + 4];
      for (int k = 7; k >= 2; k--) bits.push_back((header >> k) & 1);
      for (int code = 0; code < 8; code++)
        for (char c : std::string("00000001111")) bits.push_back(c == '1');
      for (int k = 1; k >= 0; k--) bits.push_back((header >> k) & 1);
      std::vector<uint8_t> inserted(bits.size() / 8, 0);
      for (size_t k = 0; k < bits.size(); k++) inserted[k / 8] |= uint8_t(bits[k] << (7 - k % 8));
      bytes.erase(bytes.begin() + long(pick + 4));
      bytes.insert(bytes.begin() + long(pick + 4), inserted.begin(), inserted.end());
      job.end_addr += inserted.size() - 1;
      return "stuffing inserted";
    }
    default:
      return "";
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  std::string list, dir, test = "unit_vld_m2";
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a.rfind("+seed=", 0) == 0) seed = std::strtoull(a.c_str() + 6, nullptr, 0);
    if (a.rfind("+list=", 0) == 0) list = a.substr(6);
    if (a.rfind("+dir=", 0) == 0) dir = a.substr(5);
    if (a.rfind("+test=", 0) == 0) test = a.substr(6);
  }
  rng.seed(seed);
  std::ifstream in(list);
  if (!in || dir.empty()) {
    std::printf("FAIL usage: tb_m2 +list=FILE +dir=DIR [+seed=N] [+test=NAME]\n");
    return 1;
  }

  Bench bench;
  bench.reset(5);
  int streams = 0;
  int damaged_pictures = 0;
  std::map<std::string, int> alterations;
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream words(line);
    std::string name;
    words >> name;
    std::vector<uint8_t> stream;
    if (!read_file(dir + "/" + name + ".m2v", stream) || stream.empty()) {
      bench.fail("stream " + name + " was not made");
      continue;
    }
    m2::Driver driver;
    std::string error;
    if (!driver.parse(stream.data(), stream.size(), kStreamBase, error)) {
      bench.fail("stream " + name + ": " + error);
      continue;
    }
    streams++;
    const uint64_t timed_mbs = bench.stats().timed_mbs, timed_cycles = bench.stats().timed_cycles;
    m2::Model model;
    for (size_t p = 0; p < driver.jobs.size(); p++) {
      m2::Job job = driver.jobs[p];
      std::vector<uint8_t> bytes = stream;
      bool entry_error = false;
      std::string damaged;
      if (p > 0 && chance(0.3)) damaged = damage(rand_int(0, 7), bytes, job, entry_error);
      if (!damaged.empty()) {
        damaged_pictures++;
        alterations[damaged]++;
      }

      // the model reads the same memory, and an entry error conceals the whole picture
      m2::Job model_job = job;
      if (entry_error) model_job.end_addr = model_job.data_addr;
      hv::SpanMem mem(bytes.data(), bytes.size(), kStreamBase);
      m2::Mpeg2Result result = model.decode_picture(model_job, mem);
      std::vector<Expected> want = expect_picture(job, model.records(), model.info());
      // runs of 33 or more skipped macroblocks need a macroblock_escape
      int run = 0;
      for (const m2::MbInfo& i : model.info()) {
        run = i.skipped ? run + 1 : 0;
        if (run == 33) bench.stats().escapes++;
      }

      Traffic traffic;
      const bool timed = (p % 2 == 0);
      if (!timed) {
        traffic.latency_max = 20;
        traffic.rsp_gap = 0.2;
        traffic.req_ready = 0.7;
        traffic.coef_ready = 0.6;
        traffic.mb_ready = 0.5;
      }
      const std::string label = name + " picture " + std::to_string(p) + (damaged.empty() ? "" : " (" + damaged + ")");
      const bool clear_midway = chance(0.05);
      bench.run(label, job, entry_error, bytes, want, result, traffic, timed && damaged.empty() && !clear_midway,
                clear_midway);
    }
    const uint64_t mbs = bench.stats().timed_mbs - timed_mbs;
    if (mbs)
      std::printf("%s: %zu pictures, %.1f cycles per macroblock without backpressure\n", name.c_str(),
                  driver.jobs.size(), double(bench.stats().timed_cycles - timed_cycles) / double(mbs));
  }

  Stats& s = bench.stats();
  std::printf("%d streams, %llu pictures (%d altered, %llu with errors, %llu cleared in mid picture and run again), "
              "%llu records (%llu concealed, %llu skipped), %llu blocks\n",
              streams, (unsigned long long)s.pictures, damaged_pictures, (unsigned long long)s.error_pictures,
              (unsigned long long)s.clears,
              (unsigned long long)s.records, (unsigned long long)s.concealed, (unsigned long long)s.skipped,
              (unsigned long long)s.quads);
  std::printf("alterations:");
  for (const auto& a : alterations) std::printf(" %s %d,", a.first.c_str(), a.second);
  std::printf("\n");
  std::printf("skipped runs of 33 or more macroblocks: %llu\n", (unsigned long long)s.escapes);
  if (s.timed_mbs)
    std::printf("cycles per macroblock without backpressure: mean %.1f, worst picture %.1f, longest gap between records %llu\n",
                double(s.timed_cycles) / double(s.timed_mbs), s.worst_picture, (unsigned long long)s.worst_gap);
  if (streams == 0) bench.fail("no stream was run");
  if (s.failures) {
    std::printf("FAIL %s: %d failures\n", test.c_str(), s.failures);
    return 1;
  }
  std::printf("PASS %s\n", test.c_str());
  return 0;
}
