#include <cstdint>
#include <cstdio>
#include <algorithm>
#include <cstdlib>
#include <string>
#include <vector>

#include "hv_bitreader.h"
#include "hv_driver.h"
#include "hv_model.h"
#include "hv_syntax.h"
#include "svdpi.h"

void worst_b_slice(int width, int height, uint64_t* data_addr, int* data_bit, uint64_t* end_addr, int* qp);
void many_refs_slice(int mbs, uint64_t* data_addr, int* data_bit, uint64_t* end_addr);
const hv::MemReader& generator_mem();

namespace {

constexpr uint64_t kStreamBase = 0x10000;

// lists of partitions 0 and 1 of B macroblock types 0 to 21 (ITU-T H.264, table 7-14)
const int kBLists[22][2] = {{0, 0}, {1, 0}, {2, 0}, {3, 0}, {1, 1}, {1, 1}, {2, 2}, {2, 2},
                            {1, 2}, {1, 2}, {2, 1}, {2, 1}, {1, 3}, {1, 3}, {2, 3}, {2, 3},
                            {3, 1}, {3, 1}, {3, 2}, {3, 2}, {3, 3}, {3, 3}};
const int kBSubLists[13] = {0, 1, 2, 3, 1, 1, 2, 2, 3, 3, 1, 2, 3};

struct InterPicture {
  hv::PictureJob job;
  std::vector<hv::MbRecord> mbs;
  hv::PictureResult result;
};

struct Got {
  int blk;
  int coef[16];
};

std::vector<uint8_t> stream;
std::vector<InterPicture> pictures;
size_t current = 0;
bool active = false;
bool from_stream = true;
std::vector<std::vector<Got>> got;
int next_record = 0;
int errors = 0;
int records_checked = 0, blocks_checked = 0;
int seen[9] = {};
int seen_sub8x8 = 0, seen_ref_error = 0, seen_bi = 0;
int cabac_pictures = 0, cabac_records = 0;
int field_pictures = 0, field_records = 0;
bool mbaff_run = false;
int mbaff_pictures = 0, mbaff_field_mbs = 0, mbaff_frame_mbs = 0;

bool read_file(const char* path, std::vector<uint8_t>& out) {
  FILE* f = fopen(path, "rb");
  if (!f) return false;
  uint8_t buf[65536];
  size_t n;
  while ((n = fread(buf, 1, sizeof buf, f)) > 0) out.insert(out.end(), buf, buf + n);
  fclose(f);
  return true;
}

const InterPicture& pic() { return pictures[current]; }

}  // namespace

extern "C" {

int tb_inter_mem(long long addr, int* byte) {
  if (!active || !from_stream) return 0;
  uint64_t a = (uint64_t)addr;
  *byte = (a >= kStreamBase && a < kStreamBase + stream.size()) ? stream[a - kStreamBase] : 0;
  return 1;
}

// decodes a whole stream with the reference driver and model, returns the picture count
int tb_inter_load(const char* path) {
  stream.clear();
  pictures.clear();
  current = 0;
  if (!read_file(path, stream)) {
    printf("ERROR: cannot read %s\n", path);
    return -1;
  }
  hv::SpanMem mem(stream.data(), stream.size(), kStreamBase);
  std::vector<hv::NalUnit> nals = hv::split_annexb(stream.data(), stream.size(), kStreamBase);
  hv::H264Driver drv;
  hv::H264Model model;
  model.options.inter_slices = true;
  auto process = [&]() {
    while (!drv.events.empty()) {
      hv::DriverEvent ev = drv.events.front();
      drv.events.pop_front();
      if (ev.kind != hv::DriverEvent::DECODE) continue;
      InterPicture p;
      p.job = ev.job;
      p.result = model.decode_picture(ev.job, mem);
      p.mbs = model.records();
      pictures.push_back(p);
    }
  };
  for (const hv::NalUnit& n : nals) {
    drv.push_nal(mem, n);
    process();
  }
  drv.flush();
  process();
  return (int)pictures.size();
}

// a picture of worst-case B_8x8 macroblocks decoded by the model, returns its picture index
int tb_inter_worst() {
  hv::PictureJob job;
  job.structure = hv::PIC_FRAME;
  job.chroma = 1;
  job.width_mbs = 4;
  job.height_mbs = 2;
  job.pic_mbs = 8;
  job.direct_8x8_inference = true;
  job.target_dpb = 2;
  hv::JobSlice s;
  s.last = true;
  s.slice_type = hv::SLICE_B;
  s.num_ref_l0_minus1 = 1;
  s.num_ref_l1_minus1 = 1;
  for (int l = 0; l < 2; ++l)
    for (int i = 0; i < 2; ++i) {
      s.ref_list[l][i].valid = true;
      s.ref_list[l][i].dpb = i;
      s.ref_list[l][i].poc = l ? 4 + 2 * i : -2 - 2 * i;
    }
  worst_b_slice(job.width_mbs, job.height_mbs, &s.data_addr, &s.data_bit, &s.end_addr, &s.slice_qp);
  job.slices.push_back(s);
  hv::H264Model model;
  model.options.inter_slices = true;
  for (int i = 0; i < 2; ++i) model.dpb(i).alloc(64, 32, 32, 16);
  InterPicture p;
  p.job = job;
  p.result = model.decode_picture(job, generator_mem());
  p.mbs = model.records();
  for (const std::string& e : p.result.errors) printf("worst-case picture: %s\n", e.c_str());
  pictures.push_back(p);
  return (int)pictures.size() - 1;
}

// a field picture of P_8x8 macroblocks with 32 active references in list 0, returns its picture index.
// With split set the picture has two slices of 5 and 3 macroblocks, and with beyond set the second one
// starts at the field's macroblock count, which a frame of the same size would still hold.
int tb_inter_many_refs(int bottom, int split, int beyond) {
  hv::PictureJob job;
  job.structure = bottom ? hv::PIC_BOTTOM : hv::PIC_TOP;
  job.interlaced = true;
  job.chroma = 1;
  job.width_mbs = 4;
  job.height_mbs = 4;
  job.pic_mbs = 8;
  job.target_dpb = 2;
  hv::JobSlice s;
  s.last = true;
  s.slice_type = hv::SLICE_P;
  s.num_ref_l0_minus1 = 31;
  for (int i = 0; i < 32; ++i) {
    s.ref_list[0][i].valid = true;
    s.ref_list[0][i].dpb = (i / 2) % 2;
    s.ref_list[0][i].parity = 1 + (i + bottom) % 2;
    s.ref_list[0][i].poc = -2 - i;
  }
  if (split) {
    hv::JobSlice second = s;
    s.last = false;
    many_refs_slice(5, &s.data_addr, &s.data_bit, &s.end_addr);
    second.slice_num = 1;
    second.first_mb = beyond ? job.pic_mbs : 5;
    many_refs_slice(3, &second.data_addr, &second.data_bit, &second.end_addr);
    job.slices.push_back(s);
    job.slices.push_back(second);
  } else {
    many_refs_slice(job.pic_mbs, &s.data_addr, &s.data_bit, &s.end_addr);
    job.slices.push_back(s);
  }
  hv::H264Model model;
  model.options.inter_slices = true;
  for (int i = 0; i < 2; ++i) model.dpb(i).alloc(64, 64, 32, 32);
  InterPicture p;
  p.job = job;
  p.result = model.decode_picture(job, generator_mem());
  p.mbs = model.records();
  for (const std::string& e : p.result.errors) printf("picture with 32 references: %s\n", e.c_str());
  int top = 0;
  for (const hv::MbRecord& m : p.mbs)
    for (int q = 0; q < 4; ++q) top = std::max(top, m.ref_idx[0][q]);
  bool want_error = split && beyond;
  if ((!split && top != 31) || p.result.parse_error != want_error || (want_error && p.result.concealed != 3)) {
    printf("ERROR: the picture with 32 references reaches ref_idx %d, parse error %d, %d concealed\n", top,
           p.result.parse_error, p.result.concealed);
    errors++;
  }
  pictures.push_back(p);
  return (int)pictures.size() - 1;
}

void tb_inter_picture(int index, int* width, int* height, int* mono, int* t8, int* inference, int* count) {
  current = (size_t)index;
  active = true;
  from_stream = !pic().job.slices.empty() && pic().job.slices[0].data_addr >= kStreamBase &&
                pic().job.slices[0].data_addr < kStreamBase + stream.size();
  got.clear();
  next_record = 0;
  const hv::PictureJob& j = pic().job;
  *width = j.width_mbs;
  *height = j.field() ? j.height_mbs / 2 : j.height_mbs;
  *mono = j.chroma == 0;
  *t8 = j.transform_8x8_mode;
  *inference = j.direct_8x8_inference;
  *count = (int)j.slices.size();
  if (j.cabac) cabac_pictures++;
  if (j.field()) field_pictures++;
  if (j.structure == hv::PIC_MBAFF) mbaff_pictures++;
  if (j.structure == hv::PIC_MBAFF && !mbaff_run) {
    printf("ERROR: picture %d is an MBAFF frame\n", index);
    errors++;
  }
}

int tb_inter_structure() { return pic().job.structure; }

void tb_inter_done() { active = false; }

void tb_inter_entry(int k, int* slice_num, int* last, int* entry_error, int* first_mb, long long* data_addr,
                    int* data_bit, long long* end_addr, int* slice_type, int* qp, int* deblock_idc, int* alpha,
                    int* beta, int* refs_l0, int* refs_l1) {
  const hv::JobSlice& s = pic().job.slices[k];
  *slice_num = s.slice_num;
  *last = s.last;
  *entry_error = s.entry_error;
  *first_mb = s.first_mb;
  *data_addr = (long long)s.data_addr;
  *data_bit = s.data_bit;
  *end_addr = (long long)s.end_addr;
  *slice_type = s.slice_type;
  *qp = s.slice_qp;
  *deblock_idc = s.deblock_idc;
  *alpha = s.alpha_offset_div2;
  *beta = s.beta_offset_div2;
  *refs_l0 = s.num_ref_l0_minus1;
  *refs_l1 = s.num_ref_l1_minus1;
}

// cabac_init_idc of slice k, or -1 in a CAVLC picture
int tb_inter_cabac_init(int k) { return pic().job.cabac ? pic().job.slices[k].cabac_init_idc : -1; }

int tb_inter_ref_valid(int k, int list, int idx) { return pic().job.slices[k].ref_list[list][idx].valid; }

void tb_inter_got_block(int blk, const svBitVecVal* coef) {
  Got b;
  b.blk = blk;
  for (int i = 0; i < 16; ++i) b.coef[i] = (int16_t)((coef[i / 2] >> (16 * (i % 2))) & 0xffff);
  if ((int)got.size() <= next_record) got.resize(next_record + 1);
  got[next_record].push_back(b);
}

// one record in decoding order with its inter syntax, returns 0 when it matches
int tb_inter_check(int mb_x, int mb_y, int slice_num, int kind, int t8, int cbp, int qp, int luma_nz,
                   int luma_dc_nz, int chroma_dc_nz, int cb_ac_nz, int cr_ac_nz, int coef_sent, int partition,
                   const svBitVecVal* sub_type, const svBitVecVal* ref_l0, const svBitVecVal* ref_l1,
                   const svBitVecVal* mvd_l0, const svBitVecVal* mvd_l1, int i16, const svBitVecVal* modes,
                   int chroma_mode, int field, int bottom) {
  const InterPicture& p = pic();
  int idx = next_record++;
  records_checked++;
  int bad = 0;
  auto expect = [&](const char* what, int got_value, int want) {
    if (got_value != want) {
      if (bad < 8)
        printf("picture %zu record %d %s: got %d expected %d\n", current, idx, what, got_value, want);
      bad++;
    }
  };
  if (idx >= (int)p.mbs.size()) {
    printf("record %d beyond the picture\n", idx);
    errors++;
    return 1;
  }
  const hv::MbRecord& e = p.mbs[idx];
  int want_kind = e.kind;
  if (p.job.cabac) cabac_records++;
  expect("mb_x", mb_x, e.mb_x);
  expect("mb_y", mb_y, e.mb_y);
  expect("kind", kind, want_kind);
  expect("field", field, p.job.field() || e.field);
  if (p.job.field()) field_records++;
  if (p.job.structure == hv::PIC_MBAFF) {
    expect("bottom", bottom, e.addr & 1);
    (e.field ? mbaff_field_mbs : mbaff_frame_mbs)++;
  }
  if (want_kind >= 0 && want_kind <= 8) seen[want_kind]++;
  if (want_kind == hv::MB_CONCEAL) {
    expect("coef_sent", coef_sent, 0);
    errors += bad;
    return bad;
  }
  expect("slice_num", slice_num, e.slice_num);
  expect("qp", qp, e.qp_y);

  // nz flags of I_PCM and the luma flags of Intra16x16 follow the record rules of the top-level checker
  bool coded = want_kind != hv::MB_IPCM;
  if (coded) {
    expect("cbp", cbp, e.cbp);
    expect("transform_8x8", t8, e.transform_8x8);
    if (want_kind != hv::MB_I16X16) expect("luma_nz", luma_nz, e.luma_nz);
    expect("luma_dc_nz", luma_dc_nz, e.luma_dc_nz);
    expect("chroma_dc_nz", chroma_dc_nz, e.chroma_dc_nz);
    expect("cb_ac_nz", cb_ac_nz, e.cb_ac_nz);
    expect("cr_ac_nz", cr_ac_nz, e.cr_ac_nz);
  }
  bool intra_coded = want_kind == hv::MB_I4X4 || want_kind == hv::MB_I8X8 || want_kind == hv::MB_I16X16;
  if (intra_coded && p.job.chroma) expect("chroma_mode", chroma_mode, e.chroma_mode);
  if (want_kind == hv::MB_I16X16) expect("i16_mode", i16, e.i16_mode);
  if (want_kind == hv::MB_I4X4 || want_kind == hv::MB_I8X8)
    for (int b = 0; b < 16; ++b) expect("intra mode", (int)((modes[b / 8] >> (4 * (b % 8))) & 15), e.intra_modes[b]);

  // inter syntax, ref_idx only where a list is read or inferred and mvd on every 4x4 block
  bool inter = want_kind == hv::MB_P || want_kind == hv::MB_B;
  bool skip = want_kind == hv::MB_P_SKIP || want_kind == hv::MB_B_SKIP;
  if (skip) expect("partition", partition, 3);
  if (inter) {
    bool b = want_kind == hv::MB_B;
    expect("partition", partition, e.partition);
    int lists[4] = {0, 0, 0, 0};  // per 8x8 block, 0 for direct
    if (e.partition == 3 && !(b && e.mb_type == 0)) {
      for (int q = 0; q < 4; ++q) {
        int t = e.sub_mb_type[q];
        expect("sub_type", (int)((sub_type[0] >> (4 * q)) & 15), t);
        lists[q] = b ? kBSubLists[t] : 1;
        if (t >= (b ? 4 : 1)) seen_sub8x8++;
      }
    } else if (e.partition == 3) {
      for (int q = 0; q < 4; ++q) expect("sub_type", (int)((sub_type[0] >> (4 * q)) & 15), 0);
    } else {
      int l0 = b ? kBLists[e.mb_type][0] : 1;
      int l1 = b ? kBLists[e.mb_type][1] : (e.partition ? 1 : 0);
      if (b) {
        expect("sub_type[0]", (int)(sub_type[0] & 15), l0);
        expect("sub_type[1]", (int)((sub_type[0] >> 4) & 15), e.partition ? l1 : 0);
      } else {
        expect("sub_type", (int)(sub_type[0] & 0xffff), 0);
      }
      for (int q = 0; q < 4; ++q) {
        int part = e.partition == 0 ? 0 : e.partition == 1 ? q / 2 : q % 2;
        lists[q] = part ? l1 : l0;
      }
      if (l0 == 3 || l1 == 3) seen_bi++;
    }
    for (int q = 0; q < 4; ++q) {
      for (int l = 0; l < 2; ++l) {
        if (!(lists[q] & (1 << l))) continue;
        const svBitVecVal* r = l ? ref_l1 : ref_l0;
        expect(l ? "ref_idx_l1" : "ref_idx_l0", (int)((r[0] >> (5 * q)) & 31), e.ref_idx[l][q]);
      }
    }
    for (int l = 0; l < 2; ++l) {
      const svBitVecVal* m = l ? mvd_l1 : mvd_l0;
      for (int blk = 0; blk < 16; ++blk) {
        for (int c = 0; c < 2; ++c) {
          int bit = 32 * blk + 16 * c;
          int v = (int16_t)((m[bit / 32] >> (bit % 32)) & 0xffff);
          bool used = (lists[blk / 4] >> l) & 1;
          expect(l ? "mvd_l1" : "mvd_l0", v, used ? e.mvd[l][blk][c] : 0);
        }
      }
    }
  }

  // which blocks travel is free, a block left out must be zero
  std::vector<Got> have = idx < (int)got.size() ? got[idx] : std::vector<Got>();
  int have_mask = 0;
  for (const Got& g : have) have_mask |= 1 << g.blk;
  expect("blocks sent vs coef_sent", have_mask, coef_sent);
  for (int blk = 0; blk < hv::NUM_COEF_BLKS; ++blk) {
    bool want_in = (e.coef_sent >> blk) & 1;
    const Got* g = nullptr;
    for (const Got& h : have)
      if (h.blk == blk) g = &h;
    if (g || want_in) blocks_checked++;
    for (int i = 0; i < 16; ++i) {
      int want = want_in ? e.coef[blk][i] : 0;
      int value = g ? g->coef[i] : 0;
      if (value != want) {
        if (bad < 8)
          printf("picture %zu record %d block %d coef %d: got %d expected %d\n", current, idx, blk, i, value, want);
        bad++;
      }
    }
  }
  errors += bad;
  return bad;
}

void tb_inter_result(int* mbs, int* concealed, int* error) {
  *mbs = pic().result.mbs;
  *concealed = pic().result.concealed;
  *error = pic().result.parse_error;
  for (const std::string& s : pic().result.errors) {
    if (s.find("ref") != std::string::npos) seen_ref_error++;
  }
}

int tb_inter_records() { return next_record; }

// MBAFF frames are taken only in the run of one MBAFF stream
void tb_inter_mbaff_run() { mbaff_run = true; }

int tb_inter_mbaff_summary() {
  printf("mbaff: %d pictures, %d records, %d blocks checked, %d field and %d frame macroblocks, P %d, B %d, "
         "P_Skip %d, B_Skip %d, intra %d, CABAC pictures %d\n",
         mbaff_pictures, records_checked, blocks_checked, mbaff_field_mbs, mbaff_frame_mbs, seen[hv::MB_P],
         seen[hv::MB_B], seen[hv::MB_P_SKIP], seen[hv::MB_B_SKIP], seen[0] + seen[1] + seen[2] + seen[3],
         cabac_pictures);
  return errors == 0 && mbaff_pictures > 0 && records_checked > 0;
}

int tb_inter_summary(int want_errors) {
  printf("inter: %d records, %d blocks checked, P %d, B %d, P_Skip %d, B_Skip %d, intra %d, concealed %d, "
         "sub-8x8 partitions %d, bi-predicted partitions %d, reference errors %d, CABAC pictures %d records %d, "
         "field pictures %d records %d\n",
         records_checked, blocks_checked, seen[hv::MB_P], seen[hv::MB_B], seen[hv::MB_P_SKIP], seen[hv::MB_B_SKIP],
         seen[0] + seen[1] + seen[2] + seen[3], seen[hv::MB_CONCEAL], seen_sub8x8, seen_bi, seen_ref_error,
         cabac_pictures, cabac_records, field_pictures, field_records);
  bool ok = errors == 0 && seen[hv::MB_P] > 0 && seen[hv::MB_B] > 0 && seen[hv::MB_P_SKIP] > 0 &&
            seen[hv::MB_B_SKIP] > 0 && seen_sub8x8 > 0 && seen_bi > 0 && blocks_checked > 100 &&
            (!want_errors || seen_ref_error > 0) && (cabac_pictures == 0 || cabac_records > 0) &&
            (field_pictures == 0 || field_records > 0);
  if (!ok && errors == 0) printf("coverage of the inter cases is incomplete\n");
  return ok;
}
}
