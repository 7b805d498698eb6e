#include <cstdio>
#include <cstring>
#include <string>

#include "hv_descriptor.h"
#include "hv_mpeg2.h"

namespace {

int failures = 0;

void expect(bool ok, const std::string& what) {
  if (ok) return;
  printf("FAIL %s\n", what.c_str());
  failures++;
}

uint32_t word(const std::vector<uint8_t>& v, size_t off) {
  return v[off] | (v[off + 1] << 8) | (v[off + 2] << 16) | (static_cast<uint32_t>(v[off + 3]) << 24);
}

hv::mpeg2::Job sample_job() {
  hv::mpeg2::Job j;
  j.width_mbs = 45;
  j.height_mbs = 36;
  j.structure = hv::PIC_BOTTOM;
  j.interlaced = true;
  j.reference = true;
  j.target_dpb = 5;
  j.conceal_ref_valid = true;
  j.conceal_ref_dpb = 3;
  j.crop_width = 720;
  j.crop_height = 576;
  j.picture_coding_type = hv::mpeg2::CODING_B;
  j.intra_dc_precision = 2;
  j.q_scale_type = true;
  j.alternate_scan = false;
  j.intra_vlc_format = true;
  j.frame_pred_frame_dct = false;
  j.concealment_motion_vectors = true;
  j.top_field_first = true;
  j.f_code[0][0] = 1;
  j.f_code[0][1] = 2;
  j.f_code[1][0] = 3;
  j.f_code[1][1] = 4;
  j.forward_dpb = 3;
  j.backward_dpb = 16;
  for (int k = 0; k < 128; ++k) j.quant[k] = static_cast<uint8_t>(k + 1);
  j.data_addr = 0x1234567890ull;
  j.end_addr = 0x1234567890ull + 4000;
  j.initial_quant = 17;
  return j;
}

void descriptor_test() {
  hv::mpeg2::Job job = sample_job();
  hv::MemImage mem;
  const uint64_t next = hv::serialise_mpeg2_job(job, mem, 0x2000, 0x3008);
  expect(job.quant_addr == 0x3010, "D_QUANT placed at the next 16-byte boundary");
  expect(job.slice_list_addr == 0x3090, "slice list after the quantiser table");
  expect(next == 0x30b0, "first free address after the slice entry");

  std::vector<uint8_t> d(hv::DESC_BYTES);
  for (size_t k = 0; k < d.size(); ++k) d[k] = mem.read8(0x2000 + k);

  // expected words worked out by hand from the field tables
  expect(word(d, 0) == 0x00654119u, "D_CTRL");
  expect(word(d, 4) == 0x0024002du, "D_SIZE");
  expect(word(d, 12) == 0x024002d0u, "D_CROP_WH");
  expect(word(d, 24) == 0x34567890u && word(d, 28) == 0x12u, "D_BS_ADDR");
  expect(word(d, 32) == 4000u, "D_BS_LEN");
  expect(word(d, 48) == 1u, "D_SLICE_COUNT");
  expect(word(d, 60) == 0x3010u && word(d, 64) == 0, "D_QUANT");
  expect(word(d, 96) == 0x4321035au, "D_STD0");
  expect(word(d, 108) == 0x1003u, "D_REFS");
  for (int w = 0; w < 64; ++w) {
    if (w == 0 || w == 1 || w == 3 || w == 6 || w == 7 || w == 8 || w == 10 || w == 12 || w == 15 || w == 24 ||
        w == 27)
      continue;
    expect(word(d, 4 * w) == 0, "reserved or unused word " + std::to_string(w) + " is zero");
  }

  expect(mem.read8(0x3010) == 1 && mem.read8(0x3010 + 63) == 64 && mem.read8(0x3010 + 64) == 65 &&
             mem.read8(0x3010 + 127) == 128,
         "D_QUANT holds intra then non-intra");
  expect(mem.read32(0x3090) == 0x34567890u && mem.read32(0x3094) == 0x12u, "E_DATA");
  expect(mem.read32(0x3098) == 0x34568830u && mem.read32(0x309c) == 0x12u, "E_END");
  expect(mem.read32(0x30a0) == 0, "E_FIRST_MB");
  expect(mem.read32(0x30a4) == (17u << 2), "E_SLICE holds the initial quantiser in [7:2]");

  // read back
  hv::StreamConfig sc;
  sc.std = 1;
  sc.interlaced = true;
  sc.width_mbs = 45;
  sc.height_mbs = 36;
  hv::mpeg2::Job back;
  std::string err;
  expect(hv::read_mpeg2_job(mem, 0x2000, sc, back, err) == hv::STATUS_OK, "descriptor accepted: " + err);
  expect(back.width_mbs == job.width_mbs && back.height_mbs == job.height_mbs && back.structure == job.structure &&
             back.reference == job.reference && back.target_dpb == job.target_dpb &&
             back.conceal_ref_valid == job.conceal_ref_valid && back.conceal_ref_dpb == job.conceal_ref_dpb,
         "D_CTRL and D_SIZE read back");
  expect(back.picture_coding_type == job.picture_coding_type && back.intra_dc_precision == job.intra_dc_precision &&
             back.q_scale_type == job.q_scale_type && back.alternate_scan == job.alternate_scan &&
             back.intra_vlc_format == job.intra_vlc_format && back.frame_pred_frame_dct == job.frame_pred_frame_dct &&
             back.concealment_motion_vectors == job.concealment_motion_vectors &&
             back.top_field_first == job.top_field_first && memcmp(back.f_code, job.f_code, sizeof job.f_code) == 0,
         "D_STD0 read back");
  expect(back.forward_dpb == 3 && back.backward_dpb == 16, "D_REFS read back");
  expect(memcmp(back.quant, job.quant, 128) == 0, "D_QUANT read back");
  expect(back.data_addr == job.data_addr && back.end_addr == job.end_addr && back.initial_quant == 17,
         "slice entry read back");

  // validation
  hv::StreamConfig progressive = sc;
  progressive.interlaced = false;
  expect(hv::read_mpeg2_job(mem, 0x2000, progressive, back, err) == hv::STATUS_DESC_ERROR,
         "field picture in a progressive stream rejected");
  hv::StreamConfig other = sc;
  other.std = 0;
  expect(hv::read_mpeg2_job(mem, 0x2000, other, back, err) == hv::STATUS_DESC_ERROR, "STD mismatch rejected");
  hv::StreamConfig small = sc;
  small.n_dpb = 5;
  expect(hv::read_mpeg2_job(mem, 0x2000, small, back, err) == hv::STATUS_DESC_ERROR, "TARGET_DPB 5 of 5 rejected");
  hv::mpeg2::Job odd = sample_job();
  odd.height_mbs = 35;
  hv::serialise_mpeg2_job(odd, mem, 0x2000, 0x3008);
  expect(hv::read_mpeg2_job(mem, 0x2000, sc, back, err) == hv::STATUS_DESC_ERROR, "odd field HEIGHT_MBS rejected");
  hv::mpeg2::Job large = sample_job();
  large.end_addr = large.data_addr + 45 * 18 * 512 + 1025;
  hv::serialise_mpeg2_job(large, mem, 0x2000, 0x3008);
  expect(hv::read_mpeg2_job(mem, 0x2000, sc, back, err) == hv::STATUS_DESC_ERROR, "D_BS_LEN limit of a field");
  large.end_addr = large.data_addr + 45 * 18 * 512 + 1024;
  hv::serialise_mpeg2_job(large, mem, 0x2000, 0x3008);
  expect(hv::read_mpeg2_job(mem, 0x2000, sc, back, err) == hv::STATUS_OK, "D_BS_LEN at the limit accepted");

  // D_COLOC
  hv::mpeg2::Job plain = sample_job();
  hv::serialise_mpeg2_job(plain, mem, 0x2000, 0x3008);
  hv::StreamConfig six = sc;
  six.n_dpb = 6;
  mem.write32(0x2000 + 4 * 28, 0x86);
  expect(hv::read_mpeg2_job(mem, 0x2000, six, back, err) == hv::STATUS_DESC_ERROR, "valid D_COLOC 6 of 6 rejected");
  mem.write32(0x2000 + 4 * 28, 0x85);
  expect(hv::read_mpeg2_job(mem, 0x2000, six, back, err) == hv::STATUS_OK, "valid D_COLOC 5 of 6 accepted: " + err);
  mem.write32(0x2000 + 4 * 28, 0x1f);
  expect(hv::read_mpeg2_job(mem, 0x2000, six, back, err) == hv::STATUS_OK, "D_COLOC 31 without valid accepted: " + err);

  // D pictures
  hv::mpeg2::Job dc = sample_job();
  dc.picture_coding_type = hv::mpeg2::CODING_D;
  hv::serialise_mpeg2_job(dc, mem, 0x2000, 0x3008);
  expect(hv::read_mpeg2_job(mem, 0x2000, sc, back, err) == hv::STATUS_UNSUPPORTED, "D picture unsupported");
  expect(hv::read_mpeg2_job(mem, 0x2000, small, back, err) == hv::STATUS_DESC_ERROR,
         "D picture with TARGET_DPB 5 of 5 rejected");
  hv::mpeg2::Model unused;
  hv::Completion c = hv::hw_decode_mpeg2_picture(unused, mem, 0x2000, sc);
  expect(c.status == hv::STATUS_UNSUPPORTED && c.mbs == 0 && c.concealed == 0,
         "D picture completes with UNSUPPORTED and no macroblock");
}

// a P picture without slice data whose forward reference is not below N_DPB
void fence_test() {
  hv::mpeg2::Job job = sample_job();
  job.structure = hv::PIC_FRAME;
  job.picture_coding_type = hv::mpeg2::CODING_P;
  job.frame_pred_frame_dct = true;
  job.concealment_motion_vectors = false;
  job.f_code[0][0] = job.f_code[0][1] = 1;
  job.conceal_ref_valid = false;
  job.target_dpb = 1;
  job.forward_dpb = 6;
  job.data_addr = job.end_addr = 0x8000;
  hv::StreamConfig sc;
  sc.std = 1;
  sc.interlaced = true;
  sc.width_mbs = 45;
  sc.height_mbs = 36;
  sc.n_dpb = 6;

  // no slice, so the forward reference is never read
  hv::MemImage mem;
  hv::serialise_mpeg2_job(job, mem, 0x2000, 0x3000);
  hv::mpeg2::Model model;
  hv::Completion c = hv::hw_decode_mpeg2_picture(model, mem, 0x2000, sc);
  expect(c.status == hv::STATUS_CONCEALED, "forward reference 6 of 6 that no macroblock reads completes with CONCEALED");
  expect(c.mbs == 45 * 36 && c.concealed == 45 * 36, "a picture without slices is concealed whole");
  bool gray = true;
  for (uint8_t v : model.dpb(1).y) gray = gray && v == 128;
  expect(gray, "concealment without a reference gives gray");

  // slice 1, quantiser_scale_code 1, macroblock 0 forward with a zero vector and no coded block
  const uint8_t slice[] = {0x00, 0x00, 0x01, 0x01, 0x0a, 0x70, 0x00, 0x00, 0x00};
  job.end_addr = job.data_addr + sizeof slice;
  hv::MemImage coded;
  coded.write(job.data_addr, slice, sizeof slice);
  hv::serialise_mpeg2_job(job, coded, 0x2000, 0x3000);
  hv::mpeg2::Model read;
  c = hv::hw_decode_mpeg2_picture(read, coded, 0x2000, sc);
  expect(c.status == hv::STATUS_FENCE_ERROR, "forward reference 6 of 6 read by a macroblock completes with FENCE_ERROR");
  expect(c.concealed == 45 * 36 - 1, "the rest of the picture after the one macroblock is concealed");
  expect(!read.records().empty() && read.records()[0].kind == hv::MB_P && !read.records()[0].concealed,
         "macroblock 0 is predicted");
  gray = true;
  for (int row = 0; row < 16; ++row)
    for (int col = 0; col < 16; ++col) gray = gray && read.dpb(1).y[row * read.dpb(1).width + col] == 128;
  expect(gray, "a reference not below N_DPB is served samples of 128");

  // D_BS_LEN short of the slice entry's end
  const uint8_t short_len[4] = {4, 0, 0, 0};
  coded.write(0x2000 + 32, short_len, 4);
  hv::mpeg2::Model outside;
  c = hv::hw_decode_mpeg2_picture(outside, coded, 0x2000, sc);
  expect(c.status == hv::STATUS_CONCEALED && c.concealed == 45 * 36,
         "a slice entry outside D_BS_ADDR and D_BS_LEN conceals the whole picture");
}

}  // namespace

int main() {
  std::string error;
  expect(hv::mpeg2::check_tables(error), "code tables: " + error);
  descriptor_test();
  fence_test();
  printf("%s\n", failures ? "hv_mpeg2_selftest FAILED" : "hv_mpeg2_selftest passed");
  return failures ? 1 : 0;
}
