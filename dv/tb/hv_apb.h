#pragma once
#include <cstdint>
#include <string>
#include <vector>

namespace tb {

// register access as the driver sees it, each call returns false on PSLVERR
class RegBus {
 public:
  virtual ~RegBus() {}
  virtual bool read(uint32_t addr, uint32_t& value) = 0;
  virtual bool write(uint32_t addr, uint32_t value, uint8_t strb = 0xF) = 0;
};

struct ApbIn {
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;
};

struct ApbOut {
  uint16_t paddr = 0;
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
  uint8_t pprot = 0;
};

// APB4 requester, one transfer at a time
class ApbMaster {
 public:
  static constexpr int kMaxWaitStates = 8;

  void start(uint32_t addr, bool write, uint32_t data, uint8_t strb) {
    out_.paddr = static_cast<uint16_t>(addr);
    out_.pwrite = write;
    out_.pwdata = write ? data : 0;
    out_.pstrb = write ? strb : 0;
    out_.psel = true;
    out_.penable = false;
    waits_ = 0;
    done_ = false;
    busy_ = true;
  }

  bool busy() const { return busy_; }
  bool done() const { return done_; }
  uint32_t rdata() const { return rdata_; }
  bool slverr() const { return slverr_; }
  const ApbOut& out() const { return out_; }
  const std::vector<std::string>& errors() const { return errors_; }
  int max_waits() const { return max_waits_; }

  void reset() {
    out_ = ApbOut();
    busy_ = false;
    done_ = false;
  }

  // one rising edge with the completer's pre-edge values
  void step(const ApbIn& in) {
    done_ = false;
    if (!busy_) return;
    if (!out_.penable) {
      out_.penable = true;
      return;
    }
    if (!in.pready) {
      if (++waits_ > kMaxWaitStates && waits_ == kMaxWaitStates + 1)
        errors_.push_back("more than 8 APB wait states at address " + std::to_string(out_.paddr));
      if (waits_ > max_waits_) max_waits_ = waits_;
      return;
    }
    rdata_ = in.prdata;
    slverr_ = in.pslverr;
    out_ = ApbOut();
    busy_ = false;
    done_ = true;
  }

 private:
  ApbOut out_;
  bool busy_ = false;
  bool done_ = false;
  uint32_t rdata_ = 0;
  bool slverr_ = false;
  int waits_ = 0;
  int max_waits_ = 0;
  std::vector<std::string> errors_;
};

}  // namespace tb
