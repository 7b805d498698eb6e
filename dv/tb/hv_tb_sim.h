#pragma once
#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vhv_top.h"
#include "hv_apb.h"
#include "hv_axi_slave.h"
#include "verilated.h"

namespace tb {

// clocks the verilated top with the AXI slave and the APB requester attached
class Sim : public RegBus {
 public:
  Sim(VerilatedContext* context, Memory& memory, const AxiConfig& axi_cfg);
  ~Sim() override;

  void tick();
  // rst_n low for the given cycles, then released through the block's synchroniser
  void hw_reset(int cycles);
  bool logic_in_reset() const { return reset_hold_ > 0 || sync_edges_ > 0; }
  bool irq() const { return top_->irq != 0; }
  bool hung() const { return hung_; }
  uint64_t cycle() const { return cycle_; }

  bool read(uint32_t addr, uint32_t& value) override;
  bool write(uint32_t addr, uint32_t value, uint8_t strb = 0xF) override;

  AxiSlave& axi() { return axi_; }
  ApbMaster& apb() { return apb_; }
  const std::vector<std::string>& errors() const { return errors_; }
  void final_eval();

  // runs after every rising edge, must not touch the APB
  std::function<void()> on_cycle;

 private:
  void access(uint32_t addr, bool write, uint32_t value, uint8_t strb);
  void drive();
  void error(const std::string& what);

  std::unique_ptr<Vhv_top> top_;
  AxiSlave axi_;
  ApbMaster apb_;
  uint64_t cycle_ = 0;
  int reset_hold_ = 0;
  int sync_edges_ = 0;
  bool rst_n_ = false;
  bool pending_access_ = false;
  uint32_t pending_addr_ = 0;
  bool pending_write_ = false;
  uint32_t pending_value_ = 0;
  uint8_t pending_strb_ = 0;
  std::vector<std::string> errors_;
  bool hung_ = false;
};

}  // namespace tb
