#include "hdc_hm_driver.h"

namespace hdc {

void HmDriver::write(uint64_t line, const Line& data, LineMask mask, bool poison) {
  HmAccess a;
  a.write = true;
  a.line = line;
  a.data = data;
  a.mask = mask;
  a.poison = poison;
  wr_queue_.push_back(a);
}

void HmDriver::reset() {
  rd_queue_.clear();
  wr_queue_.clear();
  rd_used_.fill(false);
  wr_used_.fill(false);
  out = HmOut();
}

bool HmDriver::idle() const {
  if (!rd_queue_.empty() || !wr_queue_.empty()) return false;
  for (unsigned i = 0; i < 256; i++)
    if (rd_used_[i] || wr_used_[i]) return false;
  return true;
}

void HmDriver::edge(const HmIn& in) {
  // COMPLETIONS
  if (in.rd_cpl_valid && out.rd_cpl_ready) {
    handshakes++;
    unsigned tag = in.rd_cpl_tag & 255;
    if (!rd_used_[tag]) {
      chk_.error("host memory read completion with tag 0x%02x that is not outstanding", tag);
    } else {
      HmAccess& a = rd_live_[tag];
      a.keep = in.rd_cpl_keep;
      a.cpl_poison = in.rd_cpl_poison;
      a.cpl_data = in.rd_cpl_data;
      rd_used_[tag] = false;
      if (on_done) on_done(a);
    }
  }
  if (in.wr_cpl_valid && out.wr_cpl_ready) {
    handshakes++;
    unsigned tag = in.wr_cpl_tag & 255;
    if (!wr_used_[tag]) {
      chk_.error("host memory write completion with tag 0x%02x that is not outstanding", tag);
    } else {
      wr_used_[tag] = false;
      if (on_done) on_done(wr_live_[tag]);
    }
  }

  // REQUESTS TAKEN
  if (out.rd_req_valid && in.rd_req_ready) {
    handshakes++;
    HmAccess a = rd_queue_.front();
    rd_queue_.pop_front();
    a.tag = out.rd_req_tag;
    a.t_accepted = chk_.cycle;
    rd_live_[a.tag] = a;
    rd_used_[a.tag] = true;
    out.rd_req_valid = false;
    if (on_accept) on_accept(rd_live_[a.tag]);
  }
  if (out.wr_req_valid && in.wr_req_ready) {
    handshakes++;
    HmAccess a = wr_queue_.front();
    wr_queue_.pop_front();
    a.tag = out.wr_req_tag;
    a.t_accepted = chk_.cycle;
    wr_live_[a.tag] = a;
    wr_used_[a.tag] = true;
    out.wr_req_valid = false;
    if (on_accept) on_accept(wr_live_[a.tag]);
  }

  // NEXT REQUESTS
  // Valid is held with a stable payload until the handshake.
  auto free_tag = [](std::array<bool, 256>& used, unsigned& next) -> int {
    for (unsigned i = 0; i < 256; i++) {
      unsigned t = (next + i) & 255;
      if (!used[t]) {
        next = t + 1;
        return int(t);
      }
    }
    return -1;
  };
  if (!out.rd_req_valid && !rd_queue_.empty() && !rng_.chance(req_idle)) {
    int tag = free_tag(rd_used_, rd_next_);
    if (tag >= 0) {
      out.rd_req_valid = true;
      out.rd_req_tag = unsigned(tag);
      out.rd_req_addr = rd_queue_.front().line;
    }
  }
  if (!out.wr_req_valid && !wr_queue_.empty() && !rng_.chance(req_idle)) {
    int tag = free_tag(wr_used_, wr_next_);
    if (tag >= 0) {
      const HmAccess& a = wr_queue_.front();
      out.wr_req_valid = true;
      out.wr_req_tag = unsigned(tag);
      out.wr_req_addr = a.line;
      out.wr_req_poison = a.poison;
      out.wr_req_mask = a.mask;
      out.wr_req_data = a.data;
    }
  }
  out.rd_cpl_ready = !rng_.chance(cpl_stall);
  out.wr_cpl_ready = !rng_.chance(cpl_stall);
}

}  // namespace hdc
