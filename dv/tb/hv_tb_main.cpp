#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "hv_descriptor.h"
#include "hv_driver.h"
#include "hv_drv.h"
#include "hv_jpeg_decode.h"
#include "hv_model.h"
#include "hv_mpeg2.h"
#include "hv_perf.h"
#include "hv_ref_check.h"
#include "hv_regs.h"
#include "hv_syntax.h"
#include "hv_tb_check.h"
#include "hv_tb_sim.h"
#include "model_adapter.h"

using namespace tb;

namespace {

struct DescEdit {
  int picture = 0;
  int word = 0;
  uint32_t mask = 0;
  uint32_t value = 0;
};

// DPB index of one reference-table entry of every P and B slice of an H.264 picture
struct RefEdit {
  int picture = 0;
  int list = 0;
  int index = 0;
  int dpb = 0;
};

struct Options {
  std::vector<std::pair<int, std::string>> streams;
  std::map<int, std::string> checks;
  uint64_t seed = 1;
  int lat_min = 1;
  int lat_max = 20;
  int ready_pct = 100;
  std::vector<std::pair<int, int>> err_reads;
  std::vector<int> err_writes;
  std::vector<std::pair<uint64_t, uint64_t>> err_ranges;
  bool nv12 = false;
  uint64_t eng_reset_at = 0;
  uint64_t hw_reset_at = 0;
  uint64_t close_at = 0;
  int close_sid = -1;
  std::string reopen = "new";
  uint64_t max_cycles = 0;
  uint64_t switch_limit = 2000;
  int ring_entries = 16;
  int64_t data_at = -1;
  bool split_marker = false;
  bool cut_after_ff = false;
  int max_pics = 0;
  std::vector<DescEdit> desc_edits;
  std::vector<RefEdit> ref_edits;
  int crop_offset_x = 0, crop_offset_y = 0;
  // MPEG-2 streams opened without S_CFG.INTERLACED, whose buffers are stored in frame order
  std::vector<int> no_interlaced_cfg;
  bool verbose = false;
  bool trace_records = false;
  bool reg_test = false;
  bool perf_targets = false;
  PerfTargets targets;
};

[[noreturn]] void usage(const char* why) {
  fprintf(stderr,
          "error: %s\n"
          "usage: hv_sim --stream SID:FILE [--check SID:YUV] [--seed N] [--axi-lat MIN:MAX] [--ready-pct N]\n"
          "              [--err-read CLASS:N] [--err-write N] [--err-addr LO:HI] [--out nv12|tiled] [--eng-reset-at C]\n"
          "              [--hw-reset-at C] [--close-at C[:SID]] [--reopen new|same|permute] [--max-cycles N]\n"
          "              [--switch-limit N] [--data-at ADDR] [--split-marker] [--cut-after-ff]\n"
          "              [--ring N] [--max-pics N] [--reg-test] [--perf-targets CYCLES:BYTES:BEATS] [--verbose]\n"
          "              [--trace-records] [--desc-edit PIC:WORD:MASK:VALUE] [--crop-offset X:Y]\n"
          "              [--no-interlaced-cfg SID] [--ref-edit PIC:LIST:INDEX:DPB]\n",
          why);
  exit(2);
}

bool split_pair(const std::string& s, std::string& a, std::string& b) {
  size_t k = s.find(':');
  if (k == std::string::npos) return false;
  a = s.substr(0, k);
  b = s.substr(k + 1);
  return true;
}

Options parse(int argc, char** argv) {
  Options o;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg[0] == '+') continue;
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) usage(("missing value for " + arg).c_str());
      return argv[++i];
    };
    std::string a, b;
    if (arg == "--stream") {
      if (!split_pair(value(), a, b)) usage("--stream wants SID:FILE");
      o.streams.push_back({atoi(a.c_str()), b});
    } else if (arg == "--check") {
      if (!split_pair(value(), a, b)) usage("--check wants SID:YUV");
      o.checks[atoi(a.c_str())] = b;
    } else if (arg == "--seed") {
      o.seed = strtoull(value().c_str(), nullptr, 0);
    } else if (arg == "--axi-lat") {
      if (!split_pair(value(), a, b)) usage("--axi-lat wants MIN:MAX");
      o.lat_min = atoi(a.c_str());
      o.lat_max = atoi(b.c_str());
    } else if (arg == "--ready-pct") {
      o.ready_pct = atoi(value().c_str());
    } else if (arg == "--err-read") {
      if (!split_pair(value(), a, b)) usage("--err-read wants CLASS:N");
      o.err_reads.push_back({atoi(a.c_str()), atoi(b.c_str())});
    } else if (arg == "--err-addr") {
      if (!split_pair(value(), a, b)) usage("--err-addr wants LO:HI");
      o.err_ranges.push_back({strtoull(a.c_str(), nullptr, 0), strtoull(b.c_str(), nullptr, 0)});
    } else if (arg == "--err-write") {
      o.err_writes.push_back(atoi(value().c_str()));
    } else if (arg == "--out") {
      std::string v = value();
      if (v != "nv12" && v != "tiled") usage("--out wants nv12 or tiled");
      o.nv12 = v == "nv12";
    } else if (arg == "--eng-reset-at") {
      o.eng_reset_at = strtoull(value().c_str(), nullptr, 0);
    } else if (arg == "--hw-reset-at") {
      o.hw_reset_at = strtoull(value().c_str(), nullptr, 0);
    } else if (arg == "--close-at") {
      std::string v = value();
      if (split_pair(v, a, b)) {
        o.close_at = strtoull(a.c_str(), nullptr, 0);
        o.close_sid = atoi(b.c_str());
      } else {
        o.close_at = strtoull(v.c_str(), nullptr, 0);
      }
    } else if (arg == "--reopen") {
      o.reopen = value();
      if (o.reopen != "new" && o.reopen != "same" && o.reopen != "permute") usage("--reopen wants new, same or permute");
    } else if (arg == "--data-at") {
      o.data_at = strtoll(value().c_str(), nullptr, 0);
      if (o.data_at < 0 || o.data_at > 4096) usage("--data-at wants an address from 0 to 4096");
    } else if (arg == "--split-marker") {
      o.split_marker = true;
    } else if (arg == "--cut-after-ff") {
      o.cut_after_ff = true;
    } else if (arg == "--max-cycles") {
      o.max_cycles = strtoull(value().c_str(), nullptr, 0);
    } else if (arg == "--switch-limit") {
      o.switch_limit = strtoull(value().c_str(), nullptr, 0);
    } else if (arg == "--ring") {
      o.ring_entries = atoi(value().c_str());
    } else if (arg == "--max-pics") {
      o.max_pics = atoi(value().c_str());
    } else if (arg == "--desc-edit") {
      std::vector<std::string> fields;
      std::string rest = value();
      while (split_pair(rest, a, b)) {
        fields.push_back(a);
        rest = b;
      }
      fields.push_back(rest);
      DescEdit e;
      if (fields.size() == 4) {
        e.picture = atoi(fields[0].c_str());
        e.word = atoi(fields[1].c_str());
        e.mask = static_cast<uint32_t>(strtoul(fields[2].c_str(), nullptr, 0));
        e.value = static_cast<uint32_t>(strtoul(fields[3].c_str(), nullptr, 0));
      }
      if (fields.size() != 4 || e.picture < 0 || e.word < 0 || e.word > 63)
        usage("--desc-edit wants PIC:WORD:MASK:VALUE with a word from 0 to 63");
      o.desc_edits.push_back(e);
    } else if (arg == "--ref-edit") {
      RefEdit e;
      if (sscanf(value().c_str(), "%d:%d:%d:%d", &e.picture, &e.list, &e.index, &e.dpb) != 4 || e.picture < 0 ||
          e.list < 0 || e.list > 1 || e.index < 0 || e.index > 31 || e.dpb < 0 || e.dpb > 31)
        usage("--ref-edit wants PIC:LIST:INDEX:DPB with a list of 0 or 1, an index and a DPB index from 0 to 31");
      o.ref_edits.push_back(e);
    } else if (arg == "--crop-offset") {
      if (!split_pair(value(), a, b)) usage("--crop-offset wants X:Y");
      o.crop_offset_x = atoi(a.c_str());
      o.crop_offset_y = atoi(b.c_str());
    } else if (arg == "--no-interlaced-cfg") {
      o.no_interlaced_cfg.push_back(atoi(value().c_str()));
    } else if (arg == "--reg-test") {
      o.reg_test = true;
    } else if (arg == "--perf-targets") {
      if (sscanf(value().c_str(), "%lf:%lf:%lf", &o.targets.cycles_per_mb, &o.targets.ref_bytes_per_pixel,
                 &o.targets.ref_burst_beats) != 3)
        usage("--perf-targets wants CYCLES:BYTES:BEATS");
      o.perf_targets = true;
    } else if (arg == "--verbose") {
      o.verbose = true;
    } else if (arg == "--trace-records") {
      o.trace_records = true;
    } else {
      usage(("unknown option " + arg).c_str());
    }
  }
  if (o.streams.empty()) usage("no --stream given");
  for (auto& s : o.streams)
    if (s.first < 0 || s.first > 15) usage("stream id out of range");
  if (o.close_sid < 0) o.close_sid = o.streams[0].first;
  return o;
}

const char* code_name(int code) {
  static const char* names[] = {"OK", "CONCEALED", "ABORTED", "DESC_ERROR", "AXI_ERROR", "UNSUPPORTED", "FENCE_ERROR"};
  return code >= 0 && code < 7 ? names[code] : "?";
}

int code_rank(int code) {
  static const int rank[] = {0, 1, 5, 7, 4, 6, 2};
  return code >= 0 && code < 7 ? rank[code] : 8;
}

uint64_t align_up(uint64_t v, uint64_t a) { return (v + a - 1) & ~(a - 1); }

int picture_mbs(const hv::PictureJob& job) { return job.width_mbs * job.height_mbs / (job.field() ? 2 : 1); }

const char* structure_name(const hv::PictureJob& job) {
  return job.structure == hv::PIC_TOP ? " top field" : job.structure == hv::PIC_BOTTOM ? " bottom field"
                                                     : job.mbaff()                     ? " MBAFF frame"
                                                                                       : "";
}

struct Job {
  int index = 0;
  hv::PictureJob job;
  std::vector<uint8_t> desc;
  uint64_t bs_lo = 0, bs_hi = 0;
  uint64_t area_lo = 0, area_hi = 0;
  uint64_t out_luma = 0, out_chroma = 0;
  uint32_t pitch = 0;
  uint64_t buffer = 0;
  std::shared_ptr<ExpectedPic> expect;
  std::vector<hv::MbMotion> motion;
  uint32_t colocated = 0;
  // the second field of a frame writes the NV12 image of the first
  Job* first_field = nullptr;
  bool paired = false;
  hv::Completion model;
  hv::PictureJob decoded;
  bool prepared = false;
  // model state before the first decode, for a resubmission after a close or reset
  std::unique_ptr<hv::H264Model> snapshot;

  uint32_t seq = 0;
  int submissions = 0;
  bool completed = false;
  int code = -1;
  uint32_t mbs = 0, concealed = 0;
  uint64_t submit_cycle = 0, desc_read_cycle = 0, first_data_read = 0, last_b_cycle = 0, done_cycle = 0;
  uint64_t started_after = 0;
  uint64_t read_bursts = 0, read_beats = 0, ref_bytes = 0, ref_bursts = 0, ref_beats = 0;
  bool axi_error = false;
  bool desc_error_read = false;
  bool lost_descriptor = false;
  bool unpredictable = false;
  uint64_t writes = 0;
  bool watchdog = false;
  bool refused = false;
  // a --desc-edit or --ref-edit changed the picture, so it differs from ffmpeg's
  bool edited = false;
  bool desc_edited = false;

  // JPEG pictures
  bool jpeg = false;
  hv::jpeg::JpegJob jpeg_job;
  uint64_t luma_rows() const { return job.crop_height; }
  uint64_t chroma_rows() const { return jpeg ? jpeg_job.chroma_rows() : (job.crop_height + 1) / 2; }
  uint64_t chroma_columns() const { return jpeg ? jpeg_job.chroma_row_bytes() : ((job.crop_width + 1) / 2) * 2; }

  // MPEG-2 pictures, and the frame of the whole stream's display order that an output shows
  bool mpeg2 = false;
  hv::mpeg2::Job mpeg2_job;
  // the picture as the block reads it from the ring, after any --desc-edit
  hv::mpeg2::Job mpeg2_read;
  int display = -1;
  std::unique_ptr<hv::mpeg2::Model> mpeg2_snapshot;
  // bytes of ffmpeg frames before this one whose pictures a --max-pics run does not decode
  size_t skip_bytes = 0;
  std::vector<hv::mpeg2::MbInfo> mpeg2_info;
};

// a picture to decode, or a frame to output, of an MPEG-2 stream in decoding order
struct Mpeg2Event {
  bool output = false;
  int picture = 0;
  int display = 0;
};

struct StreamRun {
  int sid = 0;
  std::string path;
  std::vector<uint8_t> file;
  uint64_t file_base = 0;
  std::deque<hv::DriverEvent> events;
  std::vector<std::unique_ptr<Job>> jobs;
  std::unique_ptr<Job> staged;
  std::deque<Job*> pending;
  std::deque<Job*> resubmit;
  std::map<uint32_t, Job*> ring_job;
  std::map<int, Job*> dpb_job;
  std::deque<Job*> outputs;
  std::deque<size_t> output_skip;
  FILE* yuv = nullptr;
  int frames_out = 0;
  int width_mbs = 0, height_mbs = 0, n_dpb = 0;
  bool interlaced = false;
  uint32_t dpb_bytes = 0;
  uint64_t dpb[17] = {};
  hv::H264Model model;
  hv::StreamConfig sc;
  uint32_t next_seq = 0;
  bool closing = false;
  bool reopen_pending = false;
  std::string reopen = "new";
  bool aborted_in_close = false;
  int decode_events = 0;
  bool has_inter = false;
  ClipPerf perf;

  // a .jpg or MJPEG stream, its pictures in file order
  bool jpeg = false;
  std::vector<hv::jpeg::FilePicture> jpeg_pictures;
  std::vector<hv::jpeg::JpegJob> jpeg_jobs;
  size_t jpeg_next = 0;

  // an MPEG-2 elementary stream, recognised by its sequence header
  bool mpeg2 = false;
  hv::mpeg2::Driver mpeg2_driver;
  std::unique_ptr<hv::mpeg2::Model> mpeg2_model;
  std::deque<Mpeg2Event> mpeg2_events;
  int display_frames = 0;
  int frames_compared = 0;
  // the first picture decoded after an edited reference picture, whose frames no longer follow ffmpeg
  int drift_from = -1;
  // frame rows of each H.264 motion store (bit 0 even, bit 1 odd) that a refused picture left as memory
  // that no reference picture wrote
  int colocated_undefined[17] = {};
};

class Harness {
 public:
  Harness(const Options& opt, VerilatedContext* context);
  int run();

 private:
  bool load_stream(StreamRun& s);
  bool load_jpeg_stream(StreamRun& s);
  void prepare_jpeg(StreamRun& s, Job& j);
  bool submit_jpeg(StreamRun& s, Job& j);
  bool advance_jpeg(StreamRun& s);
  bool compare_jpeg_output(StreamRun& s, Job& j);
  bool load_mpeg2_stream(StreamRun& s);
  void prepare_mpeg2(StreamRun& s, Job& j);
  bool submit_mpeg2(StreamRun& s, Job& j);
  void model_mpeg2(StreamRun& s, Job& j, uint32_t entry);
  void drop_mpeg2(StreamRun& s, Job& j);
  void model_buffer_from_memory(StreamRun& s, const Job& j, const hv::mpeg2::Job& job);
  void load_planes(const StreamRun& s, uint64_t base, int width_mbs, int height_mbs, int parity, hv::Frame& f);
  bool buffer_still_written(StreamRun& s, const Job& j, uint64_t base, bool field, int structure, bool reference_only);
  void model_h264(StreamRun& s, Job& j, uint32_t entry);
  void h264_buffer_from_memory(StreamRun& s, const Job& j);
  void drop_h264(StreamRun& s, Job& j);
  bool advance_mpeg2(StreamRun& s);
  bool compare_mpeg2_output(StreamRun& s, Job& j);
  void edit_descriptor(StreamRun& s, Job& j);
  bool open_stream(StreamRun& s, bool new_buffers);
  void prepare(StreamRun& s, Job& j);
  bool submit(StreamRun& s, Job& j);
  bool advance(StreamRun& s);
  bool service_completions(bool force);
  void on_completion(StreamRun& s, const HvPoll& p);
  void check_output_buffer(StreamRun& s, Job& j);
  void check_motion_store(StreamRun& s, Job& j);
  void check_reference_reads(StreamRun& s, Job& j);
  bool compare_output(StreamRun& s, Job& j);
  void read_picture(const StreamRun& s, const Job& j, std::vector<uint8_t>& y, std::vector<uint8_t>& u,
                    std::vector<uint8_t>& v);
  bool wait_in_flight(int sid);
  void register_test();
  void do_engine_reset();
  void do_hw_reset();
  void do_close(StreamRun& s, const std::string& reopen);
  void finish_close(StreamRun& s);
  void reassign_buffers(StreamRun& s);
  void per_cycle();
  void check_dpb_read(const AxiRead& r);
  void report_clip(const StreamRun& s);
  void fail(const std::string& what);
  Job* job_at(uint64_t addr, int& sid, bool& in_flight_only);
  int job_stream(const Job* j) const {
    for (auto& sp : streams_)
      for (auto& owned : sp->jobs)
        if (owned.get() == j) return sp->sid;
    return -1;
  }
  bool done() const;
  uint64_t bound(const Job& j) const {
    uint64_t per_mb = j.job.cabac ? HV_PIC_CYCLES_PER_MB_CABAC : HV_PIC_CYCLES_PER_MB;
    return per_mb * static_cast<uint64_t>(picture_mbs(j.job)) + HV_PIC_CYCLES_CONSTANT;
  }

  Options opt_;
  VerilatedContext* context_;
  Memory memory_;
  Allocator alloc_;
  std::mt19937_64 rng_;
  std::unique_ptr<Sim> sim_;
  std::unique_ptr<HvDriver> drv_;
  MbChecker checker_;
  RefReadChecker cache_check_;
  std::vector<std::unique_ptr<StreamRun>> streams_;
  std::map<int, StreamRun*> by_sid_;
  std::vector<std::string> failures_;

  std::map<int, std::deque<Job*>> b_owner_;
  uint64_t last_b_cycle_ = 0;
  Job* last_data_job_ = nullptr;
  bool reset_since_data_ = false;
  std::vector<uint64_t> switches_;
  std::vector<double> cycles_per_mb_;
  int aborts_allowed_ = 0;
  bool keep_snapshots_ = false;
  bool data_at_read_ = false;
  // the first marker of the first JPEG picture with --split-marker, its first FF (a fill byte where it has
  // any) the last byte of a 16-byte unit
  uint64_t split_addr_ = 0;
  bool split_read_ = false;
  bool eng_reset_done_ = false, hw_reset_done_ = false, close_done_ = false;
  int pictures_checked_ = 0;
  uint64_t last_completion_ = 0;
  uint64_t last_axi_activity_ = 0;
  // a FENCE_ERROR record popped in the last service, and one whose IRQ_STATUS.ERROR is still to be seen
  bool fence_popped_ = false;
  bool fence_unflagged_ = false;
  // a decode that moves no data for this long is stuck, far beyond the parse stage's limit per macroblock
  static constexpr uint64_t kQuietLimit = 200000;
  bool stop_ = false;
  int frames_checked_ = 0;
  int frames_skipped_ = 0;
  // the avc build leaves MPEG-2 out, so its descriptors complete with UNSUPPORTED
  bool avc_build_ = false;
  uint32_t build_ = 0;
  double lowest_psnr_ = 99.0;
};

Harness::Harness(const Options& opt, VerilatedContext* context) : opt_(opt), rng_(opt.seed), context_(context) {
  AxiConfig cfg;
  cfg.lat_min = opt.lat_min;
  cfg.lat_max = opt.lat_max;
  cfg.ready_pct = opt.ready_pct;
  cfg.seed = opt.seed;
  cfg.data_bytes = 16;
  keep_snapshots_ = opt.eng_reset_at || opt.close_at || opt.hw_reset_at;
  sim_.reset(new Sim(context, memory_, cfg));
  drv_.reset(new HvDriver(*sim_, memory_, alloc_));
  g_checker = &checker_;
  checker_.trace = opt.trace_records;
#ifdef HV_TB_NO_MONITORS
  checker_.monitors = false;
#endif
  for (auto& e : opt.err_reads) sim_->axi().inject_read_error(e.first, e.second);
  for (int n : opt.err_writes) sim_->axi().inject_write_error(n);
  for (auto& r : opt.err_ranges) {
    AxiErrorRange range;
    range.lo = r.first;
    range.hi = r.second;
    sim_->axi().inject_range_error(range);
  }
}

void Harness::fail(const std::string& what) {
  if (failures_.size() < 50) printf("FAIL %s\n", what.c_str());
  failures_.push_back(what);
}

bool Harness::load_stream(StreamRun& s) {
  FILE* f = fopen(s.path.c_str(), "rb");
  if (!f) {
    fail("cannot open " + s.path);
    return false;
  }
  uint8_t buf[65536];
  size_t n;
  while ((n = fread(buf, 1, sizeof buf, f)) > 0) s.file.insert(s.file.end(), buf, buf + n);
  fclose(f);
  s.file_base = alloc_.alloc(s.file.size() + 64, 16);
  memory_.write(s.file_base, s.file.data(), s.file.size());
  if (s.file.size() >= 2 && s.file[0] == 0xFF && s.file[1] == 0xD8) return load_jpeg_stream(s);
  if (s.file.size() >= 4 && s.file[0] == 0 && s.file[1] == 0 && s.file[2] == 1 && s.file[3] == 0xB3)
    return load_mpeg2_stream(s);
  MemoryReader reader(memory_);
  hv::H264Driver parser;
  for (const auto& nal : hv::split_annexb(s.file.data(), s.file.size(), s.file_base)) parser.push_nal(reader, nal);
  parser.flush();
  for (const auto& line : parser.log) printf("stream %d parser: %s\n", s.sid, line.c_str());
  int decodes = 0;
  for (auto& ev : parser.events) {
    // ffmpeg writes no frame for an unpaired field
    if (ev.kind == hv::DriverEvent::OUTPUT && (ev.out.fields_missing[0] || ev.out.fields_missing[1])) continue;
    if (ev.kind == hv::DriverEvent::DECODE) {
      if (opt_.max_pics && decodes >= opt_.max_pics) continue;
      ++decodes;
      for (const auto& sl : ev.job.slices) s.has_inter |= sl.slice_type != hv::SLICE_I;
      s.width_mbs = std::max(s.width_mbs, ev.job.width_mbs);
      s.height_mbs = std::max(s.height_mbs, ev.job.height_mbs);
      s.n_dpb = std::max(s.n_dpb, ev.job.target_dpb + 1);
      s.interlaced |= ev.job.interlaced;
    }
    s.events.push_back(ev);
  }
  if (opt_.max_pics) {
    // keep outputs of decoded pictures only
    std::deque<hv::DriverEvent> kept;
    int seen = 0;
    std::map<int, int> live;
    size_t skip = 0;
    for (auto& ev : s.events) {
      if (ev.kind == hv::DriverEvent::DECODE) {
        if (seen++ >= opt_.max_pics) continue;
        live[ev.job.target_dpb]++;
        kept.push_back(ev);
      } else if (live[ev.out.dpb] > 0) {
        live[ev.out.dpb]--;
        kept.push_back(ev);
        s.output_skip.push_back(skip);
        skip = 0;
      } else {
        size_t w = ev.out.crop_width, h = ev.out.crop_height;
        skip += w * h + 2 * ((w + 1) / 2) * ((h + 1) / 2);
      }
    }
    s.events = kept;
  }
  s.decode_events = decodes;
  if (!decodes) {
    fail("stream " + std::to_string(s.sid) + ": no picture to decode in " + s.path);
    return false;
  }
  if (s.n_dpb < 1) s.n_dpb = 1;
  return true;
}

// a .jpg file or an MJPEG file of concatenated pictures, recognised by its SOI
bool Harness::load_jpeg_stream(StreamRun& s) {
  s.jpeg = true;
  std::string error;
  if (!hv::jpeg::split_pictures(s.file, s.jpeg_pictures, error)) {
    fail("stream " + std::to_string(s.sid) + ": " + s.path + ": " + error);
    return false;
  }
  if (opt_.max_pics && s.jpeg_pictures.size() > static_cast<size_t>(opt_.max_pics)) s.jpeg_pictures.resize(opt_.max_pics);
  for (size_t p = 0; p < s.jpeg_pictures.size(); ++p) {
    hv::jpeg::JpegJob job;
    if (!hv::jpeg::job_from_headers(s.file, s.jpeg_pictures[p], job, error)) {
      fail("stream " + std::to_string(s.sid) + " picture " + std::to_string(p) + ": " + s.path +
           " cannot be described by a JPEG descriptor: " + error);
      return false;
    }
    s.width_mbs = std::max(s.width_mbs, job.width_mbs);
    s.height_mbs = std::max(s.height_mbs, job.height_mbs);
    s.jpeg_jobs.push_back(job);
  }
  s.decode_events = static_cast<int>(s.jpeg_jobs.size());
  s.n_dpb = 0;
  printf("stream %d: %zu JPEG pictures, S_SIZE %dx%d macroblocks\n", s.sid, s.jpeg_jobs.size(), s.width_mbs,
         s.height_mbs);
  return true;
}

bool Harness::open_stream(StreamRun& s, bool new_buffers) {
  uint32_t bytes = drv_->dpb_bytes(s.sid, s.width_mbs, s.height_mbs);
  if (bytes != HV_DPB_BYTES(s.width_mbs, s.height_mbs)) {
    char buf[128];
    snprintf(buf, sizeof buf, "stream %d S_DPB_BYTES reads %u, expected %u", s.sid, bytes,
             HV_DPB_BYTES(s.width_mbs, s.height_mbs));
    fail(buf);
    bytes = HV_DPB_BYTES(s.width_mbs, s.height_mbs);
  }
  s.dpb_bytes = bytes;
  if (new_buffers || !s.dpb[0])
    for (int i = 0; i < s.n_dpb; ++i) s.dpb[i] = alloc_.alloc(bytes, 256);
  s.sc = hv::StreamConfig();
  s.sc.std = s.jpeg ? HV_STD_JPEG : s.mpeg2 ? HV_STD_MPEG2 : HV_STD_H264;
  s.sc.out_fmt = opt_.nv12 || s.jpeg ? 1 : 0;
  s.sc.n_dpb = s.n_dpb;
  s.sc.width_mbs = s.width_mbs;
  s.sc.height_mbs = s.height_mbs;
  s.sc.interlaced = s.interlaced;
  if (!drv_->open(s.sid, static_cast<int>(s.sc.std), s.width_mbs, s.height_mbs, s.dpb, s.n_dpb, s.sc.out_fmt,
                  opt_.ring_entries, s.interlaced)) {
    fail("stream " + std::to_string(s.sid) + ": open failed");
    return false;
  }
  s.next_seq = 0;
  s.ring_job.clear();
  return true;
}

void Harness::prepare(StreamRun& s, Job& j) {
  // move the picture's NAL units to a region of their own
  uint64_t lo = ~0ull, hi = 0;
  for (const auto& sl : j.job.slices) {
    lo = std::min(lo, sl.nal_addr ? sl.nal_addr : sl.data_addr);
    hi = std::max(hi, sl.end_addr);
  }

  // With --data-at the first picture's slice data starts at a fixed low
  // address. The header bytes before it are not copied, because the block
  // reads no byte below the data address except the emulation-prevention
  // lead-in, of which no byte exists below address 0.
  bool fixed = opt_.data_at >= 0 && s.sid == opt_.streams.front().first && j.index == 0;
  if (fixed) lo = j.job.slices.front().data_addr;
  uint64_t base = fixed ? static_cast<uint64_t>(opt_.data_at) : alloc_.alloc(hi - lo + 64, 16) + (rng_() % 16);
  std::vector<uint8_t> bytes(hi - lo);
  memory_.read(lo, bytes.data(), bytes.size());
  memory_.write(base, bytes.data(), bytes.size());
  if (fixed)
    for (uint64_t k = 1; k <= base; ++k) memory_.write8(base - k, memory_.read8(lo - k));
  int64_t delta = static_cast<int64_t>(base) - static_cast<int64_t>(lo);
  for (auto& sl : j.job.slices) {
    sl.data_addr += delta;
    sl.end_addr += delta;
    if (sl.nal_addr) sl.nal_addr += delta;
  }
  j.bs_lo = base;
  j.bs_hi = base + bytes.size();

  // tables and slice list
  j.area_lo = alloc_.alloc(4096 + j.job.slices.size() * (HV_SLICE_ENTRY_BYTES + HV_REF_TABLE_BYTES), 16) +
              16 * (rng_() % 8);
  j.job.std = HV_STD_H264;
  if (opt_.nv12 && j.first_field) {
    j.pitch = j.first_field->pitch;
    j.out_luma = j.first_field->out_luma;
    j.out_chroma = j.first_field->out_chroma;
    j.job.out_luma = j.out_luma;
    j.job.out_chroma = j.out_chroma;
    j.job.out_pitch = j.pitch;
  } else if (opt_.nv12) {
    j.pitch = static_cast<uint32_t>(align_up(j.job.crop_width, 16) + 16 * (rng_() % 2));
    j.out_luma = alloc_.alloc(static_cast<uint64_t>(j.pitch) * j.job.crop_height, 16);
    j.out_chroma = alloc_.alloc(static_cast<uint64_t>(j.pitch) * ((j.job.crop_height + 1) / 2), 16);
    j.job.out_luma = j.out_luma;
    j.job.out_chroma = j.out_chroma;
    j.job.out_pitch = j.pitch;
  }
  // reference-table edits, which the co-located map and D_COLOC follow
  for (const RefEdit& e : opt_.ref_edits) {
    if (e.picture != j.index || s.sid != opt_.streams.front().first) continue;
    int edited = 0;
    for (auto& sl : j.job.slices) {
      hv::RefEntry& entry = sl.ref_list[e.list][e.index];
      if (sl.slice_type == hv::SLICE_I || (e.list == 1 && sl.slice_type != hv::SLICE_B) || !entry.valid) continue;
      printf("stream %d picture %d slice %d RefPicList%d[%d] DPB index %d set to %d\n", s.sid, j.index, sl.slice_num,
             e.list, e.index, entry.dpb, e.dpb);
      entry.dpb = e.dpb;
      ++edited;
    }
    if (!edited)
      fail("stream " + std::to_string(s.sid) + " picture " + std::to_string(j.index) + " has no RefPicList" +
           std::to_string(e.list) + "[" + std::to_string(e.index) + "] for --ref-edit");
    j.edited = true;
  }

  uint64_t a = j.area_lo;
  if (j.job.scaling_flat()) {
    j.job.scaling_addr = 0;
  } else {
    j.job.scaling_addr = a;
    auto t = hv::scaling_table_bytes(j.job);
    memory_.write(a, t.data(), t.size());
    a += HV_SCALING_TABLE_BYTES;
  }
  for (auto& sl : j.job.slices) {
    if (sl.slice_type == hv::SLICE_I) {
      sl.ref_table = 0;
      continue;
    }
    sl.ref_table = a;
    auto t = hv::ref_table_bytes(j.job, sl);
    memory_.write(a, t.data(), t.size());
    a += HV_REF_TABLE_BYTES;
  }
  j.job.slice_list_addr = a;
  for (auto& sl : j.job.slices) {
    auto e = hv::slice_entry_bytes(sl);
    memory_.write(a, e.data(), e.size());
    a += HV_SLICE_ENTRY_BYTES;
  }
  j.area_hi = a;
  j.job.bs_addr = j.bs_lo;
  j.job.bs_len = static_cast<uint32_t>(j.bs_hi - j.bs_lo);
  j.job.bs_bit = 0;
  j.desc = hv::descriptor_bytes(j.job);
  edit_descriptor(s, j);
  std::string picture = "stream " + std::to_string(s.sid) + " picture " + std::to_string(j.index);
  if (!hv::colocated_word(j.job, j.colocated))
    fail(picture + ": B slices name different RefPicList1[0] pictures, D_COLOC holds the first");
  for (const auto& sl : j.job.slices)
    if ((j.colocated & HV_D_COLOC_VALID) && sl.slice_type != hv::SLICE_B) {
      printf("%s: D_COLOC with slices other than B, which this build does not decode yet\n", picture.c_str());
      break;
    }
  j.prepared = true;
}

// The slice entry covers the entropy-coded data from the byte after SOS to
// one past EOI, which is all the block reads of the picture, so only those
// bytes are placed. With --data-at the header bytes below a low data address
// are placed as well, as they lie in the file.
void Harness::prepare_jpeg(StreamRun& s, Job& j) {
  hv::jpeg::JpegJob& job = j.jpeg_job;
  const hv::jpeg::FilePicture& where = s.jpeg_pictures[static_cast<size_t>(j.index)];
  uint64_t bytes = where.end - where.data;
  const uint64_t placed = bytes;
  bool first = s.sid == opt_.streams.front().first && j.index == 0;

  // With --cut-after-ff the end address falls between a stuffed FF and its 00, where an MCU ends
  // inside the FF. The bytes after it stay in memory.
  if (first && opt_.cut_after_ff) {
    std::vector<uint8_t> file(s.file.begin() + static_cast<long>(where.start), s.file.begin() + static_cast<long>(where.end));
    std::vector<uint8_t> stored(s.file.begin() + static_cast<long>(where.data), s.file.begin() + static_cast<long>(where.end));
    hv::jpeg::Picture picture;
    std::string error;
    if (!hv::jpeg::parse(file, picture, error)) error = "--cut-after-ff cannot parse the picture: " + error;
    size_t cut = error.empty() ? hv::jpeg::cut_after_stuffed_ff(picture, stored) : 0;
    if (!cut) {
      fail("stream " + std::to_string(s.sid) + " picture 0: " +
           (error.empty() ? "--cut-after-ff finds no stuffed FF in which an MCU ends" : error));
    } else {
      bytes = cut;
      printf("stream %d picture 0: end address one past the stuffed FF at byte %zu of %" PRIu64 " of the scan data\n",
             s.sid, cut - 1, placed);
    }
  }
  uint64_t base = 0;
  if (first && opt_.split_marker) {
    // fill bytes belong to the marker, so a run of them is split after its first FF
    uint64_t offset = 0;
    while (offset + 1 < bytes && !(s.file[where.data + offset] == 0xFF && s.file[where.data + offset + 1] != 0x00))
      ++offset;
    uint64_t code = offset + 1;
    while (code < bytes && s.file[where.data + code] == 0xFF) ++code;
    if (code >= bytes) fail("stream " + std::to_string(s.sid) + " picture 0: --split-marker finds no marker");
    base = 2048 + (15 - offset % 16);
    split_addr_ = base + offset;
    printf("stream %d picture 0: marker FF%02X of the entropy-coded data at 0x%" PRIx64 " with %" PRIu64
           " fill bytes, its first FF the last byte of a beat\n",
           s.sid, s.file[where.data + code], split_addr_, code - offset - 1);
  } else if (first && opt_.data_at >= 0) {
    base = static_cast<uint64_t>(opt_.data_at);
  } else {
    base = alloc_.alloc(placed + 64, 16) + (rng_() % 16);
  }
  memory_.write(base, s.file.data() + where.data, placed);
  if (first && !opt_.split_marker && opt_.data_at >= 0)
    for (uint64_t k = 1; k <= base && k <= where.data; ++k) memory_.write8(base - k, s.file[where.data - k]);
  job.data_addr = base;
  job.end_addr = base + bytes;
  job.bs_addr = base;
  job.bs_len = static_cast<uint32_t>(bytes);
  j.bs_lo = base;
  j.bs_hi = base + bytes;

  // tables, slice list and output
  j.area_lo = alloc_.alloc(hv::jpeg::QUANT_TABLE_BYTES + hv::jpeg::HUFF_TABLE_BYTES + HV_SLICE_ENTRY_BYTES + 64, 16) +
              16 * (rng_() % 4);
  job.quant_addr = j.area_lo;
  job.huff_addr = job.quant_addr + hv::jpeg::QUANT_TABLE_BYTES;
  job.slice_list_addr = job.huff_addr + hv::jpeg::HUFF_TABLE_BYTES;
  job.slice_count = 1;
  j.area_hi = job.slice_list_addr + HV_SLICE_ENTRY_BYTES;
  auto put = [&](uint64_t a, const std::vector<uint8_t>& v) { memory_.write(a, v.data(), v.size()); };
  put(job.quant_addr, hv::jpeg::quant_table_bytes(job));
  put(job.huff_addr, hv::jpeg::huff_table_bytes(job));
  put(job.slice_list_addr, hv::jpeg::slice_entry_bytes(job));
  j.pitch = static_cast<uint32_t>(align_up(std::max(job.width, job.chroma_row_bytes()), 16) + 16 * (rng_() % 2));
  j.out_luma = alloc_.alloc(static_cast<uint64_t>(j.pitch) * job.height, 16);
  j.out_chroma = job.chroma_rows() ? alloc_.alloc(static_cast<uint64_t>(j.pitch) * job.chroma_rows(), 16) : 0;
  job.out_luma = j.out_luma;
  job.out_chroma = j.out_chroma;
  job.out_pitch = j.pitch;
  j.desc = hv::jpeg::descriptor_bytes(job);
  edit_descriptor(s, j);

  // the fields that the harness reads for every standard, counted in MCUs
  j.job = hv::PictureJob();
  j.job.std = HV_STD_JPEG;
  j.job.width_mbs = job.mcu_columns();
  j.job.height_mbs = job.mcu_rows();
  j.job.pic_mbs = job.mcus();
  j.job.crop_width = job.width;
  j.job.crop_height = job.height;
  j.job.out_luma = j.out_luma;
  j.job.out_chroma = j.out_chroma;
  j.job.out_pitch = j.pitch;
  j.job.slice_list_addr = job.slice_list_addr;
  j.job.chroma = job.sampling;
  j.prepared = true;
}

bool Harness::submit_jpeg(StreamRun& s, Job& j) {
  if (!j.prepared) prepare_jpeg(s, j);
  uint32_t entry = drv_->tail(s.sid);
  if (!drv_->submit(s.sid, j.desc.data())) return false;
  s.ring_job[entry] = &j;
  j.seq = s.next_seq++;
  j.submissions++;
  j.completed = false;
  j.code = -1;
  j.submit_cycle = sim_->cycle();
  j.desc_read_cycle = j.first_data_read = j.last_b_cycle = j.started_after = 0;
  j.read_bursts = j.read_beats = j.ref_bytes = j.ref_bursts = j.ref_beats = 0;
  j.writes = 0;
  s.pending.push_back(&j);

  // reference decode of the descriptor as the block reads it from the ring
  MemoryReader reader(memory_);
  hv::jpeg::DecodedPicture decoded;
  hv::jpeg::JpegJob read_back;
  j.model = hv::jpeg::hw_decode(reader, drv_->entry_addr(s.sid, entry), s.sc, &decoded, &read_back);
  auto expect = std::make_shared<ExpectedPic>();
  expect->stream = s.sid;
  expect->seq = j.seq;
  expect->picture = j.index;
  expect->jpeg = true;
  expect->seed = opt_.seed;
  expect->sampling = j.jpeg_job.sampling;
  expect->luma_blocks = j.jpeg_job.luma_blocks();
  expect->chroma_rows = j.jpeg_job.chroma_rows();
  expect->chroma_width = j.jpeg_job.chroma_width();
  expect->chroma = j.jpeg_job.sampling ? 1 : 0;
  expect->width_mbs = j.jpeg_job.mcu_columns();
  expect->height_mbs = j.jpeg_job.mcu_rows();
  expect->pic_mbs = j.jpeg_job.mcus();
  expect->tiled = false;
  expect->nv12 = false;
  expect->out_luma = j.out_luma;
  expect->out_chroma = j.out_chroma;
  expect->pitch = j.pitch;
  expect->crop_w = j.jpeg_job.width;
  expect->crop_h = j.jpeg_job.height;
  bool decoded_ok = j.model.status == hv::STATUS_OK || j.model.status == hv::STATUS_CONCEALED;
  j.refused = !decoded_ok;

  // the expectation, the write checks and the ffmpeg comparison follow the picture as placed
  const hv::jpeg::JpegJob& placed = j.jpeg_job;
  if (j.edited && decoded_ok &&
      (read_back.width != placed.width || read_back.height != placed.height || read_back.sampling != placed.sampling ||
       read_back.out_luma != placed.out_luma || read_back.out_chroma != placed.out_chroma ||
       read_back.out_pitch != placed.out_pitch))
    fail("stream " + std::to_string(s.sid) + " picture " + std::to_string(j.index) +
         ": --desc-edit changed the size, sampling or output of a JPEG picture that the model decodes");
  expect->check_mbs = decoded_ok && !j.unpredictable;
  expect->check_pixels = decoded_ok && !j.unpredictable;
  expect->mbs = std::move(decoded.records);
  expect->frame = std::move(decoded.frame);
  j.expect = expect;
  checker_.expect(expect);
  if (j.submissions == 1) s.outputs.push_back(&j);
  if (opt_.verbose || j.model.status != hv::STATUS_OK) {
    printf("submit stream %d picture %d seq %u entry %u JPEG %dx%d %s restart %d model %s MCUs %d concealed %d\n", s.sid,
           j.index, j.seq, entry, j.jpeg_job.width, j.jpeg_job.height, hv::jpeg::sampling_name(j.jpeg_job.sampling),
           j.jpeg_job.restart_interval, code_name(j.model.status), j.model.mbs, j.model.concealed);
    for (const auto& e : j.model.errors) printf("  model: %s\n", e.c_str());
  }
  return true;
}

bool Harness::advance_jpeg(StreamRun& s) {
  bool progress = false;
  while (!s.resubmit.empty()) {
    if (!submit_jpeg(s, *s.resubmit.front())) return progress;
    s.resubmit.pop_front();
    progress = true;
  }
  while (s.jpeg_next < s.jpeg_jobs.size()) {
    if (!s.staged) {
      s.staged.reset(new Job());
      s.staged->index = static_cast<int>(s.jpeg_next);
      s.staged->jpeg = true;
      s.staged->jpeg_job = s.jpeg_jobs[s.jpeg_next];
    }
    if (!submit_jpeg(s, *s.staged)) break;
    s.jobs.push_back(std::move(s.staged));
    ++s.jpeg_next;
    progress = true;
  }
  while (!s.outputs.empty() && s.outputs.front()->completed) {
    compare_jpeg_output(s, *s.outputs.front());
    s.outputs.pop_front();
    progress = true;
  }
  return progress;
}

// The IDCT is not normative, so a picture is held to 45 dB against ffmpeg
// per plane, and bit-exactness is checked against the model elsewhere.
bool Harness::compare_jpeg_output(StreamRun& s, Job& j) {
  int frame = s.frames_out++;
  if (!s.yuv) return true;
  const hv::jpeg::JpegJob& job = j.jpeg_job;
  size_t luma = static_cast<size_t>(job.width) * job.height;
  size_t chroma = static_cast<size_t>(job.chroma_width()) * job.chroma_rows();
  std::vector<uint8_t> ref(luma + 2 * chroma), seen(ref.size());
  if (fread(ref.data(), 1, ref.size(), s.yuv) != ref.size()) {
    fail("stream " + std::to_string(s.sid) + ": reference yuv ends before output picture " + std::to_string(frame));
    return false;
  }
  if (!j.expect->check_pixels || (j.code != HV_CODE_OK && j.code != HV_CODE_AXI_ERROR) || j.edited) {
    ++frames_skipped_;
    return true;
  }
  for (int r = 0; r < job.height; ++r) memory_.read(j.out_luma + static_cast<uint64_t>(r) * j.pitch, &seen[r * job.width], job.width);
  for (int r = 0; r < job.chroma_rows(); ++r)
    for (int c = 0; c < job.chroma_width(); ++c) {
      uint64_t a = j.out_chroma + static_cast<uint64_t>(r) * j.pitch + 2 * c;
      seen[luma + r * job.chroma_width() + c] = memory_.read8(a);
      seen[luma + chroma + r * job.chroma_width() + c] = memory_.read8(a + 1);
    }
  static const char* names[3] = {"luma", "cb", "cr"};
  bool ok = true;
  for (int p = 0; p < (chroma ? 3 : 1); ++p) {
    size_t at = p ? luma + (p - 1) * chroma : 0, n = p ? chroma : luma;
    double sum = 0;
    for (size_t k = 0; k < n; ++k) {
      double d = static_cast<double>(seen[at + k]) - ref[at + k];
      sum += d * d;
    }
    double psnr = sum ? 10.0 * std::log10(255.0 * 255.0 * n / sum) : 99.0;
    if (psnr < 45.0) {
      char buf[200];
      snprintf(buf, sizeof buf, "stream %d seed %" PRIu64 " JPEG picture %d %s PSNR %.2f dB against ffmpeg, below 45", s.sid,
               opt_.seed, j.index, names[p], psnr);
      fail(buf);
      ok = false;
    }
  }
  if (ok) ++frames_checked_;
  return ok;
}

// An MPEG-2 elementary stream: its pictures in decoding order and its frames
// in display order. With --max-pics only the frames whose pictures are all
// decoded are output, each compared with the ffmpeg frame at its position in
// the whole stream.
bool Harness::load_mpeg2_stream(StreamRun& s) {
  s.mpeg2 = true;
  s.mpeg2_model.reset(new hv::mpeg2::Model());
  hv::mpeg2::Driver& driver = s.mpeg2_driver;
  std::string error;
  if (!driver.parse(s.file.data(), s.file.size(), s.file_base, error)) {
    fail("stream " + std::to_string(s.sid) + ": " + s.path + ": " + error);
    return false;
  }
  for (const auto& line : driver.log) printf("stream %d parser: %s\n", s.sid, line.c_str());
  const auto& jobs = driver.jobs;
  size_t count = jobs.size();
  if (opt_.max_pics && count > static_cast<size_t>(opt_.max_pics)) count = static_cast<size_t>(opt_.max_pics);

  // the picture that last wrote each DPB frame, which completes it when it is output
  std::vector<int> last_into(17, -1);
  auto output = [&](int dpb) {
    if (dpb < 0 || dpb > 16) return;
    int picture = last_into[dpb];
    int display = s.display_frames++;
    if (picture < 0 || static_cast<size_t>(picture) >= count) return;
    Mpeg2Event ev;
    ev.output = true;
    ev.picture = picture;
    ev.display = display;
    s.mpeg2_events.push_back(ev);
  };
  for (size_t i = 0; i < jobs.size(); ++i) {
    const hv::mpeg2::Job& job = jobs[i];
    if (i < count) {
      Mpeg2Event ev;
      ev.picture = static_cast<int>(i);
      s.mpeg2_events.push_back(ev);
      s.width_mbs = std::max(s.width_mbs, job.width_mbs);
      s.height_mbs = std::max(s.height_mbs, job.height_mbs);
      s.n_dpb = std::max({s.n_dpb, job.target_dpb + 1, job.forward_dpb + 1, job.backward_dpb + 1,
                          job.conceal_ref_valid ? job.conceal_ref_dpb + 1 : 0});
      s.interlaced |= job.interlaced;
      s.has_inter |= job.picture_coding_type != hv::mpeg2::CODING_I;
    }
    if (job.target_dpb >= 0 && job.target_dpb < 17) last_into[job.target_dpb] = static_cast<int>(i);
    output(job.output_after);
  }
  output(driver.final_output);
  // field pictures of such a stream complete with DESC_ERROR, as the model decides
  const bool frame_order = std::count(opt_.no_interlaced_cfg.begin(), opt_.no_interlaced_cfg.end(), s.sid) > 0;
  if (frame_order) s.interlaced = false;
  s.decode_events = static_cast<int>(count);
  if (!count) {
    fail("stream " + std::to_string(s.sid) + ": no MPEG-2 picture to decode in " + s.path);
    return false;
  }
  printf("stream %d: MPEG-2 %dx%d %s, %zu of %zu pictures, %d frames in display order, S_SIZE %dx%d macroblocks%s\n",
         s.sid, driver.sequence.horizontal_size, driver.sequence.vertical_size,
         driver.sequence.progressive_sequence ? "progressive" : "interlaced", count, jobs.size(), s.display_frames,
         s.width_mbs, s.height_mbs, frame_order ? ", opened without S_CFG.INTERLACED" : "");
  return true;
}

// The slice entry covers the picture's slices from the first slice start
// code, which is all the block reads of the picture, so only those bytes
// are placed.
void Harness::prepare_mpeg2(StreamRun& s, Job& j) {
  hv::mpeg2::Job& job = j.mpeg2_job;
  job.crop_x += opt_.crop_offset_x;
  job.crop_y += opt_.crop_offset_y;
  job.crop_width -= opt_.crop_offset_x;
  job.crop_height -= opt_.crop_offset_y;
  uint64_t lo = job.data_addr, bytes = job.end_addr - job.data_addr;
  bool fixed = opt_.data_at >= 0 && s.sid == opt_.streams.front().first && j.index == 0;
  uint64_t base = fixed ? static_cast<uint64_t>(opt_.data_at) : alloc_.alloc(bytes + 64, 16) + (rng_() % 16);
  std::vector<uint8_t> copy(bytes);
  memory_.read(lo, copy.data(), copy.size());
  memory_.write(base, copy.data(), copy.size());
  job.data_addr = job.bs_addr = base;
  job.end_addr = base + bytes;
  job.bs_len = static_cast<uint32_t>(bytes);
  j.bs_lo = base;
  j.bs_hi = base + bytes;

  // matrices, slice entry and output
  j.area_lo = alloc_.alloc(128 + HV_SLICE_ENTRY_BYTES + 64, 16) + 16 * (rng_() % 4);
  job.quant_addr = j.area_lo;
  job.slice_list_addr = job.quant_addr + 128;
  j.area_hi = job.slice_list_addr + HV_SLICE_ENTRY_BYTES;
  auto put = [&](uint64_t a, const std::vector<uint8_t>& v) { memory_.write(a, v.data(), v.size()); };
  put(job.quant_addr, hv::mpeg2_quant_table_bytes(job));
  put(job.slice_list_addr, hv::mpeg2_slice_entry_bytes(job));
  if (opt_.nv12 && j.first_field) {
    j.pitch = j.first_field->pitch;
    j.out_luma = j.first_field->out_luma;
    j.out_chroma = j.first_field->out_chroma;
  } else if (opt_.nv12) {
    j.pitch = static_cast<uint32_t>(align_up(job.crop_width, 16) + 16 * (rng_() % 2));
    j.out_luma = alloc_.alloc(static_cast<uint64_t>(j.pitch) * job.crop_height, 16);
    j.out_chroma = alloc_.alloc(static_cast<uint64_t>(j.pitch) * ((job.crop_height + 1) / 2), 16);
  }
  job.out_luma = j.out_luma;
  job.out_chroma = j.out_chroma;
  job.out_pitch = j.pitch;
  j.desc = hv::mpeg2_descriptor_bytes(job);
  edit_descriptor(s, j);

  // the fields that the harness reads for every standard
  j.job = hv::PictureJob();
  j.job.std = HV_STD_MPEG2;
  j.job.width_mbs = job.width_mbs;
  j.job.height_mbs = job.height_mbs;
  j.job.structure = job.structure;
  j.job.interlaced = job.interlaced;
  j.job.reference = job.reference;
  j.job.target_dpb = job.target_dpb;
  j.job.crop_x = job.crop_x;
  j.job.crop_y = job.crop_y;
  j.job.crop_width = job.crop_width;
  j.job.crop_height = job.crop_height;
  j.job.out_luma = j.out_luma;
  j.job.out_chroma = j.out_chroma;
  j.job.out_pitch = j.pitch;
  j.job.slice_list_addr = job.slice_list_addr;
  j.job.chroma = 1;
  j.prepared = true;
}

// Descriptor words changed after serialising, for the validation and
// reference-index rules. The model reads the edited descriptor back from the
// ring, so its status and output follow the edit.
void Harness::edit_descriptor(StreamRun& s, Job& j) {
  if (s.sid != opt_.streams.front().first) return;
  for (const DescEdit& e : opt_.desc_edits) {
    if (e.picture != j.index) continue;
    uint32_t word = 0;
    memcpy(&word, &j.desc[4 * e.word], 4);
    word = (word & ~e.mask) | (e.value & e.mask);
    memcpy(&j.desc[4 * e.word], &word, 4);
    j.edited = j.desc_edited = true;
    printf("stream %d picture %d descriptor word %d set to 0x%08x\n", s.sid, j.index, e.word, word);
  }
  const bool reference = j.mpeg2 ? j.mpeg2_job.reference : !j.jpeg && j.job.reference;
  if (j.desc_edited && reference && s.drift_from < 0) s.drift_from = j.index + 1;
}

bool Harness::submit_mpeg2(StreamRun& s, Job& j) {
  if (!j.prepared) prepare_mpeg2(s, j);
  uint32_t entry = drv_->tail(s.sid);
  if (!drv_->submit(s.sid, j.desc.data())) return false;
  s.ring_job[entry] = &j;
  j.seq = s.next_seq++;
  j.submissions++;
  j.completed = false;
  j.code = -1;
  j.submit_cycle = sim_->cycle();
  j.desc_read_cycle = j.first_data_read = j.last_b_cycle = j.started_after = 0;
  j.read_bursts = j.read_beats = j.ref_bytes = j.ref_bursts = j.ref_beats = 0;
  j.writes = 0;
  j.buffer = s.dpb[j.mpeg2_job.target_dpb];
  s.pending.push_back(&j);
  if ((keep_snapshots_ && s.has_inter) || !opt_.err_reads.empty()) {
    if (!j.mpeg2_snapshot)
      j.mpeg2_snapshot.reset(new hv::mpeg2::Model(*s.mpeg2_model));
    else
      *s.mpeg2_model = *j.mpeg2_snapshot;
  }
  j.expect.reset();
  model_mpeg2(s, j, entry);
  checker_.expect(j.expect);
  if (opt_.verbose || j.model.status != hv::STATUS_OK) {
    const hv::mpeg2::Job& job = j.mpeg2_job;
    printf("submit stream %d picture %d seq %u entry %u MPEG-2 %c%s model %s mbs %d concealed %d\n", s.sid, j.index,
           j.seq, entry, " IPB"[job.picture_coding_type & 3], structure_name(j.job), code_name(j.model.status),
           j.model.mbs, j.model.concealed);
    for (const auto& e : j.model.errors) printf("  model: %s\n", e.c_str());
  }
  return true;
}

// Reference decode of the descriptor as the block reads it from the ring.
// A picture already given to the checker has its expectation replaced in
// place, so the checker sees the new one.
void Harness::model_mpeg2(StreamRun& s, Job& j, uint32_t entry) {
  uint64_t desc = drv_->entry_addr(s.sid, entry);
  MemoryReader reader(memory_);
  j.mpeg2_read = j.mpeg2_job;
  if (avc_build_) {
    hv::mpeg2::Job read_back;
    std::string why;
    int status = hv::read_mpeg2_job(reader, desc, s.sc, read_back, why);
    j.model = hv::Completion();
    j.model.status = status == hv::STATUS_OK ? hv::STATUS_UNSUPPORTED : status;
    j.model.errors.push_back(status == hv::STATUS_OK ? "the avc build does not decode MPEG-2" : why);
  } else {
    j.model = hv::hw_decode_mpeg2_picture(*s.mpeg2_model, reader, desc, s.sc, nullptr, nullptr, &j.mpeg2_read);
  }
  const hv::mpeg2::Job& job = j.mpeg2_job;
  auto expect = j.expect ? j.expect : std::make_shared<ExpectedPic>();
  *expect = ExpectedPic();
  expect->stream = s.sid;
  expect->seq = j.seq;
  expect->picture = j.index;
  expect->mpeg2 = true;
  expect->chroma = 1;
  expect->width_mbs = job.width_mbs;
  expect->height_mbs = job.height_mbs;
  expect->pic_mbs = job.pic_mbs();
  expect->interlaced = s.interlaced;
  expect->parity = job.field() ? job.structure : 0;
  expect->stream_w = s.width_mbs;
  expect->stream_h = s.height_mbs;
  expect->tiled = !opt_.nv12 || job.reference;
  expect->dpb_base = j.buffer;
  expect->nv12 = opt_.nv12;
  expect->out_luma = j.out_luma;
  expect->out_chroma = j.out_chroma;
  expect->pitch = j.pitch;
  expect->crop_x = job.crop_x;
  expect->crop_y = job.crop_y;
  expect->crop_w = job.crop_width;
  expect->crop_h = job.crop_height;
  // a picture whose reference index is not below N_DPB is decoded from samples of 128
  bool decoded = j.model.status == hv::STATUS_OK || j.model.status == hv::STATUS_CONCEALED ||
                 j.model.status == hv::STATUS_FENCE_ERROR;
  j.refused = !decoded;
  if (decoded) {
    // cbp of the record names block b in bit b, the standard's pattern block 0 in bit 5
    expect->mbs = s.mpeg2_model->records();
    for (auto& r : expect->mbs) {
      int pattern = 0;
      for (int b = 0; b < 6; ++b)
        if (r.cbp & (32 >> b)) pattern |= 1 << b;
      r.cbp = pattern;
    }
    expect->syntax = mpeg2_expected_syntax(job, s.mpeg2_model->records(), s.mpeg2_model->info());
    expect->frame = s.mpeg2_model->dpb(job.target_dpb);
    j.mpeg2_info = s.mpeg2_model->info();
  }
  expect->check_mbs = decoded && !j.unpredictable;
  expect->check_pixels = decoded && !j.unpredictable;
  j.expect = expect;
  if (j.refused && !avc_build_) model_buffer_from_memory(s, j, job);
}

// A picture that ends without writes leaves its target buffer as memory
// holds it, and a later prediction from that buffer reads those samples. The
// model takes the rows that the picture would have written from memory,
// because it has none of its own for a buffer that no picture wrote.
void Harness::model_buffer_from_memory(StreamRun& s, const Job& j, const hv::mpeg2::Job& job) {
  const std::string picture = "stream " + std::to_string(s.sid) + " picture " + std::to_string(j.index);
  if (job.target_dpb < 0 || job.target_dpb >= s.n_dpb) return;
  const uint64_t base = s.dpb[job.target_dpb];
  if (buffer_still_written(s, j, base, job.field(), job.structure, opt_.nv12)) return;
  const int parity = job.field() ? job.structure : 0;
  load_planes(s, base, job.width_mbs, job.height_mbs, parity, s.mpeg2_model->dpb(job.target_dpb));
  printf("%s ends without writes, model buffer %d taken from memory\n", picture.c_str(), job.target_dpb);
  if (job.reference && (s.drift_from < 0 || s.drift_from > j.index + 1)) s.drift_from = j.index + 1;
}

// An earlier picture that is still in flight may yet write the rows that a
// picture without writes leaves to the model, and then memory is not final.
bool Harness::buffer_still_written(StreamRun& s, const Job& j, uint64_t base, bool field, int structure,
                                   bool reference_only) {
  for (const Job* k : s.pending) {
    if (k == &j) break;
    const bool rows = !k->job.field() || !field || k->job.structure == structure;
    if (k->buffer == base && rows && !k->refused && !k->desc_error_read && (!reference_only || k->job.reference)) {
      fail("stream " + std::to_string(s.sid) + " picture " + std::to_string(j.index) +
           ": its buffer is taken from memory while picture " + std::to_string(k->index) + " may still write it");
      return true;
    }
  }
  return false;
}

// rows of one parity (0 for every row) from a tiled buffer
void Harness::load_planes(const StreamRun& s, uint64_t base, int width_mbs, int height_mbs, int parity, hv::Frame& f) {
  const int w = width_mbs * 16, h = height_mbs * 16;
  if (f.width != w || f.height != h) f.alloc(w, h, w / 2, h / 2);
  const int luma_first = parity == 2 ? 8 : 0, luma_end = parity == 1 ? 8 : 16;
  const uint64_t n = static_cast<uint64_t>(s.width_mbs) * s.height_mbs;
  uint8_t buf[256];
  for (int my = 0; my < height_mbs; ++my)
    for (int mx = 0; mx < width_mbs; ++mx) {
      uint64_t m = static_cast<uint64_t>(my) * width_mbs + mx;
      memory_.read(base + 256 * m, buf, 256);
      for (int k = luma_first; k < luma_end; ++k) {
        int row = s.interlaced ? (k < 8 ? 2 * k : 2 * (k - 8) + 1) : k;
        memcpy(&f.y[(my * 16 + row) * f.width + mx * 16], buf + 16 * k, 16);
      }
      memory_.read(base + 256 * n + 128 * m, buf, 128);
      for (int k = luma_first / 2; k < luma_end / 2; ++k) {
        int row = s.interlaced ? (k < 4 ? 2 * k : 2 * (k - 4) + 1) : k;
        for (int x = 0; x < 8; ++x) {
          f.cb[(my * 8 + row) * f.cwidth + mx * 8 + x] = buf[16 * k + 2 * x];
          f.cr[(my * 8 + row) * f.cwidth + mx * 8 + x] = buf[16 * k + 2 * x + 1];
        }
      }
    }
}

// A descriptor, table or slice-list read error completes the picture with AXI_ERROR
// before anything is written, so its target buffer keeps what memory holds.
// The model goes back to its state before the picture with that buffer
// content, and every picture submitted after it is decoded again.
void Harness::drop_mpeg2(StreamRun& s, Job& j) {
  if (!j.mpeg2_snapshot) {
    fail("stream " + std::to_string(s.sid) + " picture " + std::to_string(j.index) +
         ": a read error ends the picture without writes, but the model kept no state from before it");
    return;
  }
  *s.mpeg2_model = *j.mpeg2_snapshot;
  model_buffer_from_memory(s, j, j.mpeg2_read);

  // pictures after it in submission order
  bool after = false;
  for (Job* k : s.pending) {
    if (k == &j) {
      after = true;
      continue;
    }
    if (!after) continue;
    uint32_t entry = 0;
    bool found = false;
    for (const auto& e : s.ring_job)
      if (e.second == k) entry = e.first, found = true;
    if (!found) {
      fail("stream " + std::to_string(s.sid) + " picture " + std::to_string(k->index) + " has no ring entry to decode again");
      continue;
    }
    if (k->mpeg2_snapshot) *k->mpeg2_snapshot = *s.mpeg2_model;
    model_mpeg2(s, *k, entry);
    if (k->desc_error_read) k->model = hv::read_error_before_start(k->model, k->lost_descriptor);
    printf("stream %d picture %d decoded again by the model: %s mbs %d concealed %d\n", s.sid, k->index,
           code_name(k->model.status), k->model.mbs, k->model.concealed);
  }
}

bool Harness::advance_mpeg2(StreamRun& s) {
  bool progress = false;
  while (!s.resubmit.empty()) {
    if (!submit_mpeg2(s, *s.resubmit.front())) return progress;
    s.resubmit.pop_front();
    progress = true;
  }
  while (!s.mpeg2_events.empty()) {
    const Mpeg2Event ev = s.mpeg2_events.front();
    if (ev.output) {
      if (static_cast<size_t>(ev.picture) >= s.jobs.size()) {
        fail("stream " + std::to_string(s.sid) + ": output of a picture that was never submitted");
      } else {
        Job* frame = s.jobs[static_cast<size_t>(ev.picture)].get();
        frame->display = ev.display;
        s.outputs.push_back(frame);
      }
      s.mpeg2_events.pop_front();
      progress = true;
      continue;
    }

    // a frame waiting for its output comparison keeps its buffer
    const hv::mpeg2::Job& next = s.mpeg2_driver.jobs[static_cast<size_t>(ev.picture)];
    uint64_t target = s.dpb[next.target_dpb];
    bool busy = false;
    for (Job* o : s.outputs)
      if (o->buffer == target && (!opt_.nv12 || o->job.reference)) busy = true;
    if (busy) break;
    if (!s.staged) {
      s.staged.reset(new Job());
      s.staged->index = static_cast<int>(s.jobs.size());
      s.staged->mpeg2 = true;
      s.staged->mpeg2_job = next;
      Job* previous = s.jobs.empty() ? nullptr : s.jobs.back().get();
      if (previous && next.field() && previous->mpeg2_job.field() && !previous->first_field && !previous->paired &&
          previous->mpeg2_job.target_dpb == next.target_dpb && previous->mpeg2_job.structure != next.structure) {
        s.staged->first_field = previous;
        previous->paired = true;
      }
    }
    if (!submit_mpeg2(s, *s.staged)) break;
    s.jobs.push_back(std::move(s.staged));
    s.dpb_job[s.jobs.back()->job.target_dpb] = s.jobs.back().get();
    s.mpeg2_events.pop_front();
    progress = true;
  }
  while (!s.outputs.empty() && s.outputs.front()->completed &&
         (!s.outputs.front()->first_field || s.outputs.front()->first_field->completed)) {
    compare_mpeg2_output(s, *s.outputs.front());
    s.outputs.pop_front();
    progress = true;
  }
  return progress;
}

// The IDCT is not normative, so a frame is held to 45 dB against ffmpeg per
// plane, and bit-exactness is checked against the model elsewhere.
bool Harness::compare_mpeg2_output(StreamRun& s, Job& j) {
  s.frames_out++;
  if (!s.yuv) return true;
  int cw = j.job.crop_width, ch = j.job.crop_height;
  int ccw = (cw + 1) / 2, cch = (ch + 1) / 2;
  size_t fy = static_cast<size_t>(cw) * ch, fc = static_cast<size_t>(ccw) * cch;
  std::vector<uint8_t> ref(fy + 2 * fc);

  // ffmpeg's frame is the whole sequence size, of which --crop-offset leaves a window
  const int sw = s.mpeg2_driver.sequence.horizontal_size, sh = s.mpeg2_driver.sequence.vertical_size;
  const int scw = (sw + 1) / 2, sch = (sh + 1) / 2;
  std::vector<uint8_t> full(static_cast<size_t>(sw) * sh + 2 * static_cast<size_t>(scw) * sch);
  if (j.display < 0 || fseek(s.yuv, static_cast<long>(static_cast<size_t>(j.display) * full.size()), SEEK_SET) != 0 ||
      fread(full.data(), 1, full.size(), s.yuv) != full.size()) {
    fail("stream " + std::to_string(s.sid) + ": reference yuv has no frame " + std::to_string(j.display));
    return false;
  }
  const int ox = j.job.crop_x, oy = j.job.crop_y;
  for (int r = 0; r < ch; ++r)
    memcpy(&ref[static_cast<size_t>(r) * cw], &full[static_cast<size_t>(oy + r) * sw + ox], cw);
  for (int p = 0; p < 2; ++p) {
    const size_t plane = static_cast<size_t>(sw) * sh + static_cast<size_t>(p) * scw * sch;
    for (int r = 0; r < cch; ++r)
      memcpy(&ref[fy + p * fc + static_cast<size_t>(r) * ccw], &full[plane + static_cast<size_t>(oy / 2 + r) * scw + ox / 2],
             ccw);
  }
  s.frames_compared++;
  auto usable = [&](const Job* p) {
    return p->expect && p->expect->check_pixels && (p->code == HV_CODE_OK || p->code == HV_CODE_AXI_ERROR) &&
           !p->edited && (s.drift_from < 0 || p->index < s.drift_from);
  };
  if (!usable(&j) || (j.first_field && !usable(j.first_field))) {
    ++frames_skipped_;
    return true;
  }
  std::vector<uint8_t> y, u, v;
  read_picture(s, j, y, u, v);
  const uint8_t* planes[3] = {y.data(), u.data(), v.data()};
  const uint8_t* refs[3] = {ref.data(), ref.data() + fy, ref.data() + fy + fc};
  static const char* names[3] = {"luma", "cb", "cr"};
  double value[3];
  bool ok = true;
  for (int p = 0; p < 3; ++p) {
    size_t n = p ? fc : fy;
    double sum = 0;
    for (size_t k = 0; k < n; ++k) {
      double d = static_cast<double>(planes[p][k]) - refs[p][k];
      sum += d * d;
    }
    value[p] = sum ? 10.0 * std::log10(255.0 * 255.0 * n / sum) : 99.0;
    lowest_psnr_ = std::min(lowest_psnr_, value[p]);
    if (value[p] < 45.0) {
      char buf[240];
      snprintf(buf, sizeof buf, "stream %d seed %" PRIu64 " output frame %d (picture %d%s) %s PSNR %.2f dB against ffmpeg, below 45",
               s.sid, opt_.seed, j.display, j.index, structure_name(j.job), names[p], value[p]);
      fail(buf);
      ok = false;
    }
  }
  printf("output stream %d frame %d (picture %d%s) PSNR against ffmpeg luma %.2f cb %.2f cr %.2f dB\n", s.sid,
         j.display, j.index, structure_name(j.job), value[0], value[1], value[2]);
  if (ok) ++frames_checked_;
  return ok;
}

bool Harness::submit(StreamRun& s, Job& j) {
  if (j.jpeg) return submit_jpeg(s, j);
  if (j.mpeg2) return submit_mpeg2(s, j);
  if (!j.prepared) prepare(s, j);
  uint32_t entry = drv_->tail(s.sid);
  if (!drv_->submit(s.sid, j.desc.data())) return false;
  s.ring_job[entry] = &j;
  j.seq = s.next_seq++;
  j.submissions++;
  j.completed = false;
  j.code = -1;
  j.submit_cycle = sim_->cycle();
  j.desc_read_cycle = j.first_data_read = j.last_b_cycle = j.started_after = 0;
  j.read_bursts = j.read_beats = j.ref_bytes = j.ref_bursts = j.ref_beats = 0;
  j.writes = 0;
  j.buffer = s.dpb[j.job.target_dpb];
  s.pending.push_back(&j);

  // A resubmitted picture of a P/B stream is decoded again from the model
  // state it first met, because every picture after it was aborted as well.
  // A read error before a picture's start takes the model back there too.
  if ((keep_snapshots_ && s.has_inter) || !opt_.err_reads.empty()) {
    if (!j.snapshot)
      j.snapshot.reset(new hv::H264Model(s.model));
    else
      s.model = *j.snapshot;
  }
  j.expect.reset();
  model_h264(s, j, entry);
  checker_.expect(j.expect);
  if (opt_.verbose || j.edited)
    printf("submit stream %d picture %d seq %u entry %u D_CTRL 0x%08x slices %zu model %s mbs %d concealed %d\n", s.sid,
           j.index, j.seq, entry, memory_.read32(drv_->entry_addr(s.sid, entry)), j.job.slices.size(),
           code_name(j.model.status), j.model.mbs, j.model.concealed);
  return true;
}

// Reference decode of exactly the bytes the block will read. A picture
// already given to the checker has its expectation replaced in place.
void Harness::model_h264(StreamRun& s, Job& j, uint32_t entry) {
  auto expect = j.expect ? j.expect : std::make_shared<ExpectedPic>();
  *expect = ExpectedPic();
  expect->stream = s.sid;
  expect->seq = j.seq;
  expect->picture = j.index;
  MemoryReader reader(memory_);
  std::vector<hv::MbRecord> records;
  s.model.on_mb = [&](const hv::MbRecord& r) { records.push_back(r); };
  j.model = hv::hw_decode_picture(s.model, reader, drv_->entry_addr(s.sid, entry), s.sc, nullptr, nullptr, &j.decoded);
  s.model.on_mb = nullptr;
  expect->mbs = std::move(records);
  expect->chroma = j.job.chroma;
  expect->width_mbs = j.job.width_mbs;
  expect->height_mbs = j.job.height_mbs;
  expect->pic_mbs = picture_mbs(j.job);
  expect->interlaced = s.interlaced;
  expect->parity = j.job.field() ? j.job.structure : 0;
  expect->mbaff = j.job.mbaff();
  expect->stream_w = s.width_mbs;
  expect->stream_h = s.height_mbs;
  expect->tiled = !opt_.nv12 || j.job.reference;
  expect->dpb_base = j.buffer;
  expect->nv12 = opt_.nv12;
  expect->out_luma = j.out_luma;
  expect->out_chroma = j.out_chroma;
  expect->pitch = j.pitch;
  expect->crop_x = j.job.crop_x;
  expect->crop_y = j.job.crop_y;
  expect->crop_w = j.job.crop_width;
  expect->crop_h = j.job.crop_height;
  // a picture refused at its descriptor has no records, one that reads an unassigned DPB index is decoded
  bool decoded = j.model.status == hv::STATUS_OK || j.model.status == hv::STATUS_CONCEALED ||
                 j.model.status == hv::STATUS_FENCE_ERROR ||
                 (j.model.status == hv::STATUS_UNSUPPORTED && !expect->mbs.empty());
  j.refused = !decoded;
  expect->check_mbs = decoded && !j.unpredictable && !j.desc_error_read;
  expect->check_pixels = decoded && !j.unpredictable && !j.desc_error_read;
  if (decoded) expect->frame = s.model.dpb(j.job.target_dpb);
  j.motion.clear();
  if (decoded && s.has_inter && j.job.reference) j.motion = s.model.motion(j.job.target_dpb);
  j.expect = expect;

  const std::string picture = "stream " + std::to_string(s.sid) + " picture " + std::to_string(j.index);
  if (j.desc_edited && decoded)
    fail(picture + ": --desc-edit of an H.264 picture must make it DESC_ERROR or UNSUPPORTED, the harness follows the "
                   "unedited descriptor otherwise");
  // a field picture takes its co-located motion from the rows of the field that D_COLOC names
  const int colocated = HV_D_COLOC_DPB(j.colocated);
  const int needed = !j.job.field() ? 3 : (j.colocated & HV_D_COLOC_BOTTOM) ? 2 : 1;
  if (decoded && (j.colocated & HV_D_COLOC_VALID) && colocated < s.n_dpb && (s.colocated_undefined[colocated] & needed))
    fail(picture + ": D_COLOC names buffer " + std::to_string(colocated) +
         ", whose motion store no reference picture wrote, so its co-located motion is not defined");
  if (decoded && j.job.reference)
    s.colocated_undefined[j.job.target_dpb] &= ~(!j.job.field() ? 3 : j.job.bottom() ? 2 : 1);
  if (j.refused) h264_buffer_from_memory(s, j);
}

// A refused or dropped picture leaves its target buffer as memory holds it,
// and later predictions read those samples. The model takes the picture's
// rows from memory, and the motion store entries where an earlier reference
// picture of the buffer wrote them. Entries that no picture wrote have no
// defined meaning as co-located motion.
void Harness::h264_buffer_from_memory(StreamRun& s, const Job& j) {
  const hv::PictureJob& job = j.job;
  const std::string picture = "stream " + std::to_string(s.sid) + " picture " + std::to_string(j.index);
  const int target = job.target_dpb;
  if (target < 0 || target >= s.n_dpb) return;
  const uint64_t base = s.dpb[target];
  if (buffer_still_written(s, j, base, job.field(), job.structure, opt_.nv12)) return;
  const int parity = job.field() ? job.structure : 0;
  load_planes(s, base, job.width_mbs, job.height_mbs, parity, s.model.dpb(target));

  // frame rows of the store, bit 0 the even rows and bit 1 the odd ones
  const int own = parity == 1 ? 1 : parity == 2 ? 2 : 3;
  int written = 0;
  for (const auto& k : s.jobs) {
    if (k.get() == &j) break;
    if (k->job.target_dpb != target || !k->job.reference || k->refused || k->desc_error_read) continue;
    written |= k->job.field() ? (k->job.bottom() ? 2 : 1) : 3;
  }
  const size_t frame_mbs = static_cast<size_t>(job.width_mbs) * job.height_mbs;
  std::vector<hv::MbMotion> store = s.model.motion(target);
  if (store.size() != frame_mbs) store.assign(frame_mbs, hv::MbMotion());
  const uint64_t area = base + HV_DPB_MOTION_OFFSET(static_cast<uint64_t>(s.width_mbs), s.height_mbs);
  bool fields = true;
  uint8_t entry[256];
  for (size_t m = 0; m < frame_mbs; ++m) {
    const int row = static_cast<int>(m / job.width_mbs);
    if (!(own & (row % 2 ? 2 : 1))) continue;
    memory_.read(area + 256 * m, entry, sizeof entry);
    store[m] = hv::motion_from_bytes(entry);
    fields = fields && store[m].field_pic;
  }
  const bool defined = (written & own) == own;
  if (defined) {
    s.colocated_undefined[target] &= ~own;
  } else {
    s.colocated_undefined[target] |= own & ~written;
    fields = job.field();
  }
  s.model.load_motion(target, store, fields, fields ? own : 0);
  printf("%s ends without writes, model buffer %d taken from memory%s\n", picture.c_str(), target,
         defined ? " with its motion store" : ", its motion store rows left undefined");

  // intra streams never predict from another picture
  if (job.reference && s.has_inter && (s.drift_from < 0 || s.drift_from > j.index + 1)) s.drift_from = j.index + 1;
}

// The H.264 form of drop_mpeg2: the model goes back to its state before the
// picture, takes the buffer from memory and decodes every later picture again.
void Harness::drop_h264(StreamRun& s, Job& j) {
  if (!j.snapshot) {
    fail("stream " + std::to_string(s.sid) + " picture " + std::to_string(j.index) +
         ": a read error ends the picture without writes, but the model kept no state from before it");
    return;
  }
  s.model = *j.snapshot;
  h264_buffer_from_memory(s, j);

  // pictures after it in submission order
  bool after = false;
  for (Job* k : s.pending) {
    if (k == &j) {
      after = true;
      continue;
    }
    if (!after) continue;
    uint32_t entry = 0;
    bool found = false;
    for (const auto& e : s.ring_job)
      if (e.second == k) entry = e.first, found = true;
    if (!found) {
      fail("stream " + std::to_string(s.sid) + " picture " + std::to_string(k->index) + " has no ring entry to decode again");
      continue;
    }
    if (k->snapshot) *k->snapshot = s.model;
    model_h264(s, *k, entry);
    if (k->desc_error_read) k->model = hv::read_error_before_start(k->model, k->lost_descriptor);
    printf("stream %d picture %d decoded again by the model: %s mbs %d concealed %d\n", s.sid, k->index,
           code_name(k->model.status), k->model.mbs, k->model.concealed);
  }
}

bool Harness::advance(StreamRun& s) {
  bool progress = false;
  if (s.closing || s.reopen_pending || !drv_->is_open(s.sid)) return false;
  if (s.jpeg) return advance_jpeg(s);
  if (s.mpeg2) return advance_mpeg2(s);
  while (!s.resubmit.empty()) {
    if (!submit(s, *s.resubmit.front())) return progress;
    s.resubmit.pop_front();
    progress = true;
  }
  while (!s.events.empty()) {
    hv::DriverEvent& ev = s.events.front();
    if (ev.kind == hv::DriverEvent::OUTPUT) {
      auto it = s.dpb_job.find(ev.out.dpb);
      if (it == s.dpb_job.end()) {
        fail("stream " + std::to_string(s.sid) + ": output of a DPB buffer that was never decoded");
      } else {
        s.outputs.push_back(it->second);
        if (!s.output_skip.empty()) {
          it->second->skip_bytes = s.output_skip.front();
          s.output_skip.pop_front();
        }
      }
      s.events.pop_front();
      progress = true;
      continue;
    }
    uint64_t target = s.dpb[ev.job.target_dpb];
    bool busy = false;
    for (Job* o : s.outputs)
      if (o->buffer == target && (!opt_.nv12 || o->job.reference)) busy = true;
    if (busy) break;
    if (!s.staged) {
      s.staged.reset(new Job());
      s.staged->index = static_cast<int>(s.jobs.size());
      s.staged->job = ev.job;
      Job* previous = s.jobs.empty() ? nullptr : s.jobs.back().get();
      if (previous && ev.job.field() && previous->job.field() && !previous->first_field && !previous->paired &&
          previous->job.target_dpb == ev.job.target_dpb && previous->job.frame_num == ev.job.frame_num &&
          previous->job.structure != ev.job.structure) {
        s.staged->first_field = previous;
        previous->paired = true;
      }
    }
    if (!submit(s, *s.staged)) break;
    s.jobs.push_back(std::move(s.staged));
    Job& j = *s.jobs.back();
    s.dpb_job[j.job.target_dpb] = &j;
    s.events.pop_front();
    progress = true;
  }

  // outputs in output order once their picture has completed
  while (!s.outputs.empty() && s.outputs.front()->completed) {
    Job& j = *s.outputs.front();
    compare_output(s, j);
    s.outputs.pop_front();
    progress = true;
  }
  return progress;
}

void Harness::read_picture(const StreamRun& s, const Job& j, std::vector<uint8_t>& y, std::vector<uint8_t>& u,
                           std::vector<uint8_t>& v) {
  int cw = j.job.crop_width, ch = j.job.crop_height, cx = j.job.crop_x, cy = j.job.crop_y;
  int ccw = (cw + 1) / 2, cch = (ch + 1) / 2;
  y.assign(static_cast<size_t>(cw) * ch, 0);
  u.assign(static_cast<size_t>(ccw) * cch, 0);
  v.assign(static_cast<size_t>(ccw) * cch, 0);
  if (opt_.nv12) {
    for (int r = 0; r < ch; ++r) memory_.read(j.out_luma + static_cast<uint64_t>(r) * j.pitch, &y[r * cw], cw);
    for (int r = 0; r < cch; ++r)
      for (int c = 0; c < ccw; ++c) {
        uint64_t a = j.out_chroma + static_cast<uint64_t>(r) * j.pitch + 2 * c;
        u[r * ccw + c] = memory_.read8(a);
        v[r * ccw + c] = memory_.read8(a + 1);
      }
    return;
  }
  uint64_t n = static_cast<uint64_t>(s.width_mbs) * s.height_mbs;
  int w = j.job.width_mbs;

  // row slot of a frame row, even rows first in field-separated tiles
  auto slot = [&](int row, int rows) { return s.interlaced ? (row % 2) * (rows / 2) + row / 2 : row; };
  for (int r = 0; r < ch; ++r)
    for (int c = 0; c < cw; ++c) {
      int px = cx + c, py = cy + r;
      uint64_t m = static_cast<uint64_t>(py / 16) * w + px / 16;
      y[r * cw + c] = memory_.read8(j.buffer + 256 * m + 16 * slot(py % 16, 16) + px % 16);
    }
  for (int r = 0; r < cch; ++r)
    for (int c = 0; c < ccw; ++c) {
      int px = cx / 2 + c, py = cy / 2 + r;
      uint64_t m = static_cast<uint64_t>(py / 8) * w + px / 8;
      uint64_t a = j.buffer + 256 * n + 128 * m + 16 * slot(py % 8, 8) + 2 * (px % 8);
      u[r * ccw + c] = memory_.read8(a);
      v[r * ccw + c] = memory_.read8(a + 1);
    }
}

bool Harness::compare_output(StreamRun& s, Job& j) {
  if (j.jpeg) return compare_jpeg_output(s, j);
  if (j.mpeg2) return compare_mpeg2_output(s, j);
  int frame = s.frames_out++;
  if (!s.yuv) return true;
  int cw = j.job.crop_width, ch = j.job.crop_height;
  int ccw = (cw + 1) / 2, cch = (ch + 1) / 2;
  size_t fy = static_cast<size_t>(cw) * ch, fc = static_cast<size_t>(ccw) * cch;
  std::vector<uint8_t> ref(fy + 2 * fc);
  if ((j.skip_bytes && fseek(s.yuv, static_cast<long>(j.skip_bytes), SEEK_CUR) != 0) ||
      fread(ref.data(), 1, ref.size(), s.yuv) != ref.size()) {
    fail("stream " + std::to_string(s.sid) + ": reference yuv ends before output frame " + std::to_string(frame));
    return false;
  }
  if (!j.expect->check_pixels || (j.code != HV_CODE_OK && j.code != HV_CODE_AXI_ERROR) || j.desc_edited ||
      (s.drift_from >= 0 && j.index >= s.drift_from)) {
    ++frames_skipped_;
    return true;
  }
  std::vector<uint8_t> y, u, v;
  read_picture(s, j, y, u, v);
  const uint8_t* planes[3] = {y.data(), u.data(), v.data()};
  const uint8_t* refs[3] = {ref.data(), ref.data() + fy, ref.data() + fy + fc};
  static const char* names[3] = {"frame luma", "frame cb", "frame cr"};
  tb::SampleDiffs diffs;
  for (int p = 0; p < 3; ++p) {
    int pw = p ? ccw : cw, ph = p ? cch : ch;
    uint64_t same = 0;
    diffs.matched(names[p], 0);
    for (int r = 0; r < ph; ++r)
      for (int c = 0; c < pw; ++c) {
        const int want = refs[p][r * pw + c], seen = planes[p][r * pw + c];
        if (want == seen) {
          ++same;
          continue;
        }
        int sub = p ? 2 : 1;
        int frame_row = (p ? j.job.crop_y / 2 : j.job.crop_y) + r;
        int mb_x = (j.job.crop_x + c * sub) / 16, mb_y = (j.job.crop_y + r * sub) / 16;

        // a frame of two field pictures names the field that holds the row
        const Job* writer = &j;
        if (j.first_field && (j.first_field->job.structure == hv::PIC_BOTTOM) == (frame_row % 2 == 1))
          writer = j.first_field;
        if (writer->job.field()) mb_y /= 2;
        char place[96];
        snprintf(place, sizeof place, "%s x %d y %d (picture %d%s)", names[p], c, r, writer->index,
                 structure_name(writer->job));
        diffs.add(place, mb_x, mb_y, false, want, seen);
      }
    diffs.matched(names[p], same);
  }
  if (diffs.differ()) {
    char buf[400];
    snprintf(buf, sizeof buf, "stream %d output frame %d (picture %d%s) differs from ffmpeg in %" PRIu64 " samples, first %s",
             s.sid, frame, j.index, structure_name(j.job), diffs.differ(), diffs.first().c_str());
    fail(buf);
    for (const auto& line : diffs.lines()) printf("  %s\n", line.c_str());
    return false;
  }
  ++frames_checked_;
  return true;
}

// A picture whose output differs from the model gives one failure with the
// count of differing samples and the first of them, and one line per plane
// with its count and first few samples.
void Harness::check_output_buffer(StreamRun& s, Job& j) {
  if (!j.expect->check_pixels) return;
  auto check_range = [&](const ExpectedPic& e, uint64_t base, uint64_t bytes, tb::SampleDiffs& diffs) {
    for (uint64_t a = base; a < base + bytes; ++a) {
      uint8_t want;
      int mx, my;
      std::string where;
      if (!e.expected_byte(a, want, mx, my, where)) continue;
      diffs.add(where, mx, my, j.jpeg, want, memory_.read8(a));
    }
  };
  uint64_t n = static_cast<uint64_t>(s.width_mbs) * s.height_mbs;
  auto check_picture = [&](const ExpectedPic& e, const char* note) {
    tb::SampleDiffs diffs;
    if (e.jpeg) {
      check_range(e, j.out_luma, static_cast<uint64_t>(j.pitch) * j.luma_rows(), diffs);
      check_range(e, j.out_chroma, static_cast<uint64_t>(j.pitch) * j.chroma_rows(), diffs);
    }
    if (e.tiled) check_range(e, j.buffer, 384 * n, diffs);
    if (e.nv12) {
      check_range(e, j.out_luma, static_cast<uint64_t>(j.pitch) * j.job.crop_height, diffs);
      check_range(e, j.out_chroma, static_cast<uint64_t>(j.pitch) * ((j.job.crop_height + 1) / 2), diffs);
    }
    if (!diffs.differ()) return;
    char buf[400];
    if (j.jpeg)
      snprintf(buf, sizeof buf, "stream %d seed %" PRIu64 " JPEG picture %d output differs from the model in %" PRIu64
               " samples, first %s", s.sid, opt_.seed, j.index, diffs.differ(), diffs.first().c_str());
    else
      snprintf(buf, sizeof buf, "stream %d picture %d%s output differs from the model in %" PRIu64 " samples, first %s",
               s.sid, j.index, note, diffs.differ(), diffs.first().c_str());
    fail(buf);
    for (const auto& line : diffs.lines()) printf("  %s\n", line.c_str());
  };
  check_picture(*j.expect, "");

  // the second field must leave the rows of the first one as they were
  if (j.first_field && j.first_field->expect && j.first_field->expect->check_pixels &&
      j.first_field->code == HV_CODE_OK) {
    ExpectedPic frame = *j.expect;
    frame.parity = 0;
    check_picture(frame, " (frame of both fields)");
  }
  ++pictures_checked_;
}

// Streams with P or B pictures need the motion store for direct prediction,
// so it is compared there. Vectors are compared only for the lists an 8x8
// block uses, and an intra macroblock only by its flags. A field picture
// owns the frame macroblock rows of its parity, and the second field of a
// frame is compared on the rows of both fields.
void Harness::check_motion_store(StreamRun& s, Job& j) {
  if (j.motion.empty() || !j.expect->check_pixels) return;
  uint64_t n = static_cast<uint64_t>(s.width_mbs) * s.height_mbs;
  uint64_t store = j.buffer + HV_DPB_MOTION_OFFSET(static_cast<uint64_t>(s.width_mbs), s.height_mbs);
  int width = j.job.width_mbs;
  if (j.motion.size() != static_cast<size_t>(width) * j.job.height_mbs) {
    char buf[160];
    snprintf(buf, sizeof buf, "stream %d picture %d: the model's motion store holds %zu macroblocks, the frame %d", s.sid,
             j.index, j.motion.size(), width * j.job.height_mbs);
    fail(buf);
    return;
  }
  uint8_t want[148], seen[148];
  for (size_t m = 0; m < j.motion.size() && m < n; ++m) {
    int frame_x = static_cast<int>(m % width), frame_y = static_cast<int>(m / width);
    bool own = !j.job.field() || frame_y % 2 == (j.job.bottom() ? 1 : 0);
    if (!own && !(j.first_field && j.first_field->code == HV_CODE_OK)) continue;
    hv::motion_store_bytes(j.motion[m], want);
    memory_.read(store + 256 * m, seen, sizeof seen);
    std::vector<int> bytes = {136};
    const hv::MbMotion& motion = j.motion[m];
    for (int l = 0; l < 2 && !motion.intra; ++l)
      for (int q = 0; q < 4; ++q) {
        bytes.push_back(140 + 4 * l + q);
        bytes.push_back(128 + 4 * l + q);
        if (motion.ref_idx[l][q] < 0) continue;
        for (int b = 4 * q; b < 4 * q + 4; ++b)
          for (int k = 0; k < 4; ++k) bytes.push_back(64 * l + 4 * b + k);
      }
    for (int b : bytes) {
      uint8_t mask = b >= 128 && b < 136 && want[b] == 0 ? 0x80 : 0xFF;
      if ((seen[b] & mask) == (want[b] & mask)) continue;
      char buf[260];
      snprintf(buf, sizeof buf,
               "stream %d picture %d%s mb (%d, %d) motion store byte %d (frame mb row %d%s): expected 0x%02x (model) "
               "seen 0x%02x",
               s.sid, j.index, structure_name(j.job), frame_x, j.job.field() ? frame_y / 2 : frame_y, b, frame_y,
               own ? "" : ", first field", want[b], seen[b]);
      fail(buf);
      return;
    }
  }
}

// The cache is emptied at every picture start, so every reference sample
// that a picture uses is read during the picture, after the last write of it
// and after the buffer was last reassigned. The picture starts after the
// last write response of the picture before it, which may come before its
// first slice-data read when leading macroblocks are concealed.
void Harness::check_reference_reads(StreamRun& s, Job& j) {
  if (!j.expect->check_mbs || j.unpredictable || !j.started_after) return;
  RefLayout layout;
  std::copy(s.dpb, s.dpb + 17, layout.dpb);
  layout.n_dpb = s.n_dpb;
  layout.stream_w = s.width_mbs;
  layout.stream_h = s.height_mbs;
  layout.interlaced = s.interlaced;
  std::string why = j.mpeg2 ? cache_check_.check_mpeg2_picture(j.mpeg2_read, j.mpeg2_info, layout, j.started_after)
                            : cache_check_.check_picture(j.decoded, j.expect->mbs, layout, j.started_after);
  if (!why.empty())
    fail("stream " + std::to_string(s.sid) + " picture " + std::to_string(j.index) + structure_name(j.job) +
         " reference read: " + why);
}

void Harness::on_completion(StreamRun& s, const HvPoll& p) {
  char buf[320];
  if (s.pending.empty()) {
    snprintf(buf, sizeof buf, "stream %d completion seq %u with nothing submitted", s.sid, p.seq);
    fail(buf);
    return;
  }
  Job& j = *s.pending.front();
  s.pending.pop_front();
  if (p.seq != j.seq) {
    snprintf(buf, sizeof buf, "stream %d picture %d completion seq %u, expected %u", s.sid, j.index, p.seq, j.seq);
    fail(buf);
  }
  j.completed = true;
  j.code = static_cast<int>(p.code);
  j.mbs = p.mbs;
  j.concealed = p.err_mbs;
  j.done_cycle = sim_->cycle();
  uint64_t previous_completion = last_completion_;
  last_completion_ = j.done_cycle;

  int expected = j.model.status;
  if (j.axi_error && code_rank(HV_CODE_AXI_ERROR) > code_rank(expected)) expected = HV_CODE_AXI_ERROR;
  bool aborted_ok = false;
  if (p.code == HV_CODE_ABORTED && code_rank(HV_CODE_ABORTED) > code_rank(expected)) {
    if (s.closing) {
      aborted_ok = true;
    } else if (aborts_allowed_ > 0) {
      --aborts_allowed_;
      aborted_ok = true;
      // the engine reset ended before the stream was closed, which leaves a window for the next picture
      if (s.has_inter) {
        printf("stream %d picture %d aborted by the engine reset, closing the stream after it\n", s.sid, j.index);
        do_close(s, "same");
      }
    }
  }
  if (aborted_ok && s.has_inter) s.aborted_in_close = true;
  if (p.code != HV_CODE_ABORTED && s.closing && s.aborted_in_close) {
    snprintf(buf, sizeof buf,
             "stream %d picture %d completed with %s after an aborted picture of its stream, so it may have predicted "
             "from a buffer that was never written",
             s.sid, j.index, code_name(p.code));
    fail(buf);
  }
  // decode time runs from the first slice-data read, a prefetched descriptor may be read long before
  uint64_t from = j.first_data_read ? j.first_data_read : j.desc_read_cycle;
  uint64_t to = j.last_b_cycle > from ? j.last_b_cycle : j.done_cycle;
  uint64_t cycles = from ? to - from : 0;
  int m = picture_mbs(j.job);
  double beats = j.read_bursts ? static_cast<double>(j.read_beats) / j.read_bursts : 0.0;
  int pixels = j.job.crop_width * j.job.crop_height / (j.job.field() ? 2 : 1);
  double ref = static_cast<double>(j.ref_bytes) / std::max(1, pixels);
  double ref_beats = j.ref_bursts ? static_cast<double>(j.ref_beats) / j.ref_bursts : 0.0;
  char type = 'I';
  for (const auto& sl : j.job.slices) {
    if (sl.slice_type == hv::SLICE_B) type = 'B';
    if (sl.slice_type == hv::SLICE_P && type == 'I') type = 'P';
  }
  if (j.mpeg2) type = " IPB"[j.mpeg2_job.picture_coding_type & 3];
  if (j.jpeg)
    printf("picture stream %d pic %d JPEG %dx%d %s seq %u status %s mcus %u concealed %u cycles %" PRIu64
           " cycles/mcu %.1f read-burst %.2f beats\n",
           s.sid, j.index, j.jpeg_job.width, j.jpeg_job.height, hv::jpeg::sampling_name(j.jpeg_job.sampling), p.seq,
           code_name(j.code), p.mbs, p.err_mbs, cycles, m ? static_cast<double>(cycles) / m : 0.0, beats);
  else
    printf("picture stream %d pic %d %c%s seq %u status %s mbs %u concealed %u cycles %" PRIu64
           " cycles/mb %.1f ref-bytes/pixel %.2f ref-burst %.2f beats read-burst %.2f beats\n",
           s.sid, j.index, type, structure_name(j.job), p.seq, code_name(j.code), p.mbs, p.err_mbs, cycles,
           m ? static_cast<double>(cycles) / m : 0.0, ref, ref_beats, beats);
  checker_.picture_done(static_cast<uint32_t>(s.sid), j.seq, p.code == HV_CODE_ABORTED);

  if (aborted_ok) {
    j.completed = false;
    s.resubmit.push_back(&j);
    return;
  }
  j.snapshot.reset();
  j.mpeg2_snapshot.reset();
  const char* what = j.jpeg ? " JPEG" : j.mpeg2 ? " MPEG-2" : "";
  if (static_cast<int>(p.code) != expected && !(j.unpredictable && p.code == HV_CODE_AXI_ERROR)) {
    snprintf(buf, sizeof buf, "stream %d seed %" PRIu64 " picture %d%s%s status %s, expected %s (model)", s.sid, opt_.seed,
             j.index, what, structure_name(j.job), code_name(j.code), code_name(expected));
    fail(buf);
  }
  if (!j.unpredictable && (p.mbs != static_cast<uint32_t>(j.model.mbs) || p.err_mbs != static_cast<uint32_t>(j.model.concealed))) {
    snprintf(buf, sizeof buf, "stream %d seed %" PRIu64 " picture %d%s %s %u concealed %u, expected %d and %d (model)",
             s.sid, opt_.seed, j.index, what, j.jpeg ? "mcus" : "mbs", p.mbs, p.err_mbs, j.model.mbs, j.model.concealed);
    fail(buf);
  }
  // a prefetched descriptor starts its bound when the picture before it completes
  uint64_t bound_start = std::max(j.desc_read_cycle, previous_completion);
  if (j.desc_read_cycle && j.done_cycle - bound_start > bound(j)) {
    snprintf(buf, sizeof buf,
             "stream %d picture %d took %" PRIu64 " cycles from its descriptor read or the completion before it, bound %" PRIu64,
             s.sid, j.index, j.done_cycle - bound_start, bound(j));
    fail(buf);
  }
  if (j.refused && j.writes && p.code != HV_CODE_ABORTED) {
    snprintf(buf, sizeof buf, "stream %d picture %d wrote %" PRIu64 " bursts although it completes with %s", s.sid,
             j.index, j.writes, code_name(j.code));
    fail(buf);
  }
  if (j.desc_error_read && j.writes) {
    snprintf(buf, sizeof buf, "stream %d picture %d wrote %" PRIu64 " bursts after a descriptor or table read error",
             s.sid, j.index, j.writes);
    fail(buf);
  }
  if (p.code == HV_CODE_OK || p.code == HV_CODE_CONCEALED || p.code == HV_CODE_AXI_ERROR ||
      (p.code == HV_CODE_UNSUPPORTED && !j.refused && !j.jpeg && !j.mpeg2) ||
      (p.code == HV_CODE_FENCE_ERROR && !j.refused)) {
    check_output_buffer(s, j);
    check_motion_store(s, j);
    if (!j.jpeg) check_reference_reads(s, j);
    if (m) cycles_per_mb_.push_back(static_cast<double>(cycles) / m);
    s.perf.add(cycles, m, static_cast<uint64_t>(pixels), j.ref_bytes, j.ref_bursts,
               j.ref_beats, type == 'B');
  }
}

// Reference pixels come from the planes of the stream's own DPB buffers,
// within the current picture's macroblocks and one macroblock per burst.
// Co-located motion comes from the motion store of the buffer that a
// submitted picture names in D_COLOC.
void Harness::check_dpb_read(const AxiRead& r) {
  uint64_t bytes = static_cast<uint64_t>(r.beats) * sim_->axi().data_bytes();
  char buf[240];
  for (auto& sp : streams_) {
    StreamRun& s = *sp;
    for (int i = 0; i < s.n_dpb; ++i) {
      if (r.addr < s.dpb[i] || r.addr >= s.dpb[i] + s.dpb_bytes) continue;
      uint64_t n = static_cast<uint64_t>(s.width_mbs) * s.height_mbs;
      uint64_t offset = r.addr - s.dpb[i], last = offset + bytes - 1;
      if (s.pending.empty()) {
        snprintf(buf, sizeof buf, "ARID %d read at 0x%010" PRIx64 " in stream %d DPB buffer %d with no picture submitted",
                 r.id, r.addr, s.sid, i);
        fail(buf);
        return;
      }
      uint64_t mbs = static_cast<uint64_t>(s.pending.front()->job.width_mbs) * s.pending.front()->job.height_mbs;
      bool inside = false;
      if (r.id == 4) {
        bool luma = last < 256 * mbs && offset / 256 == last / 256;
        bool chroma = offset >= 256 * n && last < 256 * n + 128 * mbs && (offset - 256 * n) / 128 == (last - 256 * n) / 128;
        inside = luma || chroma;
      } else {
        for (Job* j : s.pending)
          if ((j->colocated & HV_D_COLOC_VALID) && HV_D_COLOC_DPB(j->colocated) == static_cast<uint32_t>(i))
            inside = true;
        inside = inside && offset >= 384 * n && last < 384 * n + 256 * mbs;
      }
      if (!inside) {
        snprintf(buf, sizeof buf, "ARID %d read of %d beats at 0x%010" PRIx64 " is outside %s of stream %d DPB buffer %d",
                 r.id, r.beats, r.addr, r.id == 4 ? "one picture macroblock of the planes" : "the co-located motion store",
                 s.sid, i);
        fail(buf);
      }
      return;
    }
  }
  snprintf(buf, sizeof buf, "ARID %d read at 0x%010" PRIx64 " outside every DPB buffer", r.id, r.addr);
  fail(buf);
}

// Averages run over every decoded picture of the clip, I and P pictures
// included, except the reference bytes of the B pictures, which are checked.
void Harness::report_clip(const StreamRun& s) {
  const ClipPerf& p = s.perf;
  if (s.jpeg) {
    printf("clip stream %d: JPEG pictures %d cycles/mcu %.1f\n", s.sid, p.pictures, p.cycles_per_mb());
    return;
  }
  printf("clip stream %d: pictures %d cycles/mb %.1f ref-bytes/pixel %.3f ref-burst %.2f beats (%" PRIu64
         " reference bursts), B pictures %d ref-bytes/pixel %.3f\n",
         s.sid, p.pictures, p.cycles_per_mb(), p.ref_bytes_per_pixel(), p.ref_burst_beats(), p.ref_bursts,
         p.b_pictures, p.b_ref_bytes_per_pixel());
  if (!opt_.perf_targets) return;
  for (const auto& miss : p.misses(opt_.targets)) fail("stream " + std::to_string(s.sid) + " target: " + miss);
}

bool Harness::service_completions(bool force) {
  if (!force && !sim_->irq()) return false;
  uint32_t status = 0;
  sim_->read(HV_REG_IRQ_STATUS, status);
  // every source is enabled, so a set bit must hold irq high until it is cleared
  if ((status & 0x1FFFFu) && !sim_->irq()) fail("IRQ_STATUS has a bit set while irq is low");
  if (status) sim_->write(HV_REG_IRQ_STATUS, status);
  bool any = false, fence = false;
  for (auto& sp : streams_) {
    StreamRun& s = *sp;
    if (!force && !(status & HV_IRQ_CPL(s.sid))) continue;
    for (;;) {
      HvPoll p = drv_->poll(s.sid);
      if (!p.done) break;
      fence |= p.code == HV_CODE_FENCE_ERROR;
      on_completion(s, p);
      any = true;
    }
  }

  // A FENCE_ERROR record sets ERROR with its CPL bit, so the bit shows in this read, or in the
  // next one when the record was pushed between the read and the poll.
  bool error = status & HV_IRQ_ERROR;
  if (error && !fence && !fence_popped_) fail("IRQ_STATUS.ERROR set with no FENCE_ERROR completion");
  if (fence_unflagged_ && !error) fail("a FENCE_ERROR completion did not set IRQ_STATUS.ERROR");
  fence_unflagged_ = fence && !error;
  fence_popped_ = fence;
  return any;
}

Job* Harness::job_at(uint64_t addr, int& sid, bool& in_flight) {
  in_flight = false;
  for (auto& sp : streams_) {
    StreamRun& s = *sp;
    sid = s.sid;
    uint64_t ring = drv_->ring_base(s.sid);
    if (ring && addr >= ring && addr < ring + 256ull * drv_->ring_entries(s.sid)) {
      auto it = s.ring_job.find(static_cast<uint32_t>((addr - ring) / 256));
      return it == s.ring_job.end() ? nullptr : it->second;
    }
    for (Job* j : s.pending) {
      // the 16-byte unit that holds the two bytes before the data is read too
      if (addr + 18 > j->bs_lo && addr < j->bs_hi) return j;
      if (addr >= j->area_lo && addr < j->area_hi) return j;
    }
    for (int i = 0; i < s.n_dpb; ++i)
      if (addr >= s.dpb[i] && addr < s.dpb[i] + s.dpb_bytes) {
        in_flight = true;
        return s.pending.empty() ? nullptr : s.pending.front();
      }
    for (Job* j : s.pending)
      if ((j->out_luma && addr >= j->out_luma && addr < j->out_luma + 1ull * j->pitch * j->luma_rows()) ||
          (j->out_chroma && addr >= j->out_chroma && addr < j->out_chroma + 1ull * j->pitch * j->chroma_rows())) {
        in_flight = true;
        return j;
      }
  }
  return nullptr;
}

bool Harness::done() const {
  for (auto& sp : streams_) {
    const StreamRun& s = *sp;
    if (!s.events.empty() || !s.pending.empty() || !s.resubmit.empty() || !s.outputs.empty() || s.closing ||
        s.reopen_pending || s.jpeg_next < s.jpeg_jobs.size() || !s.mpeg2_events.empty())
      return false;
  }
  return true;
}

// register rules of the interface specification, on a stream that carries no traffic
void Harness::register_test() {
  int sid = 15;
  while (sid > 0 && by_sid_.count(sid)) --sid;
  char buf[160];
  auto expect_read = [&](uint32_t addr, uint32_t want, uint32_t mask, bool want_ok, const char* what) {
    uint32_t v = 0;
    bool ok = sim_->read(addr, v);
    if (ok != want_ok || (v & mask) != (want & mask)) {
      snprintf(buf, sizeof buf, "register %s at 0x%04x reads 0x%08x%s, expected 0x%08x%s", what, addr, v,
               ok ? "" : " with PSLVERR", want & mask, want_ok ? "" : " with PSLVERR");
      fail(buf);
    }
  };
  auto expect_write = [&](uint32_t addr, uint32_t value, uint8_t strb, bool want_ok, const char* what) {
    bool ok = sim_->write(addr, value, strb);
    if (ok != want_ok) {
      snprintf(buf, sizeof buf, "register %s write at 0x%04x %s PSLVERR", what, addr, ok ? "got no" : "got");
      fail(buf);
    }
  };
  uint32_t base = HV_STREAM_BASE(sid);

  expect_read(HV_REG_ID, HV_ID_VALUE, ~0u, true, "ID");
  expect_read(0x0F00, 0, ~0u, false, "unmapped");
  expect_write(0x0F00, 1, 0xF, false, "unmapped");
  expect_write(HV_REG_IRQ_ENABLE, 0x1FFFFu, 0x3, false, "partial strobe IRQ_ENABLE");
  expect_read(HV_REG_IRQ_ENABLE, 0, ~0u, true, "IRQ_ENABLE after refused write");
  expect_write(HV_REG_IRQ_ENABLE, 0xFFFFFFFFu, 0xF, true, "IRQ_ENABLE");
  expect_read(HV_REG_IRQ_ENABLE, 0x1FFFFu, ~0u, true, "IRQ_ENABLE fields");
  expect_write(HV_REG_IRQ_ENABLE, 0, 0xF, true, "IRQ_ENABLE");

  // configuration of an idle stream
  expect_read(base + HV_S_STATUS, HV_S_STATUS_IDLE, 0xFFFu, true, "S_STATUS idle");
  expect_write(base + HV_S_CFG, 0xFFFFFFFFu, 0xF, true, "S_CFG");
  expect_read(base + HV_S_CFG, 0x1FFu, ~0u, true, "S_CFG fields");
  expect_write(base + HV_S_RING_LO, 0xFFFFFFFFu, 0xF, true, "S_RING_LO");
  expect_read(base + HV_S_RING_LO, 0xFFFFFF00u, ~0u, true, "S_RING_LO fields");
  expect_write(base + HV_S_RING_HI, 0xFFFFFFFFu, 0xF, true, "S_RING_HI");
  expect_read(base + HV_S_RING_HI, 0xFFu, ~0u, true, "S_RING_HI fields");
  expect_write(HV_DPB_LO(sid, 3), 0xFFFFFFFFu, 0xF, true, "DPB_LO");
  expect_read(HV_DPB_LO(sid, 3), 0xFFFFFF00u, ~0u, true, "DPB_LO fields");
  expect_write(base + HV_S_SIZE, HV_S_SIZE_VALUE(7, 5), 0xF, true, "S_SIZE");
  expect_read(base + HV_S_DPB_BYTES, HV_DPB_BYTES(7, 5), ~0u, true, "S_DPB_BYTES");
  expect_write(base + HV_S_RING_SIZE, 4, 0xF, true, "S_RING_SIZE");
  expect_write(base + HV_S_TAIL, 4, 0xF, false, "S_TAIL beyond the ring");
  expect_write(base + HV_S_TAIL, 3, 0xF, true, "S_TAIL");

  // OPEN is refused with a field out of range
  expect_write(base + HV_S_CFG, HV_S_CFG_STD(HV_STD_H264) | HV_S_CFG_N_DPB(18), 0xF, true, "S_CFG");
  expect_write(base + HV_S_CTRL, HV_S_CTRL_OPEN, 0xF, false, "OPEN with N_DPB 18");
  expect_write(base + HV_S_CFG, HV_S_CFG_STD(HV_STD_H264) | HV_S_CFG_N_DPB(2), 0xF, true, "S_CFG");
  expect_write(base + HV_S_SIZE, HV_S_SIZE_VALUE(2, 5), 0xF, true, "S_SIZE");
  expect_write(base + HV_S_CTRL, HV_S_CTRL_OPEN, 0xF, false, "OPEN with WIDTH_MBS 2");
  expect_read(base + HV_S_STATUS, HV_S_STATUS_IDLE, 0xFFFu, true, "S_STATUS after refused OPEN");
  expect_write(base + HV_S_SIZE, HV_S_SIZE_VALUE(7, 5), 0xF, true, "S_SIZE");
  expect_write(base + HV_S_CTRL, HV_S_CTRL_CLOSE, 0xF, true, "CLOSE of an idle stream");
  expect_read(base + HV_S_STATUS, HV_S_STATUS_IDLE, 0xFFFu, true, "S_STATUS after CLOSE of an idle stream");

  // an open stream with an empty ring
  uint64_t ring = alloc_.alloc(4 * 256, 256);
  expect_write(base + HV_S_RING_LO, static_cast<uint32_t>(ring), 0xF, true, "S_RING_LO");
  expect_write(base + HV_S_RING_HI, static_cast<uint32_t>(ring >> 32), 0xF, true, "S_RING_HI");
  expect_write(base + HV_S_TAIL, 0, 0xF, true, "S_TAIL");
  expect_write(base + HV_S_CTRL, HV_S_CTRL_OPEN, 0xF, true, "OPEN");
  expect_read(base + HV_S_STATUS, HV_S_STATUS_OPEN, 0xFFFu, true, "S_STATUS open");
  expect_read(base + HV_S_HEAD, 0, ~0u, true, "S_HEAD after OPEN");
  expect_read(base + HV_S_CPL_STATUS, 0, HV_CPL_VALID, true, "S_CPL_STATUS of an empty FIFO");
  expect_write(base + HV_S_CPL_POP, 1, 0xF, true, "S_CPL_POP of an empty FIFO");
  expect_write(base + HV_S_CFG, HV_S_CFG_N_DPB(3), 0xF, false, "S_CFG while open");
  expect_write(base + HV_S_SIZE, HV_S_SIZE_VALUE(9, 9), 0xF, false, "S_SIZE while open");
  expect_write(HV_DPB_LO(sid, 0), 0x1000, 0xF, false, "DPB_LO while open");
  expect_write(base + HV_S_CTRL, HV_S_CTRL_OPEN, 0xF, false, "OPEN while open");
  expect_read(base + HV_S_SIZE, HV_S_SIZE_VALUE(7, 5), ~0u, true, "S_SIZE after refused write");
  expect_write(base + HV_S_CTRL, HV_S_CTRL_CLOSE, 0xF, true, "CLOSE");
  uint64_t start = sim_->cycle();
  uint32_t st = 0;
  while (!(st & HV_S_STATUS_IDLE) && sim_->cycle() - start < 10000) sim_->read(base + HV_S_STATUS, st);
  if (!(st & HV_S_STATUS_IDLE)) fail("stream with an empty ring not idle 10000 cycles after CLOSE");
  expect_read(HV_REG_IRQ_STATUS, 0, ~0u, true, "IRQ_STATUS without completions");
  printf("register test on stream %d done\n", sid);
}

bool Harness::wait_in_flight(int sid) {
  uint64_t start = sim_->cycle();
  while (sim_->cycle() - start < 200000 && !sim_->hung()) {
    uint32_t status = 0;
    sim_->read(HV_REG_STATUS, status);
    if ((status & HV_STATUS_BUSY) && (sid < 0 || static_cast<int>(HV_STATUS_STREAM(status)) == sid)) {
      printf("picture of stream %u in flight at cycle %" PRIu64 "\n", HV_STATUS_STREAM(status), sim_->cycle());
      return true;
    }
    service_completions(false);
  }
  return false;
}

void Harness::do_engine_reset() {
  printf("engine reset at cycle %" PRIu64 "\n", sim_->cycle());
  reset_since_data_ = true;
  aborts_allowed_++;
  if (!sim_->write(HV_REG_CTRL, HV_CTRL_ENGINE_RESET)) fail("CTRL write got PSLVERR");
  uint32_t ctrl = 1, status = 0;
  uint64_t start = sim_->cycle();
  bool saw_busy = false;
  while (ctrl & HV_CTRL_ENGINE_RESET) {
    sim_->read(HV_REG_STATUS, status);
    saw_busy |= (status & HV_STATUS_ENGINE_RESET_BUSY) != 0;

    // The picture in flight will be aborted, and the pictures after it in a
    // P/B stream would predict from its buffer. Its stream is closed while
    // the reset runs, so none of them starts, and all go again after reopen.
    if (status & HV_STATUS_BUSY) {
      auto it = by_sid_.find(static_cast<int>(HV_STATUS_STREAM(status)));
      if (it != by_sid_.end() && it->second->has_inter && !it->second->closing) {
        printf("close stream %d during the engine reset\n", it->first);
        do_close(*it->second, "same");
      }
    }
    sim_->read(HV_REG_CTRL, ctrl);
    // the reset only goes from busy to finished, so a finished STATUS before a busy CTRL is an error
    if ((ctrl & HV_CTRL_ENGINE_RESET) && !(status & HV_STATUS_ENGINE_RESET_BUSY))
      fail("STATUS.ENGINE_RESET_BUSY low before CTRL.ENGINE_RESET read 1");
    if (sim_->cycle() - start > 200000) {
      fail("engine reset did not finish within 200000 cycles");
      return;
    }
  }
  if (!saw_busy) printf("engine reset finished before STATUS was read\n");
  // first access after the reset has finished
  uint32_t id = 0;
  if (!sim_->read(HV_REG_ID, id) || id != HV_ID_VALUE) fail("ID read right after the engine reset failed");
  printf("engine reset finished after %" PRIu64 " cycles\n", sim_->cycle() - start);
}

void Harness::do_hw_reset() {
  printf("hardware reset at cycle %" PRIu64 "\n", sim_->cycle());
  reset_since_data_ = true;
  sim_->hw_reset(6);
  drv_->forget_all();
  b_owner_.clear();
  cache_check_.reset();
  checker_.reset_transfers();
  fence_popped_ = fence_unflagged_ = false;
  uint32_t id = 0;
  if (!sim_->read(HV_REG_ID, id) || id != HV_ID_VALUE) fail("ID read in the first cycle after reset failed");
  uint32_t irq_status = 0;
  sim_->read(HV_REG_IRQ_STATUS, irq_status);
  if (irq_status) fail("IRQ_STATUS not clear after reset");
  for (auto& sp : streams_) {
    StreamRun& s = *sp;
    uint32_t st = drv_->stream_status(s.sid);
    if (!(st & HV_S_STATUS_IDLE)) fail("stream " + std::to_string(s.sid) + " not idle after reset");
    // pictures not completed before the reset are lost and go again
    for (auto it = s.pending.rbegin(); it != s.pending.rend(); ++it) s.resubmit.push_front(*it);
    s.pending.clear();
    s.closing = s.reopen_pending = false;
  }
  drv_->enable_irq(0x1FFFFu);
  for (auto& sp : streams_) open_stream(*sp, false);
}

void Harness::do_close(StreamRun& s, const std::string& reopen) {
  printf("close stream %d at cycle %" PRIu64 " with %zu pictures submitted\n", s.sid, sim_->cycle(), s.pending.size());
  drv_->close(s.sid);
  s.closing = true;
  s.reopen = reopen;
}

void Harness::finish_close(StreamRun& s) {
  if (!s.closing || !s.pending.empty()) return;
  uint32_t st = drv_->stream_status(s.sid);
  if (!(st & HV_S_STATUS_IDLE)) return;
  s.closing = false;
  s.aborted_in_close = false;
  printf("stream %d idle at cycle %" PRIu64 ", reopening with %s buffers\n", s.sid, sim_->cycle(),
         s.reopen == "same" ? "the same" : s.reopen == "new" ? "new" : "permuted");
  reassign_buffers(s);
  open_stream(s, false);
}

// The pictures that the stream holds move with their DPB index, so the
// resubmitted ones predict from what was decoded before the close. Only the
// planes and the motion store are copied, the row scratch holds nothing that
// outlives a picture.
void Harness::reassign_buffers(StreamRun& s) {
  if (s.reopen == "same") return;
  uint64_t old[17];
  std::copy(s.dpb, s.dpb + 17, old);
  for (int i = 0; i < s.n_dpb; ++i)
    s.dpb[i] = s.reopen == "new" ? alloc_.alloc(s.dpb_bytes, 256) : old[(i + 1) % s.n_dpb];
  uint64_t bytes = HV_DPB_SCRATCH_OFFSET(static_cast<uint64_t>(s.width_mbs), s.height_mbs);
  std::vector<std::vector<uint8_t>> contents(s.n_dpb, std::vector<uint8_t>(bytes));
  for (int i = 0; i < s.n_dpb; ++i) memory_.read(old[i], contents[i].data(), bytes);
  for (int i = 0; i < s.n_dpb; ++i) {
    memory_.write(s.dpb[i], contents[i].data(), bytes);
    cache_check_.host_write(s.dpb[i], bytes, sim_->cycle());
    printf("stream %d DPB buffer %d moves from 0x%010" PRIx64 " to 0x%010" PRIx64 "\n", s.sid, i, old[i], s.dpb[i]);
  }
  for (auto& held : s.dpb_job) held.second->buffer = s.dpb[held.first];
}

void Harness::per_cycle() {
  uint64_t c = sim_->cycle();
  if (opt_.max_cycles && c == opt_.max_cycles) {
    fail("watchdog: --max-cycles reached");
    stop_ = true;
  }
  if ((c & 1023) != 0) return;
  // a picture not yet started may wait for every other outstanding picture to use its whole bound
  uint64_t queue_bound = 0;
  int outstanding = 0;
  for (auto& sp : streams_)
    for (Job* j : sp->pending) {
      queue_bound += bound(*j);
      ++outstanding;
    }
  if (outstanding && c - last_axi_activity_ > kQuietLimit) {
    char buf[160];
    snprintf(buf, sizeof buf, "watchdog: no AXI transfer for %" PRIu64 " cycles with %d pictures outstanding", kQuietLimit,
             outstanding);
    fail(buf);
    stop_ = true;
    return;
  }
  // a picture whose descriptor was read after that of a picture still outstanding has not started
  uint64_t first_read = 0;
  for (auto& sp : streams_)
    for (Job* j : sp->pending)
      if (j->desc_read_cycle && (!first_read || j->desc_read_cycle < first_read)) first_read = j->desc_read_cycle;
  for (auto& sp : streams_)
    for (Job* j : sp->pending) {
      if (j->watchdog) continue;
      char buf[200];
      bool started = j->desc_read_cycle && j->desc_read_cycle == first_read;
      if (started && c - std::max(j->desc_read_cycle, last_completion_) > bound(*j)) {
        snprintf(buf, sizeof buf,
                 "watchdog: stream %d picture %d not complete %" PRIu64
                 " cycles after its descriptor read or the completion before it",
                 sp->sid, j->index, bound(*j));
      } else if (!j->desc_read_cycle && c - std::max(j->submit_cycle, last_completion_) > queue_bound) {
        snprintf(buf, sizeof buf, "watchdog: stream %d picture %d descriptor not read %" PRIu64 " cycles after the last completion",
                 sp->sid, j->index, queue_bound);
      } else {
        continue;
      }
      j->watchdog = true;
      stop_ = true;
      fail(buf);
    }
}

int Harness::run() {
  // memory observers
  sim_->axi().on_read = [this](const AxiRead& r) {
    last_axi_activity_ = r.cycle;
    if (r.id == 3 || r.id == 4) check_dpb_read(r);
    if (r.id == 4) cache_check_.reference_read(r.addr, static_cast<uint64_t>(r.beats) * sim_->axi().data_bytes(), r.cycle);
    if (r.id == 1 && split_addr_) {
      uint64_t bytes = static_cast<uint64_t>(r.beats) * sim_->axi().data_bytes();
      if (r.addr <= split_addr_ + 1 && split_addr_ < r.addr + bytes) split_read_ = true;
    }
    if (r.id == 1 && opt_.data_at >= 0) {
      uint64_t at = static_cast<uint64_t>(opt_.data_at), bytes = static_cast<uint64_t>(r.beats) * sim_->axi().data_bytes();
      if (r.addr <= at && at < r.addr + bytes) data_at_read_ = true;
      if (r.addr + bytes > kAddrMask + 1 || r.addr > kAddrMask - 4096)
        printf("slice-data read of %d beats at 0x%010" PRIx64 ", below address 0 by wrapping\n", r.beats, r.addr);
    }
    int sid = 0;
    bool in_flight = false;
    Job* j = job_at(r.addr, sid, in_flight);
    if (j) {
      j->read_bursts++;
      j->read_beats += r.beats;
      if (r.id == 4) {
        j->ref_bytes += static_cast<uint64_t>(sim_->axi().data_bytes()) * r.beats;
        j->ref_bursts++;
        j->ref_beats += r.beats;
      }
      if (r.id == 0 && r.addr >= drv_->ring_base(sid) && r.addr < drv_->ring_base(sid) + 256ull * drv_->ring_entries(sid))
        j->desc_read_cycle = r.cycle;
      if (r.id == 1) {
        if (!j->first_data_read) j->first_data_read = r.cycle;
        if (j != last_data_job_) {
          if (last_data_job_ && !reset_since_data_) {
            uint64_t sw = r.cycle - last_b_cycle_;
            switches_.push_back(sw);
            printf("switch to stream %d pic %d: %" PRIu64 " cycles\n", sid, j->index, sw);
            if (opt_.switch_limit && sw > opt_.switch_limit) {
              char buf[160];
              snprintf(buf, sizeof buf, "stream switch to stream %d picture %d took %" PRIu64 " cycles, limit %" PRIu64,
                       sid, j->index, sw, opt_.switch_limit);
              fail(buf);
            }
          }
          last_data_job_ = j;
          reset_since_data_ = false;
        }
      }
    }
    if (r.error) {
      const char* region = "no picture";
      if (j) {
        uint64_t ring = drv_->ring_base(sid);
        if (r.addr >= ring && r.addr < ring + 256ull * drv_->ring_entries(sid))
          region = "descriptor";
        else if (r.addr >= j->job.slice_list_addr && r.addr < j->area_hi)
          region = "slice list";
        else if (r.addr >= j->area_lo && r.addr < j->area_hi)
          region = "table";
        else if (r.addr + 18 > j->bs_lo && r.addr < j->bs_hi)
          region = "slice data";
        else
          region = "stream buffer";
      }
      printf("injected SLVERR on read ARID %d #%d at 0x%010" PRIx64 " (%s)\n", r.id, r.index_in_class, r.addr, region);
      if (j) {
        j->axi_error = true;

        // The descriptor, the tables and single slice entry of MPEG-2 and JPEG pictures, and the scaling
        // table and first four slice entries of H.264 pictures are read before the picture starts, so an
        // error there ends it at once. A later H.264 entry or a reference table conceals its slice.
        bool dropped = false;
        if (r.id == 0) {
          const uint64_t end = r.addr + static_cast<uint64_t>(r.beats) * sim_->axi().data_bytes();
          auto overlaps = [&](uint64_t lo, uint64_t bytes) { return r.addr < lo + bytes && lo < end; };
          const hv::PictureJob& job = j->job;
          const uint64_t entries = std::min<uint64_t>(4, job.slices.size()) * HV_SLICE_ENTRY_BYTES;
          dropped = j->mpeg2 || j->jpeg || !strcmp(region, "descriptor") ||
                    (job.scaling_addr && overlaps(job.scaling_addr, HV_SCALING_TABLE_BYTES)) ||
                    overlaps(job.slice_list_addr, entries);
        }
        bool again = dropped && !j->jpeg && !j->desc_error_read;
        if (dropped) {
          j->desc_error_read = true;
          j->lost_descriptor |= !strcmp(region, "descriptor");
          j->model = hv::read_error_before_start(j->model, j->lost_descriptor);
          printf("stream %d picture %d ends before its start, model %s mbs 0 concealed 0\n", sid, j->index,
                 code_name(j->model.status));
        }
        if (r.id == 0 && !dropped) j->unpredictable = true;
        if ((dropped || j->unpredictable) && j->expect) j->expect->check_mbs = j->expect->check_pixels = false;
        for (auto& sp : streams_) {
          if (!again || sp->sid != sid) continue;
          if (!j->mpeg2)
            drop_h264(*sp, *j);
          else if (!avc_build_)
            drop_mpeg2(*sp, *j);
        }
      }
    }
  };
  sim_->axi().on_write = [this](const AxiWriteBurst& w) {
    last_axi_activity_ = w.cycle;
    int sid = 0;
    bool in_flight = false;
    Job* j = job_at(w.addr, sid, in_flight);
    b_owner_[w.id].push_back(j);
    if (w.id == 2) cache_check_.write_issued(w.id, w.addr, static_cast<uint64_t>(w.beats) * sim_->axi().data_bytes());
    if (!j) {
      char buf[128];
      snprintf(buf, sizeof buf, "AXI write burst at 0x%010" PRIx64 " outside every buffer of a submitted picture", w.addr);
      fail(buf);
      return;
    }
    // only the picture being decoded writes, into its own stream's buffers and its own output window
    bool in_dpb = false;
    for (auto& sp : streams_)
      if (sp->sid == sid)
        for (int i = 0; i < sp->n_dpb; ++i) in_dpb |= w.addr >= sp->dpb[i] && w.addr < sp->dpb[i] + sp->dpb_bytes;
    bool own = last_data_job_ && (j == last_data_job_ || (in_dpb && sid == job_stream(last_data_job_)));
    if (last_data_job_ && !own) {
      char buf[200];
      snprintf(buf, sizeof buf,
               "AXI write burst at 0x%010" PRIx64 " into stream %d buffers while stream %d picture %d is decoding", w.addr,
               sid, job_stream(last_data_job_), last_data_job_->index);
      fail(buf);
    }
    j->writes++;
    if (w.error) {
      printf("injected SLVERR on write #%d at 0x%010" PRIx64 "\n", w.index, w.addr);
      j->axi_error = true;
    }
  };
  sim_->axi().on_write_beat = [this](uint64_t, int, uint64_t addr, const uint8_t*, uint32_t strb, int bytes) {
    // bytes of an NV12 window outside the crop columns must never be written
    for (auto& sp : streams_)
      for (Job* j : sp->pending) {
        if (!j->pitch) continue;
        for (int k = 0; k < 2; ++k) {
          uint64_t base = k ? j->out_chroma : j->out_luma;
          if (k && !base) continue;
          uint64_t rows = k ? j->chroma_rows() : j->luma_rows();
          uint64_t cols = k ? j->chroma_columns() : static_cast<uint64_t>(j->job.crop_width);
          for (int i = 0; i < bytes; ++i) {
            if (!(strb & (1u << i))) continue;
            uint64_t a = addr + i;
            if (a < base || a >= base + rows * j->pitch) continue;
            if ((a - base) % j->pitch >= cols) {
              char buf[160];
              snprintf(buf, sizeof buf, "stream %d picture %d %s write at 0x%010" PRIx64 " outside the crop columns",
                       sp->sid, j->index, j->jpeg ? "JPEG" : "NV12", a);
              fail(buf);
              return;
            }
          }
        }
      }
  };
  sim_->axi().on_rbeat = [this](uint64_t cycle, int, bool) { last_axi_activity_ = cycle; };
  sim_->axi().on_bresp = [this](uint64_t cycle, int id, bool) {
    last_axi_activity_ = cycle;
    uint64_t previous_b = last_b_cycle_;
    last_b_cycle_ = cycle;
    if (id == 2) cache_check_.write_done(id, cycle);
    auto& q = b_owner_[id];
    if (q.empty()) return;
    Job* owner = q.front();
    q.pop_front();
    if (!owner) return;
    owner->last_b_cycle = cycle;

    // a picture starts after every write of the one before it has its response
    if (!owner->started_after) owner->started_after = previous_b ? previous_b : 1;
  };
  sim_->on_cycle = [this]() { per_cycle(); };

  // reset and bring-up
  sim_->hw_reset(5);
  uint32_t id = 0, build = 0;
  if (!sim_->read(HV_REG_ID, id) || id != HV_ID_VALUE) {
    char buf[64];
    snprintf(buf, sizeof buf, "ID reads 0x%08x", id);
    fail(buf);
  }
  sim_->read(HV_REG_BUILD, build);
  build_ = build;
  avc_build_ = (build & HV_BUILD_AVC) != 0;
  printf("build 0x%08x: %u streams, %u AXI data bytes\n", build, HV_BUILD_STREAMS(build), HV_BUILD_AXI_BYTES(build));
  if (HV_BUILD_AXI_BYTES(build) != 16 && HV_BUILD_AXI_BYTES(build) != 8) fail("BUILD reports no AXI data width");
  if (static_cast<int>(HV_BUILD_AXI_BYTES(build)) != sim_->axi().data_bytes()) fail("BUILD AXI data bytes differ from the wdata port width");

  for (auto& s : opt_.streams) {
    std::unique_ptr<StreamRun> run(new StreamRun());
    run->sid = s.first;
    run->path = s.second;
    run->model.options.inter_slices = true;
    run->model.options.hw_cabac = true;
    run->model.options.hw_interlaced = true;
    if (by_sid_.count(s.first)) usage("stream id given twice");
    if (!load_stream(*run)) return 1;
    auto it = opt_.checks.find(s.first);
    if (it != opt_.checks.end()) {
      run->yuv = fopen(it->second.c_str(), "rb");
      if (!run->yuv) {
        fail("cannot open " + it->second);
        return 1;
      }
    }
    by_sid_[s.first] = run.get();
    streams_.push_back(std::move(run));
  }
  for (int sid : opt_.no_interlaced_cfg)
    if (!by_sid_.count(sid) || !by_sid_[sid]->mpeg2) {
      fail("--no-interlaced-cfg names stream " + std::to_string(sid) + ", which is not an MPEG-2 stream of the run");
      return 1;
    }
  if ((opt_.crop_offset_x || opt_.crop_offset_y) && !streams_.front()->mpeg2) {
    fail("--crop-offset applies to MPEG-2 streams, and the first stream is not one");
    return 1;
  }
  if (!opt_.ref_edits.empty() && (streams_.front()->mpeg2 || streams_.front()->jpeg)) {
    fail("--ref-edit applies to H.264 streams, and the first stream is not one");
    return 1;
  }
  for (const RefEdit& e : opt_.ref_edits)
    if (e.picture >= streams_.front()->decode_events) {
      fail("--ref-edit names picture " + std::to_string(e.picture) + ", which the first stream does not decode");
      return 1;
    }
  if (opt_.reg_test) register_test();

  // zeros at the top of the address space, which a lead-in wrapping below address 0 would count
  if (opt_.data_at >= 0) memory_.fill(kAddrMask - 15, 0, 16);
  drv_->enable_irq(0x1FFFFu);
  for (auto& s : streams_)
    if (!open_stream(*s, true)) return 1;

  uint64_t last_poll = 0;
  while (!done() && failures_.size() < 20 && !stop_ && !sim_->hung()) {
    uint64_t c = sim_->cycle();
    if (opt_.max_cycles && c >= opt_.max_cycles) break;
    int in_flight = 0;
    for (auto& s : streams_) in_flight += static_cast<int>(s->pending.size());
    auto due = [&](uint64_t at, bool& done_flag, const char* what, int sid) {
      if (!at || done_flag || c < at) return false;
      done_flag = true;
      // an injection is only worth something with a picture in flight, so wait for one
      if (!in_flight || !wait_in_flight(sid)) {
        fail(std::string(what) + " found no picture in flight");
        return false;
      }
      return true;
    };
    if (due(opt_.eng_reset_at, eng_reset_done_, "engine reset", -1)) do_engine_reset();
    if (due(opt_.hw_reset_at, hw_reset_done_, "hardware reset", -1)) do_hw_reset();
    if (due(opt_.close_at, close_done_, "close", opt_.close_sid) && by_sid_.count(opt_.close_sid))
      do_close(*by_sid_[opt_.close_sid], opt_.reopen);
    bool progress = service_completions(c - last_poll > 4096);
    if (c - last_poll > 4096) last_poll = c;
    for (auto& s : streams_) {
      progress |= advance(*s);
      if (s->closing) finish_close(*s);
    }
    if (!progress)
      for (int k = 0; k < 8 && !sim_->irq(); ++k) sim_->tick();
  }

  // final checks
  char buf[256];
  if (stop_ && !sim_->hung()) {
    uint32_t status = 0;
    sim_->read(HV_REG_STATUS, status);
    printf("state at stop: STATUS 0x%08x, AXI reads outstanding %d, writes outstanding %d\n", status,
           sim_->axi().outstanding_reads(), sim_->axi().outstanding_writes());
    for (auto& sp : streams_) {
      uint32_t st = 0, head = 0;
      sim_->read(HV_STREAM_REG(sp->sid, HV_S_STATUS), st);
      sim_->read(HV_STREAM_REG(sp->sid, HV_S_HEAD), head);
      printf("  stream %d S_STATUS 0x%08x S_HEAD %u tail %u pending %zu\n", sp->sid, st, head, drv_->tail(sp->sid),
             sp->pending.size());
    }
  }
  if (!done() && failures_.empty()) fail("run ended with pictures outstanding");
  if (fence_unflagged_) {
    uint32_t status = 0;
    sim_->read(HV_REG_IRQ_STATUS, status);
    if (!(status & HV_IRQ_ERROR)) fail("the last FENCE_ERROR completion did not set IRQ_STATUS.ERROR");
  }
  for (auto& sp : streams_) {
    StreamRun& s = *sp;
    if (!s.pending.empty()) {
      snprintf(buf, sizeof buf, "stream %d: %zu pictures never completed (first: picture %d seq %u)", s.sid,
               s.pending.size(), s.pending.front()->index, s.pending.front()->seq);
      fail(buf);
    }
    if (s.yuv && s.mpeg2) {
      // every frame of the reference is output once when the whole stream is decoded
      const auto& sequence = s.mpeg2_driver.sequence;
      long frame = static_cast<long>(sequence.horizontal_size) * sequence.vertical_size +
                   2L * ((sequence.horizontal_size + 1) / 2) * ((sequence.vertical_size + 1) / 2);
      fseek(s.yuv, 0, SEEK_END);
      long frames = frame ? ftell(s.yuv) / frame : 0;
      if (!opt_.max_pics && done() && (frames != s.display_frames || s.frames_compared != s.display_frames)) {
        snprintf(buf, sizeof buf, "stream %d: reference yuv holds %ld frames, the stream %d in display order, %d compared",
                 s.sid, frames, s.display_frames, s.frames_compared);
        fail(buf);
      }
      fclose(s.yuv);
    } else if (s.yuv) {
      uint8_t extra;
      if (fread(&extra, 1, 1, s.yuv) == 1 && s.events.empty() && !opt_.max_pics)
        fail("stream " + std::to_string(s.sid) + ": reference yuv has more frames than were output");
      fclose(s.yuv);
    }
  }
  for (const auto& e : sim_->axi().errors()) fail("AXI protocol: " + e);
  for (const auto& e : sim_->apb().errors()) fail("APB: " + e);
  for (const auto& e : sim_->errors()) fail("reset: " + e);
  for (const auto& e : drv_->errors()) fail("driver: " + e);
  if (sim_->axi().pending_injections() > 0) fail("an injected AXI error never triggered");
  auto injection = [&](uint64_t at, bool happened, const char* what) {
    if (!at || happened) return;
    snprintf(buf, sizeof buf, "%s requested at cycle %" PRIu64 " never happened, the run ended at cycle %" PRIu64, what,
             at, sim_->cycle());
    fail(buf);
  };
  injection(opt_.eng_reset_at, eng_reset_done_, "engine reset");
  injection(opt_.hw_reset_at, hw_reset_done_, "hardware reset");
  injection(opt_.close_at, close_done_, "close");
  if (opt_.data_at >= 0 && !data_at_read_)
    fail("no slice-data read covered address " + std::to_string(opt_.data_at) + ", where the first slice's data starts");
  if (split_addr_ && !split_read_)
    fail("no slice-data read covered the split marker at address " + std::to_string(split_addr_));
  if (checker_.failed())
    fail("unit boundary mismatches: " + std::to_string(checker_.mismatches()) + ", the first: " + checker_.first());
  bool mpeg2 = false;
  for (auto& sp : streams_) mpeg2 |= sp->mpeg2;
  if (mpeg2 && !avc_build_ && !(build_ & HV_BUILD_MPEG2)) fail("BUILD.MPEG2 is clear in the full build");
  if (mpeg2 && avc_build_ && (build_ & HV_BUILD_MPEG2)) fail("BUILD.MPEG2 is set in the avc build");

  // +verilator+error+limit lets a run go on past an assertion, which still fails it
  if (context_->errorCount() > 0)
    fail("RTL assertions failed " + std::to_string(context_->errorCount()) + " times");
  for (auto& sp : streams_) report_clip(*sp);

  double mean_cpm = 0;
  for (double v : cycles_per_mb_) mean_cpm += v;
  if (!cycles_per_mb_.empty()) mean_cpm /= cycles_per_mb_.size();
  uint64_t sw_max = 0, sw_sum = 0;
  for (uint64_t v : switches_) {
    sw_max = std::max(sw_max, v);
    sw_sum += v;
  }
  const AxiSlave& axi = sim_->axi();
  uint64_t bursts = 0, beats = 0;
  for (int i = 0; i < 16; ++i) {
    bursts += axi.read_bursts[i];
    beats += axi.read_beats[i];
  }
  printf("summary: cycles %" PRIu64 " pictures-checked %d frames-checked %d frames-skipped %d mb-records %" PRIu64
         " blocks %" PRIu64 " dbf-bytes %" PRIu64 "\n",
         sim_->cycle(), pictures_checked_, frames_checked_, frames_skipped_, checker_.records_checked(),
         checker_.blocks_checked(), checker_.bytes_checked());
  printf("summary: mean cycles/mb %.1f, switches %zu mean %.0f max %" PRIu64 ", mean read burst %.2f beats\n",
         mean_cpm, switches_.size(), switches_.empty() ? 0.0 : static_cast<double>(sw_sum) / switches_.size(), sw_max,
         bursts ? static_cast<double>(beats) / bursts : 0.0);
  if (lowest_psnr_ < 99.0) printf("summary: lowest MPEG-2 plane PSNR against ffmpeg %.2f dB\n", lowest_psnr_);
  printf("summary: reference reads checked in %" PRIu64 " pictures, %" PRIu64 " sample units\n",
         cache_check_.pictures_checked(), cache_check_.units_checked());
  printf("summary: read bursts by ARID");
  for (int i = 0; i < 5; ++i) printf(" %d:%" PRIu64, i, axi.read_bursts[i]);
  printf(", write bursts %" PRIu64 "\n", axi.write_bursts);
  sim_->final_eval();
  if (!failures_.empty()) {
    printf("RESULT FAIL (%zu failures) first: %s\n", failures_.size(), failures_.front().c_str());
    return 1;
  }
  printf("RESULT PASS\n");
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  Options opt = parse(argc, argv);
  std::unique_ptr<VerilatedContext> context(new VerilatedContext());
  context->randReset(2);
  context->randSeed(static_cast<int>(opt.seed & 0x7FFFFFFF));
  context->commandArgs(argc, argv);
  Harness harness(opt, context.get());
  return harness.run();
}
