#include "hv_tb_check.h"

#include <cstdio>

#include "hv_mpeg2.h"

namespace tb {

MbChecker* g_checker = nullptr;
bool g_monitors_live = false;

static const char* kLinkName[3] = {"vld->itq", "itq->ipred", "ipred->dbf"};

bool ExpectedPic::expected_byte(uint64_t addr, uint8_t& value, int& mb_x, int& mb_y, std::string& where) const {
  char buf[96];
  uint64_t n = static_cast<uint64_t>(stream_w) * stream_h;
  auto own_row = [&](int frame_row) { return parity == 0 || (frame_row & 1) == parity - 1; };
  const char* field = parity == 1 ? " top field" : parity == 2 ? " bottom field" : "";
  if (tiled && addr >= dpb_base && addr < dpb_base + 384 * n) {
    uint64_t off = addr - dpb_base;
    bool luma = off < 256 * n;
    uint64_t m = luma ? off / 256 : (off - 256 * n) / 128;
    int within = static_cast<int>(luma ? off % 256 : (off - 256 * n) % 128);
    if (m >= static_cast<uint64_t>(width_mbs) * height_mbs) return false;
    int frame_x = static_cast<int>(m % width_mbs);
    int frame_y = static_cast<int>(m / width_mbs);
    int slot = within / 16, col = within % 16;
    int half = luma ? 8 : 4;
    int row = !interlaced ? slot : slot < half ? 2 * slot : 2 * (slot - half) + 1;
    int frame_row = (luma ? 16 : 8) * frame_y + row;
    if (!own_row(row)) return false;

    // a field picture's macroblock row spans two frame macroblock rows
    mb_x = frame_x;
    mb_y = parity ? frame_y / 2 : frame_y;
    if (luma) {
      value = frame.y[frame_row * frame.width + frame_x * 16 + col];
      snprintf(buf, sizeof buf, "tiled luma slot %d col %d (frame mb row %d)%s", slot, col, frame_y, field);
    } else {
      const auto& plane = (col & 1) ? frame.cr : frame.cb;
      value = chroma ? plane[frame_row * frame.cwidth + frame_x * 8 + col / 2] : 128;
      snprintf(buf, sizeof buf, "tiled %s slot %d col %d (frame mb row %d)%s", (col & 1) ? "cr" : "cb", slot, col / 2,
               frame_y, field);
    }
    where = buf;
    return true;
  }
  if (jpeg) {
    bool luma = addr >= out_luma && addr < out_luma + static_cast<uint64_t>(pitch) * crop_h;
    bool chr = chroma_rows && addr >= out_chroma && addr < out_chroma + static_cast<uint64_t>(pitch) * chroma_rows;
    if (!luma && !chr) return false;
    uint64_t off = addr - (luma ? out_luma : out_chroma);
    int row = static_cast<int>(off / pitch), col = static_cast<int>(off % pitch);
    int mcu_width = sampling == 1 || sampling == 2 ? 16 : 8, mcu_height = sampling == 1 ? 16 : 8;
    if (luma) {
      if (col >= crop_w) return false;
      value = frame.y[row * frame.width + col];
      mb_x = col / mcu_width;
      mb_y = row / mcu_height;
      snprintf(buf, sizeof buf, "jpeg luma x %d y %d", col, row);
    } else {
      if (col >= 2 * chroma_width) return false;
      int x = col / 2;
      const auto& plane = (col & 1) ? frame.cr : frame.cb;
      value = plane[row * frame.cwidth + x];
      mb_x = x / 8;
      mb_y = row / 8;
      snprintf(buf, sizeof buf, "jpeg %s x %d y %d", (col & 1) ? "cr" : "cb", x, row);
    }
    where = buf;
    return true;
  }
  if (nv12 && pitch) {
    bool luma = addr >= out_luma && addr < out_luma + static_cast<uint64_t>(pitch) * crop_h;
    bool chr = addr >= out_chroma && addr < out_chroma + static_cast<uint64_t>(pitch) * ((crop_h + 1) / 2);
    if (!luma && !chr) return false;
    uint64_t off = addr - (luma ? out_luma : out_chroma);
    int row = static_cast<int>(off / pitch), col = static_cast<int>(off % pitch);
    if (luma) {
      if (col >= crop_w) return false;
      int x = crop_x + col, y = crop_y + row;
      if (!own_row(y)) return false;
      value = frame.y[y * frame.width + x];
      mb_x = x / 16;
      mb_y = parity ? y / 32 : y / 16;
      snprintf(buf, sizeof buf, "nv12 luma x %d y %d%s", x, y, field);
    } else {
      if (col >= ((crop_w + 1) / 2) * 2) return false;
      int x = crop_x / 2 + col / 2, y = crop_y / 2 + row;
      if (!own_row(y)) return false;
      const auto& plane = (col & 1) ? frame.cr : frame.cb;
      value = chroma ? plane[y * frame.cwidth + x] : 128;
      mb_x = x / 8;
      mb_y = parity ? y / 16 : y / 8;
      snprintf(buf, sizeof buf, "nv12 %s x %d y %d%s", (col & 1) ? "cr" : "cb", x, y, field);
    }
    where = buf;
    return true;
  }
  return false;
}

void SampleDiffs::add(const std::string& place, int mb_x, int mb_y, bool mcu, int expected, int seen) {
  // the plane is the first two words of the place
  size_t space = place.find(' ');
  size_t end = space == std::string::npos ? place.size() : place.find(' ', space + 1);
  if (end == std::string::npos) end = place.size();
  Plane* plane = find(place.substr(0, end));
  ++plane->checked;
  if (expected == seen) return;
  ++plane->differ;
  if (plane->shown.size() >= kShown && !first_.empty()) return;
  char buf[200];
  snprintf(buf, sizeof buf, "%s (%d, %d) %s: expected %d seen %d", mcu ? "MCU" : "mb", mb_x, mb_y, place.c_str(), expected,
           seen);
  if (first_.empty()) first_ = buf;
  if (plane->shown.size() >= kShown) return;

  // the plane's line names the plane once
  const std::string rest = end < place.size() ? place.substr(end) : std::string();
  snprintf(buf, sizeof buf, "%s (%d, %d)%s: expected %d seen %d", mcu ? "MCU" : "mb", mb_x, mb_y, rest.c_str(), expected,
           seen);
  plane->shown.push_back(buf);
}

SampleDiffs::Plane* SampleDiffs::find(const std::string& name) {
  for (auto& p : planes_)
    if (p.name == name) return &p;
  planes_.push_back(Plane());
  planes_.back().name = name;
  return &planes_.back();
}

void SampleDiffs::matched(const std::string& plane, uint64_t samples) { find(plane)->checked += samples; }

uint64_t SampleDiffs::differ() const {
  uint64_t n = 0;
  for (const auto& p : planes_) n += p.differ;
  return n;
}

std::vector<std::string> SampleDiffs::lines() const {
  std::vector<std::string> out;
  for (const auto& p : planes_) {
    if (!p.differ) continue;
    std::string line = p.name + ": " + std::to_string(p.differ) + " of " + std::to_string(p.checked) + " samples differ: ";
    for (size_t k = 0; k < p.shown.size(); ++k) line += (k ? "; " : "") + p.shown[k];
    if (p.differ > p.shown.size()) line += "; ...";
    out.push_back(line);
  }
  return out;
}

// The syntax of each macroblock as the record table of the microarchitecture
// carries it: only vectors and field selects that the macroblock codes are
// compared, and the partition of intra macroblocks is left open.
std::vector<Mpeg2Syntax> mpeg2_expected_syntax(const hv::mpeg2::Job& job, const std::vector<hv::MbRecord>& records,
                                               const std::vector<hv::mpeg2::MbInfo>& info) {
  using namespace hv::mpeg2;
  std::vector<Mpeg2Syntax> out(info.size());
  for (size_t a = 0; a < info.size(); ++a) {
    const MbInfo& m = info[a];
    Mpeg2Syntax& x = out[a];
    x.concealed = m.concealed;
    x.skipped = m.skipped;
    x.first_in_slice = a < records.size() && records[a].first_in_slice;
    x.dct_field = m.dct_type;
    const bool intra = m.macroblock_type & MBT_INTRA;
    const bool forward = m.macroblock_type & MBT_FORWARD;
    const bool backward = m.macroblock_type & MBT_BACKWARD;
    const bool concealment = intra && job.concealment_motion_vectors;
    x.sub_type = (forward ? 1 : 0) | (backward ? 2 : 0) | (concealment ? 4 : 0);
    x.check_partition = !intra;
    x.partition = m.motion_type;
    for (int s = 0; s < 2; ++s) {
      if (!(s == 0 ? forward || concealment : backward)) continue;
      const bool dual = !concealment && m.motion_type == MOTION_DUAL_PRIME;
      int count = 1;
      bool field_format = job.field();
      if (!concealment && !job.field()) {
        count = m.motion_type == MOTION_FIELD ? 2 : 1;
        field_format = m.motion_type != MOTION_FRAME;
      } else if (!concealment) {
        count = m.motion_type == MOTION_16X8 ? 2 : 1;
      }
      for (int r = 0; r < count; ++r) {
        x.mvd_coded[s][r] = true;
        for (int t = 0; t < 2; ++t) x.mvd[s][r][t] = m.delta[r][s][t];
        if (count == 2 || (field_format && !dual)) {
          x.ref_coded[s][r] = true;
          x.ref_idx[s][r] = m.field_select[r][s];
        }
      }
      if (dual && s == 0) {
        x.mvd_coded[0][2] = true;
        for (int t = 0; t < 2; ++t) x.mvd[0][2][t] = m.dmvector[t];
      }
    }
  }
  return out;
}

void MbChecker::reset_transfers() {
  for (auto& l : links_) {
    l.blocks.clear();
    l.stream = -1;
    l.count = 0;
  }
  wr_reqs_.clear();
  write_diffs_.clear();
}

void MbChecker::expect(std::shared_ptr<ExpectedPic> pic) {
  pics_[{pic->stream, pic->seq}] = pic;
  write_diffs_.erase({pic->stream, pic->seq});
}

ExpectedPic* MbChecker::find(uint32_t stream, uint32_t seq) {
  auto it = pics_.find({stream, seq});
  return it == pics_.end() ? nullptr : it->second.get();
}

void MbChecker::note(const std::string& text) {
  ++mismatches_;
  if (first_.empty()) first_ = text;
  if (printed_ < 10 || log_all) {
    printf("MISMATCH %s\n", text.c_str());
    ++printed_;
  }
}

void MbChecker::mismatch(const ExpectedPic* pic, int mb_x, int mb_y, const std::string& field, long long expected,
                         long long seen) {
  char buf[320];
  const char* structure = !pic               ? ""
                          : pic->parity == 1 ? " (top field)"
                          : pic->parity == 2 ? " (bottom field)"
                          : pic->mbaff       ? " (MBAFF frame)"
                                             : "";
  if (pic && pic->jpeg)
    snprintf(buf, sizeof buf, "stream %d seed %llu JPEG picture %d MCU (%d, %d) %s: expected %lld seen %lld", pic->stream,
             static_cast<unsigned long long>(pic->seed), pic->picture, mb_x, mb_y, field.c_str(), expected, seen);
  else
    snprintf(buf, sizeof buf, "stream %d picture %d%s mb (%d, %d) %s: expected %lld seen %lld", pic ? pic->stream : -1,
             pic ? pic->picture : -1, structure, mb_x, mb_y, field.c_str(), expected, seen);
  note(buf);
}

void MbChecker::pic_start(uint32_t stream, uint32_t seq, uint32_t mbs) {
  ExpectedPic* pic = find(stream, seq);
  if (trace) printf("picture start stream %u seq %u mbs %u\n", stream, seq, mbs);
  if (!pic) {
    char buf[128];
    snprintf(buf, sizeof buf, "picture start for stream %u seq %u that was never submitted", stream, seq);
    note(buf);
    return;
  }
  // every unit is idle when a picture starts, so nothing of an aborted picture may linger
  for (auto& l : links_) {
    if (l.stream == static_cast<int>(stream) && l.seq == seq) l.count = 0;
    l.blocks.clear();
  }
  if (!wr_reqs_.empty()) {
    char buf[160];
    snprintf(buf, sizeof buf, "picture start for stream %u seq %u with %zu hv_dbf write requests of the last picture open",
             stream, seq, wr_reqs_.size());
    note(buf);
    wr_reqs_.clear();
  }
  if (static_cast<int>(mbs) != pic->pic_mbs) mismatch(pic, 0, 0, "pic_cfg pic_mbs", pic->pic_mbs, mbs);
}

void MbChecker::block(int link, uint32_t blk, const int16_t values[16]) {
  Link& l = links_[link];
  if (l.blocks.count(blk)) {
    char buf[96];
    snprintf(buf, sizeof buf, "%s block %u sent twice before its record", kLinkName[link], blk);
    note(buf);
  }
  l.blocks[blk].assign(values, values + 16);
}

void MbChecker::record(int link, uint32_t stream, uint32_t seq, const hv::MbRecord& seen, uint32_t sent,
                       uint32_t flags) {
  Link& l = links_[link];
  if (l.stream != static_cast<int>(stream) || l.seq != seq) {
    l.stream = static_cast<int>(stream);
    l.seq = seq;
    l.count = 0;
  }
  ExpectedPic* pic = find(stream, seq);
  if (trace)
    printf("record %s stream %u seq %u mb (%d, %d) kind %d qp %d\n", kLinkName[link], stream, seq, seen.mb_x, seen.mb_y,
           seen.kind, seen.qp_y);
  auto blocks = std::move(l.blocks);
  l.blocks.clear();
  Link seen_link;
  seen_link.has_inter = l.has_inter;
  seen_link.inter = l.inter;
  l.has_inter = false;
  int index = l.count++;
  if (!pic) {
    char buf[128];
    snprintf(buf, sizeof buf, "%s record for stream %u seq %u that was never submitted", kLinkName[link], stream, seq);
    note(buf);
    return;
  }
  if (!pic->check_mbs) {
    ++unchecked_records_;
    return;
  }
  if (index >= static_cast<int>(pic->mbs.size())) {
    mismatch(pic, seen.mb_x, seen.mb_y, std::string(kLinkName[link]) + " record count", pic->mbs.size(), index + 1);
    return;
  }
  const hv::MbRecord& want = pic->mbs[index];
  ++records_checked_;
  std::string ln = kLinkName[link];
  uint64_t before = mismatches_;
  const int printed_before = printed_;
  auto cmp = [&](const char* field, long long e, long long s) {
    if (e != s && mismatches_ == before) mismatch(pic, want.mb_x, want.mb_y, ln + " " + field, e, s);
  };
  cmp("mb_x", want.mb_x, seen.mb_x);
  cmp("mb_y", want.mb_y, seen.mb_y);
  cmp("kind", want.kind, seen.kind);
  if (pic->mpeg2) {
    if (mismatches_ == before) compare_mpeg2(pic, index, want, seen, sent, flags, seen_link, link);
  } else {
    if (!pic->jpeg) cmp("qp_y", want.qp_y, seen.qp_y);
    cmp("slice_num", want.slice_num, seen.slice_num);
    // a record's slot belongs to its slice number, so the slot flags mark where that number changes
    int prev_slice = index > 0 ? pic->mbs[index - 1].slice_num : -1;
    int next_slice = index + 1 < static_cast<int>(pic->mbs.size()) ? pic->mbs[index + 1].slice_num : -1;
    bool last = index + 1 == static_cast<int>(pic->mbs.size());
    uint32_t want_flags = (want.slice_num != prev_slice ? 4 : 0) | (want.slice_num != next_slice ? 2 : 0) | (last ? 1 : 0);
    // a JPEG picture has one slice entry, so one slot, whatever its restart intervals
    if (pic->jpeg) want_flags = (index == 0 ? 4 : 0) | (last ? 3 : 0);
    cmp("first/last flags", want_flags, flags & 7);
    if (!pic->jpeg) {
      cmp("deblock_idc", want.deblock_idc, seen.deblock_idc);
      cmp("alpha_offset_div2", want.alpha_offset_div2, seen.alpha_offset_div2);
      cmp("beta_offset_div2", want.beta_offset_div2, seen.beta_offset_div2);
    }
    bool coded = want.kind == hv::MB_I4X4 || want.kind == hv::MB_I8X8 || want.kind == hv::MB_I16X16;
    if (coded) {
      cmp("cbp", want.cbp, seen.cbp);
      cmp("transform_8x8", want.transform_8x8, seen.transform_8x8);
      // an Intra16x16 block's flag with only its DC level non-zero is read either way and never changes bS
      if (want.kind != hv::MB_I16X16) cmp("luma_nz", want.luma_nz, seen.luma_nz);
      cmp("luma_dc_nz", want.luma_dc_nz, seen.luma_dc_nz);
      cmp("chroma_dc_nz", want.chroma_dc_nz, seen.chroma_dc_nz);
      cmp("cb_ac_nz", want.cb_ac_nz, seen.cb_ac_nz);
      cmp("cr_ac_nz", want.cr_ac_nz, seen.cr_ac_nz);
      if (pic->chroma) cmp("chroma_mode", want.chroma_mode, seen.chroma_mode);
    }
    if (want.kind == hv::MB_I16X16) cmp("i16_mode", want.i16_mode, seen.i16_mode);
    if (mismatches_ != before && printed_ <= 10) {
      printf("  expected kind %d qp %d cbp 0x%02x t8x8 %d i16 %d chroma %d luma_nz 0x%04x dc_nz %d/%d ac_nz %x/%x sent 0x%07x\n",
             want.kind, want.qp_y, want.cbp, want.transform_8x8, want.i16_mode, want.chroma_mode, want.luma_nz,
             want.luma_dc_nz, want.chroma_dc_nz, want.cb_ac_nz, want.cr_ac_nz,
             link == LINK_VLD_ITQ ? want.coef_sent : want.res_sent);
      printf("  seen     kind %d qp %d cbp 0x%02x t8x8 %d i16 %d chroma %d luma_nz 0x%04x dc_nz %d/%d ac_nz %x/%x sent 0x%07x\n",
             seen.kind, seen.qp_y, seen.cbp, seen.transform_8x8, seen.i16_mode, seen.chroma_mode, seen.luma_nz,
             seen.luma_dc_nz, seen.chroma_dc_nz, seen.cb_ac_nz, seen.cr_ac_nz, sent);
    }
    if (want.kind == hv::MB_I4X4 || want.kind == hv::MB_I8X8)
      for (int b = 0; b < 16; ++b) {
        char f[32];
        snprintf(f, sizeof f, "intra_modes[%d]", b);
        cmp(f, want.intra_modes[b], seen.intra_modes[b]);
      }
  }

  // data blocks
  if (link == LINK_VLD_ITQ || link == LINK_ITQ_IPRED) {
    uint32_t want_sent = link == LINK_VLD_ITQ ? want.coef_sent : want.res_sent;
    int nblk = link == LINK_VLD_ITQ ? static_cast<int>(hv::NUM_COEF_BLKS) : static_cast<int>(hv::NUM_PIX_BLKS);
    // which blocks travel is free, a block left out must be zero
    uint32_t got_mask = 0;
    for (auto& b : blocks) got_mask |= b.first < 32 ? 1u << b.first : 0;
    cmp("blocks transferred vs sent mask", sent, got_mask);
    for (int b = 0; b < nblk; ++b) {
      const int16_t* w = link == LINK_VLD_ITQ ? want.coef[b] : want.res[b];
      bool want_in = (want_sent >> b) & 1;
      auto it = blocks.find(static_cast<uint32_t>(b));
      uint64_t block_before = mismatches_;
      for (int k = 0; k < 16; ++k) {
        int e = want_in ? w[k] : 0;
        int v = it == blocks.end() ? 0 : it->second[k];
        char f[48];
        snprintf(f, sizeof f, "%s[%d][%d]", link == LINK_VLD_ITQ ? "coef" : "res", b, k);
        cmp(f, e, v);
      }
      if (mismatches_ != block_before && printed_ <= 10) {
        printf("  expected block %d:", b);
        for (int k = 0; k < 16; ++k) printf(" %d", want_in ? w[k] : 0);
        printf("\n  seen     block %d:", b);
        for (int k = 0; k < 16; ++k) printf(" %d", it == blocks.end() ? 0 : it->second[k]);
        printf("\n");
      }
      ++blocks_checked_;
    }
  } else {
    int nblk = pic->chroma ? hv::NUM_PIX_BLKS : 16;
    // differing samples per plane (luma, cb, cr) and those compared
    int differ[3] = {}, compared[3] = {};
    for (int b = 0; b < hv::NUM_PIX_BLKS; ++b) {
      // an MCU fills the luma blocks of its sampling, and the chroma blocks unless it is gray
      if (pic->jpeg && (b < 16 ? b >= 4 * pic->luma_blocks : pic->sampling == 0)) continue;
      auto it = blocks.find(static_cast<uint32_t>(b));
      if (it == blocks.end()) {
        if (b < nblk) cmp("pixel block missing", b, -1);
        continue;
      }
      const int plane = b < hv::BLK_CB ? 0 : b < hv::BLK_CR ? 1 : 2;
      for (int k = 0; k < 16; ++k) {
        char f[48];
        snprintf(f, sizeof f, "pix[%d][%d]", b, k);
        const uint8_t seen_pix = static_cast<uint8_t>(it->second[k]);
        cmp(f, want.pix[b][k], seen_pix);
        ++compared[plane];
        if (want.pix[b][k] != seen_pix) ++differ[plane];
      }
      ++blocks_checked_;
    }
    if ((differ[0] || differ[1] || differ[2]) && printed_ > printed_before) {
      static const char* names[3] = {"luma", "cb", "cr"};
      std::string counts;
      for (int p = 0; p < 3; ++p)
        if (compared[p])
          counts += std::string(counts.empty() ? "" : ", ") + names[p] + " " + std::to_string(differ[p]) + " of " +
                    std::to_string(compared[p]);
      printf("  %s samples that differ: %s\n", ln.c_str(), counts.c_str());
    }
  }
}

void MbChecker::inter(int link, const InterSeen& seen) {
  links_[link].has_inter = true;
  links_[link].inter = seen;
}

// The fields of an MPEG-2 record that the microarchitecture names. A
// concealed record is held to its kind, mask and flags of the picture end
// only, and a skipped one carries no inter syntax of its own.
void MbChecker::compare_mpeg2(const ExpectedPic* pic, int index, const hv::MbRecord& want, const hv::MbRecord& seen,
                              uint32_t sent, uint32_t flags, const Link& link_state, int link) {
  const Mpeg2Syntax& syntax = pic->syntax[index];
  std::string ln = kLinkName[link];
  uint64_t before = mismatches_;
  auto cmp = [&](const std::string& field, long long e, long long s) {
    if (e != s && mismatches_ == before) mismatch(pic, want.mb_x, want.mb_y, ln + " " + field, e, s);
  };
  bool last = index + 1 == static_cast<int>(pic->mbs.size());
  cmp("last_in_slice and last_in_pic", last ? 3 : 0, flags & 3);
  cmp("cbp", want.cbp, seen.cbp);
  cmp("deblock_idc", 0, seen.deblock_idc);
  cmp("alpha_offset_div2", 0, seen.alpha_offset_div2);
  cmp("beta_offset_div2", 0, seen.beta_offset_div2);
  if (link == LINK_VLD_ITQ) cmp("coef_sent", want.coef_sent, sent);
  if (!syntax.concealed) {
    cmp("qp_y", want.qp_y, seen.qp_y);
    cmp("slice_num", want.slice_num, seen.slice_num);
    cmp("first_in_slice", syntax.first_in_slice, (flags >> 2) & 1);
    // dct_type is unused in field pictures and in macroblocks without coded blocks
    if (pic->parity == 0 && (want.kind == hv::mpeg2::MB_INTRA_DCT || want.cbp != 0))
      cmp("dct_field", syntax.dct_field, (flags >> 3) & 1);
  }
  if (link == LINK_VLD_ITQ && !syntax.concealed && !syntax.skipped) {
    if (!link_state.has_inter) {
      cmp("inter syntax transfers", 1, 0);
    } else {
      const InterSeen& got = link_state.inter;
      if (syntax.check_partition) cmp("partition", syntax.partition, got.partition);
      cmp("sub_type", syntax.sub_type, got.sub_type);
      for (int s = 0; s < 2; ++s)
        for (int r = 0; r < 4; ++r) {
          char f[48];
          snprintf(f, sizeof f, "ref_idx_l%d[%d]", s, r);
          if (syntax.ref_coded[s][r] || r >= 2) cmp(f, syntax.ref_idx[s][r], got.ref_idx[s][r]);
        }
      for (int s = 0; s < 2; ++s)
        for (int r = 0; r < 3; ++r)
          for (int t = 0; t < 2 && syntax.mvd_coded[s][r]; ++t) {
            char f[48];
            snprintf(f, sizeof f, "mvd_l%d[%d][%d]", s, r, t);
            cmp(f, syntax.mvd[s][r][t], got.mvd[s][r][t]);
          }
    }
  }
  if (mismatches_ != before && printed_ <= 10) {
    const InterSeen& got = link_state.inter;
    printf("  expected kind %d qp %d cbp 0x%02x slice %d first %d dct_field %d partition %d sub_type 0x%x sent 0x%07x\n",
           want.kind, want.qp_y, want.cbp, want.slice_num, syntax.first_in_slice, syntax.dct_field, syntax.partition,
           syntax.sub_type, link == LINK_VLD_ITQ ? want.coef_sent : want.res_sent);
    printf("  seen     kind %d qp %d cbp 0x%02x slice %d first %u dct_field %u partition %d sub_type 0x%x sent 0x%07x\n",
           seen.kind, seen.qp_y, seen.cbp, seen.slice_num, (flags >> 2) & 1, (flags >> 3) & 1, got.partition, got.sub_type,
           sent);
  }
}

void MbChecker::wr_req(uint32_t stream, uint32_t seq, uint64_t addr, uint32_t len) {
  wr_reqs_.push_back({stream, seq, addr, static_cast<int>(len) + 1, 0});
}

void MbChecker::wr_beat(const uint8_t data[16], uint32_t strb, bool last) {
  if (wr_reqs_.empty()) {
    note("hv_dbf write data beat without a request");
    return;
  }
  WrReq& r = wr_reqs_.front();
  ExpectedPic* pic = find(r.stream, r.seq);
  uint64_t base = r.addr + 16ull * r.done;
  bool want_last = r.done + 1 == r.beats;
  if (last != want_last) mismatch(pic, -1, -1, "hv_dbf write last flag", want_last, last);
  if (pic && pic->check_pixels) {
    // every byte of the beat is counted, and the first that differs is reported
    SampleDiffs& diffs = write_diffs_[{r.stream, r.seq}];
    bool reported = false;
    for (int i = 0; i < 16; ++i) {
      if (!(strb & (1u << i))) continue;
      uint8_t want = 0;
      int mx = -1, my = -1;
      std::string where;
      if (!pic->expected_byte(base + i, want, mx, my, where)) {
        char buf[160];
        snprintf(buf, sizeof buf, "stream %d picture %d hv_dbf write to 0x%010llx outside the picture's output",
                 pic->stream, pic->picture, static_cast<unsigned long long>(base + i));
        note(buf);
        break;
      }
      ++bytes_checked_;
      diffs.add(where, mx, my, pic->jpeg, want, data[i]);
      if (want != data[i] && !reported) {
        mismatch(pic, mx, my, "hv_dbf write " + where, want, data[i]);
        reported = true;
      }
    }
  }
  if (++r.done == r.beats) wr_reqs_.pop_front();
}

void MbChecker::picture_done(uint32_t stream, uint32_t seq, bool aborted) {
  ExpectedPic* pic = find(stream, seq);
  auto diffs = write_diffs_.find({stream, seq});
  if (diffs != write_diffs_.end()) {
    if (diffs->second.differ())
      for (const auto& line : diffs->second.lines())
        printf("  hv_dbf writes of stream %u picture %d %s\n", stream, pic ? pic->picture : -1, line.c_str());
    write_diffs_.erase(diffs);
  }
  if (!pic || aborted || !pic->check_mbs || !monitors) return;
  for (int k = 0; k < NUM_LINKS; ++k) {
    const Link& l = links_[k];
    int count = (l.stream == static_cast<int>(stream) && l.seq == seq) ? l.count : 0;
    if (count != static_cast<int>(pic->mbs.size()))
      mismatch(pic, -1, -1, std::string(kLinkName[k]) + " records in picture", pic->mbs.size(), count);
  }
}

}  // namespace tb
