#pragma once
#include <cstdint>
#include <deque>
#include <functional>

#include "hv_apb.h"
#include "hv_mem.h"
#include "hv_regs.h"

namespace tb {

// register-level model of the block's streams, rings and completion FIFOs, for testing the driver
class DevModel : public RegBus {
 public:
  struct Result {
    uint32_t code = HV_CODE_OK;
    uint32_t mbs = 0;
    uint32_t concealed = 0;
  };

  explicit DevModel(Memory& memory) : memory_(memory) { hw_reset(); }

  bool read(uint32_t addr, uint32_t& value) override;
  bool write(uint32_t addr, uint32_t value, uint8_t strb = 0xF) override;

  // one step of the scheduler: starts, finishes or aborts at most one picture
  void tick();
  void hw_reset();
  void engine_reset();
  bool irq() const { return (irq_status_ & irq_enable_) != 0; }

  // decides a picture's result from its descriptor
  std::function<Result(int sid, uint64_t desc_addr)> decode;
  int decode_ticks = 3;

 private:
  struct Record {
    uint32_t seq, mbs, status;
  };
  struct Stream {
    uint32_t cfg = 0, size = 0, ring_lo = 0, ring_hi = 0, ring_size = 0, tail = 0, head = 0;
    bool open = false, closing = false;
    uint32_t seq = 0;
    std::deque<Record> fifo;
    uint32_t dpb_lo[17] = {}, dpb_hi[17] = {};
  };

  void complete(int sid, const Result& r);
  uint32_t dpb_bytes(const Stream& s) const;

  Memory& memory_;
  Stream streams_[16];
  uint32_t irq_status_ = 0, irq_enable_ = 0;
  int active_ = -1;
  int active_ticks_ = 0;
  Result active_result_;
  int rr_next_ = 0;
  int engine_reset_ticks_ = 0;
};

}  // namespace tb
