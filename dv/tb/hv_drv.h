#pragma once
#include <cstdint>
#include <string>
#include <vector>

#include "hv_apb.h"
#include "hv_mem.h"
#include "hv_regs.h"

namespace tb {

struct HvPoll {
  bool done = false;
  uint32_t seq = 0;
  uint32_t mbs = 0;
  uint32_t err_mbs = 0;
  uint32_t code = 0;
};

class HvDriver {
 public:
  HvDriver(RegBus& bus, Memory& memory, Allocator& alloc) : bus_(bus), memory_(memory), alloc_(alloc) {}

  // writes S_SIZE of an idle stream and returns S_DPB_BYTES, 0 on error
  uint32_t dpb_bytes(int sid, int width_mbs, int height_mbs);
  bool open(int sid, int standard, int width_mbs, int height_mbs, const uint64_t* dpb, int n_dpb, int out_fmt,
            int ring_entries = 16, bool interlaced = false);
  // false when the ring is full
  bool submit(int sid, const uint8_t* desc);
  HvPoll poll(int sid);
  bool close(int sid);
  uint32_t stream_status(int sid);
  bool idle(int sid) { return (stream_status(sid) & HV_S_STATUS_IDLE) != 0; }
  // reads IRQ_STATUS and clears what it read
  uint32_t service_irq();
  bool enable_irq(uint32_t mask);
  // after a hardware reset every stream is closed
  void forget_all();

  uint64_t ring_base(int sid) const { return streams_[sid].ring; }
  uint32_t ring_entries(int sid) const { return streams_[sid].entries; }
  uint32_t tail(int sid) const { return streams_[sid].tail; }
  uint64_t entry_addr(int sid, uint32_t index) const { return streams_[sid].ring + 256ull * index; }
  bool is_open(int sid) const { return streams_[sid].open; }
  uint32_t submitted(int sid) const { return streams_[sid].submitted; }
  const std::vector<std::string>& errors() const { return errors_; }

 private:
  struct Stream {
    bool open = false;
    uint64_t ring = 0;
    uint32_t entries = 0;
    uint32_t tail = 0;
    uint32_t head = 0;
    uint32_t submitted = 0;
  };

  bool wr(uint32_t addr, uint32_t value);
  uint32_t rd(uint32_t addr);

  RegBus& bus_;
  Memory& memory_;
  Allocator& alloc_;
  Stream streams_[HV_NUM_STREAMS];
  std::vector<std::string> errors_;
};

}  // namespace tb
