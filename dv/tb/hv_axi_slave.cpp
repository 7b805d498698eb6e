#include "hv_axi_slave.h"

#include <cstdio>

namespace tb {

AxiSlave::AxiSlave(Memory& memory, const AxiConfig& cfg) : memory_(memory), cfg_(cfg), rng_(cfg.seed * 7919 + 17) {
  if (cfg_.lat_min < 1) cfg_.lat_min = 1;
  if (cfg_.lat_max < cfg_.lat_min) cfg_.lat_max = cfg_.lat_min;
}

void AxiSlave::reset(uint64_t) {
  out_ = AxiOut();
  reads_.clear();
  active_read_ = -1;
  aw_queue_.clear();
  w_early_.clear();
  w_early_strb_.clear();
  w_early_last_.clear();
  bresps_.clear();
  active_b_ = -1;
  held_ar_ = held_aw_ = held_w_ = Held();
  for (int& r : low_run_) r = 0;
}

void AxiSlave::check_reset_quiet(const AxiIn& in, uint64_t cycle) {
  if (in.arvalid || in.awvalid || in.wvalid) protocol_error(cycle, "VALID high during reset");
}

void AxiSlave::protocol_error(uint64_t cycle, const std::string& what) {
  char buf[64];
  snprintf(buf, sizeof buf, "cycle %llu: ", (unsigned long long)cycle);
  if (errors_.size() < 64) errors_.push_back(buf + what);
}

bool AxiSlave::idle() const { return reads_.empty() && aw_queue_.empty() && w_early_.empty() && bresps_.empty(); }

int AxiSlave::outstanding_reads() const { return static_cast<int>(reads_.size()); }

int AxiSlave::outstanding_writes() const { return static_cast<int>(aw_queue_.size() + bresps_.size()); }

int AxiSlave::pending_injections() const {
  return static_cast<int>(read_err_.size() + write_err_.size()) - injected_reads_ - injected_writes_;
}

bool AxiSlave::draw_ready() {
  std::uniform_int_distribution<int> pct(0, 99);
  return pct(rng_) < cfg_.ready_pct;
}

// cycles from the address (or last data) handshake to the earliest response handshake
uint64_t AxiSlave::draw_latency() {
  std::uniform_int_distribution<int> lat(cfg_.lat_min, cfg_.lat_max);
  return static_cast<uint64_t>(lat(rng_)) - 1;
}

bool AxiSlave::range_error(uint64_t addr, uint64_t bytes, bool write) const {
  for (const auto& r : err_ranges_) {
    if (write ? !r.writes : !r.reads) continue;
    if (addr < r.hi && addr + bytes > r.lo) return true;
  }
  return false;
}

void AxiSlave::check_burst(uint64_t cycle, const char* ch, uint64_t addr, int len, int size, int burst, int lock,
                           int cache, int prot, int qos) {
  char buf[160];
  int beats = len + 1;
  int want_size = cfg_.data_bytes == 16 ? 4 : 3;
  uint64_t bytes = static_cast<uint64_t>(beats) * cfg_.data_bytes;
  if (size != want_size) {
    snprintf(buf, sizeof buf, "%s size %d is not the full bus width (addr 0x%010llx)", ch, size, (unsigned long long)addr);
    protocol_error(cycle, buf);
  }
  if (burst != 1) {
    snprintf(buf, sizeof buf, "%s burst type %d is not INCR (addr 0x%010llx)", ch, burst, (unsigned long long)addr);
    protocol_error(cycle, buf);
  }
  if (addr & 15) {
    snprintf(buf, sizeof buf, "%s address 0x%010llx is not 16-byte aligned", ch, (unsigned long long)addr);
    protocol_error(cycle, buf);
  }
  if (bytes > 256) {
    snprintf(buf, sizeof buf, "%s burst of %llu bytes is longer than 256 (addr 0x%010llx)", ch,
             (unsigned long long)bytes, (unsigned long long)addr);
    protocol_error(cycle, buf);
  }
  if ((addr >> 12) != ((addr + bytes - 1) >> 12)) {
    snprintf(buf, sizeof buf, "%s burst at 0x%010llx of %llu bytes crosses a 4 KB boundary", ch,
             (unsigned long long)addr, (unsigned long long)bytes);
    protocol_error(cycle, buf);
  }
  if (cache != 3 || prot != 0 || lock != 0 || qos != 0) {
    snprintf(buf, sizeof buf, "%s cache %d prot %d lock %d qos %d, expected 3 0 0 0", ch, cache, prot, lock, qos);
    protocol_error(cycle, buf);
  }
}

void AxiSlave::check_stable(uint64_t cycle, const char* ch, Held& held, bool valid, bool fired,
                            const std::vector<uint64_t>& payload) {
  if (held.valid) {
    if (!valid)
      protocol_error(cycle, std::string(ch) + "VALID dropped before its handshake");
    else if (payload != held.payload)
      protocol_error(cycle, std::string(ch) + " payload changed while VALID was waiting for READY");
  }
  held.valid = valid && !fired;
  held.payload = payload;
}

void AxiSlave::accept_w(const AxiIn& in, uint64_t cycle) {
  std::vector<uint8_t> data(cfg_.data_bytes);
  for (int i = 0; i < cfg_.data_bytes; ++i) data[i] = static_cast<uint8_t>(in.wdata[i / 4] >> (8 * (i % 4)));
  uint16_t strb = in.wstrb;
  if (cfg_.data_bytes < 16 && (strb >> cfg_.data_bytes)) protocol_error(cycle, "WSTRB set above the bus width");
  w_early_.push_back(data);
  w_early_strb_.push_back(strb);
  w_early_last_.push_back(in.wlast);
}

void AxiSlave::step(const AxiIn& in, uint64_t cycle) {
  bool ar_fire = in.arvalid && out_.arready;
  bool aw_fire = in.awvalid && out_.awready;
  bool w_fire = in.wvalid && out_.wready;
  bool r_fire = out_.rvalid && in.rready;
  bool b_fire = out_.bvalid && in.bready;

  // payload stability
  check_stable(cycle, "AR", held_ar_, in.arvalid, ar_fire,
               {in.araddr, in.arid, in.arlen, in.arsize, in.arburst, in.arlock, in.arcache, in.arprot, in.arqos});
  check_stable(cycle, "AW", held_aw_, in.awvalid, aw_fire,
               {in.awaddr, in.awid, in.awlen, in.awsize, in.awburst, in.awlock, in.awcache, in.awprot, in.awqos});
  check_stable(cycle, "W", held_w_, in.wvalid, w_fire,
               {in.wdata[0], in.wdata[1], in.wdata[2], in.wdata[3], in.wstrb, in.wlast});
  if (!in.rready) protocol_error(cycle, "RREADY low while out of reset");
  if (!in.bready) protocol_error(cycle, "BREADY low while out of reset");

  // read address
  if (ar_fire) {
    check_burst(cycle, "AR", in.araddr, in.arlen, in.arsize, in.arburst, in.arlock, in.arcache, in.arprot, in.arqos);
    ReadTxn t;
    t.id = in.arid & 15;
    t.addr = in.araddr & kAddrMask;
    t.beats = in.arlen + 1;
    t.sent = 0;
    t.ready_at = cycle + draw_latency();
    int index = ++read_count_[t.id];
    t.error = range_error(t.addr, static_cast<uint64_t>(t.beats) * cfg_.data_bytes, false);
    for (const auto& e : read_err_)
      if (e.first == t.id && e.second == index) {
        t.error = true;
        ++injected_reads_;
      }
    t.data.resize(static_cast<size_t>(t.beats) * cfg_.data_bytes);
    memory_.read(t.addr, t.data.data(), t.data.size());
    read_bursts[t.id]++;
    read_beats[t.id] += t.beats;
    read_bytes[t.id] += t.data.size();
    if (on_read) {
      AxiRead r;
      r.cycle = cycle;
      r.id = t.id;
      r.addr = t.addr;
      r.beats = t.beats;
      r.index_in_class = index;
      r.error = t.error;
      on_read(r);
    }
    reads_.push_back(std::move(t));
  }

  // read data
  if (r_fire && active_read_ >= 0) {
    ReadTxn& t = reads_[active_read_];
    ++t.sent;
    bool last = t.sent == t.beats;
    if (on_rbeat) on_rbeat(cycle, t.id, last);
    if (last) {
      reads_.erase(reads_.begin() + active_read_);
      active_read_ = -1;
    }
  }

  // write address and data
  if (aw_fire) {
    check_burst(cycle, "AW", in.awaddr, in.awlen, in.awsize, in.awburst, in.awlock, in.awcache, in.awprot, in.awqos);
    WriteTxn t;
    t.id = in.awid & 15;
    t.addr = in.awaddr & kAddrMask;
    t.beats = in.awlen + 1;
    t.got = 0;
    t.error = range_error(t.addr, static_cast<uint64_t>(t.beats) * cfg_.data_bytes, true);
    t.info.cycle = cycle;
    t.info.id = t.id;
    t.info.addr = t.addr;
    t.info.beats = t.beats;
    t.info.index = ++write_count_;
    for (int n : write_err_)
      if (n == t.info.index) {
        t.error = true;
        ++injected_writes_;
      }
    t.info.error = t.error;
    write_bursts++;
    aw_queue_.push_back(t);
  }
  if (w_fire) accept_w(in, cycle);
  while (!w_early_.empty() && !aw_queue_.empty()) {
    WriteTxn& t = aw_queue_.front();
    const auto& data = w_early_.front();
    uint16_t strb = w_early_strb_.front();
    bool last = w_early_last_.front();
    uint64_t beat_addr = t.addr + static_cast<uint64_t>(t.got) * cfg_.data_bytes;
    bool want_last = t.got + 1 == t.beats;
    if (last != want_last) {
      char buf[128];
      snprintf(buf, sizeof buf, "WLAST %d on beat %d of a %d-beat burst at 0x%010llx", last ? 1 : 0, t.got + 1,
               t.beats, (unsigned long long)t.addr);
      protocol_error(cycle, buf);
    }
    bool range_err = range_error(t.addr, static_cast<uint64_t>(t.beats) * cfg_.data_bytes, true);
    if (!range_err)
      for (int i = 0; i < cfg_.data_bytes; ++i)
        if (strb & (1u << i)) memory_.write8(beat_addr + i, data[i]);
    if (on_write_beat) on_write_beat(cycle, t.id, beat_addr, data.data(), strb, cfg_.data_bytes);
    write_beats++;
    ++t.got;
    w_early_.pop_front();
    w_early_strb_.pop_front();
    w_early_last_.pop_front();
    if (t.got == t.beats) {
      if (on_write) on_write(t.info);
      bresps_.push_back({t.id, cycle + draw_latency(), t.error});
      aw_queue_.pop_front();
    }
  }

  // write response
  if (b_fire && active_b_ >= 0) {
    if (on_bresp) on_bresp(cycle, bresps_[active_b_].id, bresps_[active_b_].error);
    bresps_.erase(bresps_.begin() + active_b_);
    active_b_ = -1;
  }

  // ready outputs, each forced high after three low cycles
  bool* readies[3] = {&out_.arready, &out_.awready, &out_.wready};
  for (int i = 0; i < 3; ++i) {
    bool r = draw_ready() || low_run_[i] >= 3;
    low_run_[i] = r ? 0 : low_run_[i] + 1;
    *readies[i] = r;
  }

  // read data channel, bursts not interleaved, order free across IDs
  if (!(out_.rvalid && !r_fire)) {
    if (active_read_ < 0) {
      std::vector<int> candidates;
      for (size_t i = 0; i < reads_.size(); ++i) {
        bool oldest = true;
        for (size_t j = 0; j < i; ++j)
          if (reads_[j].id == reads_[i].id) oldest = false;
        if (oldest && reads_[i].ready_at <= cycle) candidates.push_back(static_cast<int>(i));
      }
      if (!candidates.empty()) {
        std::uniform_int_distribution<size_t> pick(0, candidates.size() - 1);
        active_read_ = candidates[pick(rng_)];
      }
    }
    bool give = active_read_ >= 0 && (draw_ready() || low_run_[3] >= 3);
    low_run_[3] = (give || active_read_ < 0) ? 0 : low_run_[3] + 1;
    out_.rvalid = give;
    if (give) {
      const ReadTxn& t = reads_[active_read_];
      out_.rid = static_cast<uint8_t>(t.id);
      out_.rresp = t.error ? RESP_SLVERR : RESP_OKAY;
      out_.rlast = t.sent + 1 == t.beats;
      for (int w = 0; w < 4; ++w) out_.rdata[w] = 0;
      for (int i = 0; i < cfg_.data_bytes; ++i)
        out_.rdata[i / 4] |= static_cast<uint32_t>(t.data[static_cast<size_t>(t.sent) * cfg_.data_bytes + i])
                             << (8 * (i % 4));
    } else {
      out_.rlast = false;
      out_.rid = 0;
      out_.rresp = 0;
      for (int w = 0; w < 4; ++w) out_.rdata[w] = Memory::fill_byte(cycle + w) * 0x01010101u;
    }
  }

  // write response channel
  if (!(out_.bvalid && !b_fire)) {
    if (active_b_ < 0) {
      std::vector<int> candidates;
      for (size_t i = 0; i < bresps_.size(); ++i) {
        bool oldest = true;
        for (size_t j = 0; j < i; ++j)
          if (bresps_[j].id == bresps_[i].id) oldest = false;
        if (oldest && bresps_[i].ready_at <= cycle) candidates.push_back(static_cast<int>(i));
      }
      if (!candidates.empty()) {
        std::uniform_int_distribution<size_t> pick(0, candidates.size() - 1);
        active_b_ = candidates[pick(rng_)];
      }
    }
    bool give = active_b_ >= 0 && (draw_ready() || low_run_[4] >= 3);
    low_run_[4] = (give || active_b_ < 0) ? 0 : low_run_[4] + 1;
    out_.bvalid = give;
    out_.bid = give ? static_cast<uint8_t>(bresps_[active_b_].id) : 0;
    out_.bresp = give && bresps_[active_b_].error ? RESP_SLVERR : RESP_OKAY;
  }
}

}  // namespace tb
