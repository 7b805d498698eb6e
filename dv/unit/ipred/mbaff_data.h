#pragma once
#include <cstdint>
#include <cstdio>
#include <fstream>
#include <sstream>
#include <string>
#include <vector>

namespace mbaff_data {

// one macroblock of a reference model decode (hv_model --mb-data)
struct ModelMb {
  int addr = 0, x = 0, y = 0, slice = 0, kind = 0, t8 = 0, i16 = 0, cm = 0;
  bool field = false, decoded = false;
  uint32_t res_sent = 0;
  int modes[16] = {};
  int cbp = 0, total_dc = 0, total_cdc[2] = {};
  uint32_t luma_nz = 0;
  int total_luma[16] = {};
  int total_cac[2][4] = {};
  int res[24][16] = {};
  uint8_t pix[24][16] = {};

  int luma(int col, int row) const {
    int blk = 8 * (row / 8) + 4 * (col / 8) + 2 * ((row % 8) / 4) + (col % 8) / 4;
    return pix[blk][(row % 4) * 4 + col % 4];
  }
  int chroma(int comp, int col, int row) const {
    return pix[16 + 4 * comp + 2 * (row / 4) + col / 4][(row % 4) * 4 + col % 4];
  }
};

struct ModelPic {
  std::string clip;
  int seq = 0, width = 0, mbs = 0, structure = 0;
  bool cip = false, mono = false;
  std::vector<ModelMb> mb;
};

inline std::vector<ModelPic> load_model_pictures(const std::string& path) {
  std::vector<ModelPic> pics;
  std::ifstream in(path);
  std::string line;
  std::string clip = path.substr(path.find_last_of('/') + 1);
  while (std::getline(in, line)) {
    std::istringstream ls(line);
    std::string tag;
    ls >> tag;
    if (tag == "picture") {
      ModelPic pic;
      int cip = 0, chroma = 1, cabac = 0;
      ls >> pic.seq >> pic.width >> pic.mbs >> pic.structure >> cip >> chroma >> cabac;
      pic.clip = clip;
      pic.cip = cip != 0;
      pic.mono = chroma == 0;
      pics.push_back(pic);
    } else if (tag == "mb" && !pics.empty()) {
      ModelMb m;
      int field = 0, decoded = 0;
      ls >> m.addr >> m.x >> m.y >> m.slice >> m.kind >> field >> m.t8 >> m.i16 >> m.cm >> decoded >> std::hex >>
          m.res_sent >> std::dec;
      m.field = field != 0;
      m.decoded = decoded != 0;
      for (int& v : m.modes) ls >> v;
      ls >> m.cbp >> m.total_dc >> m.total_cdc[0] >> m.total_cdc[1] >> std::hex >> m.luma_nz >> std::dec;
      for (int& v : m.total_luma) ls >> v;
      for (auto& c : m.total_cac)
        for (int& v : c) ls >> v;
      for (auto& b : m.res)
        for (int& v : b) ls >> v;
      for (auto& b : m.pix)
        for (auto& v : b) {
          int value = 0;
          ls >> value;
          v = static_cast<uint8_t>(value);
        }
      if (!ls) {
        std::fprintf(stderr, "ERROR %s: short macroblock line\n", path.c_str());
        pics.clear();
        return pics;
      }
      pics.back().mb.push_back(m);
    }
  }
  return pics;
}

}  // namespace mbaff_data
