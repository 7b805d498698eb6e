#include "tb_cmd.h"

namespace tb {

uint64_t g_cycle = 0;
int g_errors = 0;
int g_checks = 0;

void fail(const char* fmt, ...) {
  va_list ap;
  va_start(ap, fmt);
  std::fprintf(stderr, "ERROR cycle %llu: ", static_cast<unsigned long long>(g_cycle));
  std::vfprintf(stderr, fmt, ap);
  std::fprintf(stderr, "\n");
  va_end(ap);
  if (++g_errors >= 30) {
    std::fprintf(stderr, "FAIL: too many errors\n");
    std::exit(1);
  }
}

void note(const char* fmt, ...) {
  va_list ap;
  va_start(ap, fmt);
  std::vfprintf(stdout, fmt, ap);
  std::fprintf(stdout, "\n");
  std::fflush(stdout);
  va_end(ap);
}

// memory

uint8_t Memory::rd8(uint64_t a) const {
  auto it = pages.find(a >> 12);
  return it == pages.end() ? 0 : it->second[a & 0xFFF];
}

void Memory::wr8(uint64_t a, uint8_t v) {
  auto& page = pages[a >> 12];
  if (page.empty()) page.assign(4096, 0);
  page[a & 0xFFF] = v;
}

uint32_t Memory::rd32(uint64_t a) const {
  return rd8(a) | (rd8(a + 1) << 8) | (rd8(a + 2) << 16) | (static_cast<uint32_t>(rd8(a + 3)) << 24);
}

void Memory::wr32(uint64_t a, uint32_t v) {
  for (int i = 0; i < 4; ++i) wr8(a + i, (v >> (8 * i)) & 0xFF);
}

bool Memory::hits_error(uint64_t a, uint64_t bytes) const {
  for (const auto& r : error_ranges) {
    if (a < r.second && r.first < a + bytes) return true;
  }
  return false;
}

// read port

void ReadPort::reset() {
  queue.clear();
  beat = 0;
  sending = false;
  drain = false;
}

void ReadPort::drive(Vhv_cmd_tb* top) {
  top->rd_req_ready = (!drain && rng->p(ready_prob)) ? 1 : 0;
  sending = false;
  top->rd_rsp_valid = 0;
  top->rd_rsp_last = 0;
  top->rd_rsp_error = 0;
  if (!queue.empty() && queue.front().due <= g_cycle && rng->p(0.85)) {
    const Burst& b = queue.front();
    uint64_t a = b.addr + 16ull * beat;
    for (int w = 0; w < 4; ++w) top->rd_rsp_data[w] = mem->rd32(a + 4 * w);
    top->rd_rsp_valid = 1;
    top->rd_rsp_last = (beat == b.beats - 1) ? 1 : 0;
    top->rd_rsp_error = mem->hits_error(a, 16) ? 1 : 0;
    sending = true;
  }
}

void ReadPort::sample(Vhv_cmd_tb* top) {
  if (top->rd_req_valid && top->rd_req_ready) {
    uint64_t addr = top->rd_req_addr;
    int beats = static_cast<int>(top->rd_req_len) + 1;
    TB_CHECK((addr & 15) == 0, "read request address %llx not aligned", (unsigned long long)addr);
    TB_CHECK(beats <= 16, "read request of %d beats", beats);
    TB_CHECK((addr & 0xFFF) + 16ull * beats <= 4096, "read request %llx + %d beats crosses 4 KB",
             (unsigned long long)addr, beats);
    uint64_t due = g_cycle + rng->u(1, max_latency);
    if (!queue.empty() && queue.back().due > due) due = queue.back().due;
    queue.push_back({addr, beats, due});
    log.push_back({g_cycle, addr, beats});
    last_read[addr] = g_cycle;
  }
  if (sending) {
    if (++beat == queue.front().beats) {
      beat = 0;
      queue.pop_front();
    }
  }
}

// pipeline stand-in

void Pipeline::reset() {
  running = false;
  pic = nullptr;
  slices_taken = 0;
  last_taken = false;
  frees.clear();
  slot_busy.fill(false);
  result_sent = done_sent = false;
  errors.clear();
  quiesce_seen = false;
  unit_idle_due.fill(0);
}

void Pipeline::start(Pic* p) {
  reset();
  running = true;
  pic = p;
  parse_error = rng->p(0.2);
  uint32_t mbs = p->pic_mbs;
  concealed = parse_error ? static_cast<uint32_t>(rng->u(0, mbs)) : 0;
  p->parse_error = parse_error;
  p->concealed = concealed;
  result_due = done_due = idle_due = ~0ull;
  unit_idle_due.fill(~0ull);
  if (rng->p(0.25)) {
    int n = static_cast<int>(rng->u(1, 2));
    for (int i = 0; i < n; ++i) {
      errors.push_back({g_cycle + rng->u(1, 200), static_cast<int>(rng->u(0, 7))});
    }
  }
}

void Pipeline::drive(Vhv_cmd_tb* top, const ReadPort& port) {
  top->slice_ready = 0;
  top->vld_slot_free_valid = 0;
  top->dbf_slot_free_valid = 0;
  top->result_valid = 0;
  top->pic_done = 0;
  top->rd_error = 0;
  top->wr_error = 0;
  top->fence_error = 0;
  top->mvp_error = 0;

  if (running) {
    top->slice_ready = (!last_taken && rng->p(slice_ready_prob)) ? 1 : 0;

    // slot frees, at most one per source and cycle
    bool vld_used = false, dbf_used = false;
    for (size_t i = 0; i < frees.size();) {
      SliceTake& f = frees[i];
      bool use_dbf = f.via_dbf;
      if (f.due <= g_cycle && free_budget != 0 && ((use_dbf && !dbf_used) || (!use_dbf && !vld_used))) {
        if (free_budget > 0) --free_budget;
        if (use_dbf) {
          top->dbf_slot_free_valid = 1;
          top->dbf_slot_free = f.slot;
          dbf_used = true;
        } else {
          top->vld_slot_free_valid = 1;
          top->vld_slot_free = f.slot;
          vld_used = true;
        }
        slot_busy[f.slot] = false;
        frees.erase(frees.begin() + static_cast<long>(i));
      } else {
        ++i;
      }
    }

    // results after the last slice
    if (!hold && last_taken) {
      if (result_due == ~0ull) {
        result_due = g_cycle + rng->u(2, 120);
        done_due = g_cycle + rng->u(2, 160);
      }
      if (!result_sent && g_cycle >= result_due) {
        top->result_valid = 1;
        top->result_mbs = pic->pic_mbs;
        top->result_concealed = concealed;
        top->result_parse_error = parse_error ? 1 : 0;
        result_sent = true;
      }
      if (!done_sent && g_cycle >= done_due && frees.empty()) {
        top->pic_done = 1;
        done_sent = true;
        for (auto& d : unit_idle_due) d = g_cycle + rng->u(0, 12);
      }
    }

    for (size_t i = 0; i < errors.size();) {
      if (errors[i].due <= g_cycle && !done_sent) {
        int k = errors[i].kind;
        if (k < 5) top->rd_error = 1u << k;
        if (k == 5) top->wr_error = 1;
        if (k == 6) top->fence_error = 1;
        if (k == 7) top->mvp_error = 1;
        // errors of the own read client belong to the prefetch, not to this picture
        if (k >= 1 && k <= 5) pic->axi_seen = true;
        if (k == 6) pic->fence_seen = true;
        if (k == 7) pic->vector_seen = true;
        errors.erase(errors.begin() + static_cast<long>(i));
        break;
      }
      ++i;
    }
  }

  uint32_t idles = 0;
  for (int u = 0; u < 10; ++u) {
    bool idle = !running || g_cycle >= unit_idle_due[u];
    if (u == 6) {
      idle = idle && port.idle();
      if (running && port.drain && g_cycle >= drain_busy_until) idle = port.idle();
    }
    if (idle) idles |= 1u << u;
  }
  top->idles = idles;

  if (running && done_sent && result_sent && idles == 0x3FF && !quiesce_seen) {
    quiesce_seen = true;
    quiesce_cycle = g_cycle;
  }
}

}  // namespace tb
