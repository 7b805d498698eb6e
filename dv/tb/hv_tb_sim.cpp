#include "hv_tb_sim.h"

#include "hv_tb_check.h"

#include <cstdio>

namespace tb {

namespace {

void to_words(const VlWide<4>& data, uint32_t out[4]) {
  for (int i = 0; i < 4; ++i) out[i] = data[i];
}

void to_words(QData data, uint32_t out[4]) {
  out[0] = static_cast<uint32_t>(data);
  out[1] = static_cast<uint32_t>(data >> 32);
  out[2] = out[3] = 0;
}

void from_words(VlWide<4>& data, const uint32_t in[4]) {
  for (int i = 0; i < 4; ++i) data[i] = in[i];
}

void from_words(QData& data, const uint32_t in[4]) { data = (static_cast<QData>(in[1]) << 32) | in[0]; }

}  // namespace

static AxiConfig with_port_width(AxiConfig cfg) {
  cfg.data_bytes = sizeof(Vhv_top::wdata) >= 16 ? 16 : 8;
  return cfg;
}

Sim::Sim(VerilatedContext* context, Memory& memory, const AxiConfig& axi_cfg)
    : top_(new Vhv_top(context, "top")), axi_(memory, with_port_width(axi_cfg)) {
  // power up with rst_n falling before the first clock, so the asynchronous reset reaches every
  // flop that has one while the others keep their random initial values
  top_->clk = 0;
  rst_n_ = true;
  drive();
  top_->eval();
  rst_n_ = false;
  drive();
  top_->eval();
}

Sim::~Sim() {}

void Sim::final_eval() { top_->final(); }

void Sim::error(const std::string& what) {
  char buf[64];
  snprintf(buf, sizeof buf, "cycle %llu: ", static_cast<unsigned long long>(cycle_));
  if (errors_.size() < 32) errors_.push_back(buf + what);
}

void Sim::drive() {
  const AxiOut& a = axi_.out();
  bool live = !logic_in_reset();
  top_->awready = live && a.awready;
  top_->wready = live && a.wready;
  top_->bvalid = live && a.bvalid;
  top_->bid = a.bid;
  top_->bresp = a.bresp;
  top_->arready = live && a.arready;
  top_->rvalid = live && a.rvalid;
  top_->rid = a.rid;
  from_words(top_->rdata, a.rdata);
  top_->rresp = a.rresp;
  top_->rlast = a.rlast;

  const ApbOut& p = apb_.out();
  top_->paddr = p.paddr;
  top_->psel = p.psel;
  top_->penable = p.penable;
  top_->pwrite = p.pwrite;
  top_->pwdata = p.pwdata;
  top_->pstrb = p.pstrb;
  top_->pprot = p.pprot;
  top_->rst_n = rst_n_;
}

void Sim::tick() {
  // sample before the edge
  AxiIn in;
  in.awvalid = top_->awvalid;
  in.awid = top_->awid;
  in.awaddr = top_->awaddr;
  in.awlen = top_->awlen;
  in.awsize = top_->awsize;
  in.awburst = top_->awburst;
  in.awlock = top_->awlock;
  in.awcache = top_->awcache;
  in.awprot = top_->awprot;
  in.awqos = top_->awqos;
  in.wvalid = top_->wvalid;
  to_words(top_->wdata, in.wdata);
  in.wstrb = top_->wstrb;
  in.wlast = top_->wlast;
  in.bready = top_->bready;
  in.arvalid = top_->arvalid;
  in.arid = top_->arid;
  in.araddr = top_->araddr;
  in.arlen = top_->arlen;
  in.arsize = top_->arsize;
  in.arburst = top_->arburst;
  in.arlock = top_->arlock;
  in.arcache = top_->arcache;
  in.arprot = top_->arprot;
  in.arqos = top_->arqos;
  in.rready = top_->rready;
  ApbIn pin;
  pin.prdata = top_->prdata;
  pin.pready = top_->pready;
  pin.pslverr = top_->pslverr;

  if (logic_in_reset() && cycle_ > 0) {
    if (in.arvalid || in.awvalid || in.wvalid)
      error(std::string("AXI VALID high while in reset:") + (in.arvalid ? " ARVALID" : "") +
            (in.awvalid ? " AWVALID" : "") + (in.wvalid ? " WVALID" : ""));
    if (pin.pready) error("PREADY high while in reset");
    if (top_->irq) error("irq high while in reset");
  } else if (!logic_in_reset()) {
    axi_.step(in, cycle_);
    apb_.step(pin);
  }

  g_monitors_live = !logic_in_reset();
  top_->clk = 1;
  top_->eval();
  ++cycle_;

  // reset sequencing, the logic leaves reset on the second edge after rst_n rises
  if (reset_hold_ > 0) {
    if (--reset_hold_ == 0) {
      rst_n_ = true;
      sync_edges_ = 2;
    }
  } else if (sync_edges_ > 0) {
    --sync_edges_;
    if (sync_edges_ == 0 && pending_access_) {
      pending_access_ = false;
      apb_.start(pending_addr_, pending_write_, pending_value_, pending_strb_);
    }
  }
  if (logic_in_reset()) axi_.reset(cycle_);

  drive();
  top_->clk = 0;
  top_->eval();
  if (on_cycle) on_cycle();
}

void Sim::hw_reset(int cycles) {
  rst_n_ = false;
  reset_hold_ = cycles < 1 ? 1 : cycles;
  sync_edges_ = 0;
  apb_.reset();
  axi_.reset(cycle_);
  drive();
  top_->eval();
}

void Sim::access(uint32_t addr, bool write, uint32_t value, uint8_t strb) {
  if (logic_in_reset()) {
    pending_access_ = true;
    pending_addr_ = addr;
    pending_write_ = write;
    pending_value_ = value;
    pending_strb_ = strb;
  } else {
    apb_.start(addr, write, value, strb);
    drive();
    top_->eval();
  }
  int waited = 0;
  while (pending_access_ || apb_.busy()) {
    tick();
    if (++waited > 10000) {
      char buf[96];
      snprintf(buf, sizeof buf, "APB access to 0x%04x did not complete in 10000 cycles", addr);
      error(buf);
      apb_.reset();
      pending_access_ = false;
      hung_ = true;
      return;
    }
  }
}

bool Sim::read(uint32_t addr, uint32_t& value) {
  value = 0;
  if (hung_) return false;
  access(addr, false, 0, 0);
  value = apb_.rdata();
  return !hung_ && !apb_.slverr();
}

bool Sim::write(uint32_t addr, uint32_t value, uint8_t strb) {
  if (hung_) return false;
  access(addr, true, value, strb);
  return !hung_ && !apb_.slverr();
}

}  // namespace tb
