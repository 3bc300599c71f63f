#include "hdc_hm_driver.h"

namespace hdc {

HmAccessPtr HmDriver::read(uint64_t line, unsigned origin) {
  auto a = std::make_shared<HmAccess>();
  a->line = line;
  a->origin = origin;
  a->serial = ++serial_;
  a->t_queued = chk_.cycle;
  rd_queue_.push_back(a);
  if (on_queue) on_queue(*a);
  return a;
}

HmAccessPtr HmDriver::write(uint64_t line, const Line& data, LineMask mask, bool poison, unsigned origin) {
  auto a = std::make_shared<HmAccess>();
  a->write = true;
  a->line = line;
  a->data = data;
  a->mask = mask;
  a->poison = poison;
  a->origin = origin;
  a->serial = ++serial_;
  a->t_queued = chk_.cycle;
  wr_queue_.push_back(a);
  if (on_queue) on_queue(*a);
  return a;
}

void HmDriver::reset() {
  rd_queue_.clear();
  wr_queue_.clear();
  rd_live_.fill(nullptr);
  wr_live_.fill(nullptr);
  rd_live_count_ = wr_live_count_ = 0;
  rd_cpl_was_valid_ = wr_cpl_was_valid_ = false;
  hold_requests = false;
  hold_completions = false;
  out = HmOut();
}

bool HmDriver::idle() const { return rd_queue_.empty() && wr_queue_.empty() && rd_live_count_ == 0 && wr_live_count_ == 0; }

bool HmDriver::write_pending(uint64_t line, unsigned origin) const {
  for (const HmAccessPtr& a : wr_queue_)
    if (a->line == line && a->origin == origin) return true;
  for (const HmAccessPtr& a : wr_live_)
    if (a && a->line == line && a->origin == origin) return true;
  return false;
}

void HmDriver::edge(const HmIn& in) {
  uint64_t now = chk_.cycle;

  // COMPLETIONS
  // A completion that was not taken must stay on the channel with its tag.
  if (rd_cpl_was_valid_)
    chk_.check(in.rd_cpl_valid && in.rd_cpl_tag == rd_cpl_tag_seen_,
               "host memory read completion tag 0x%02x withdrawn or changed before its handshake", rd_cpl_tag_seen_);
  if (wr_cpl_was_valid_)
    chk_.check(in.wr_cpl_valid && in.wr_cpl_tag == wr_cpl_tag_seen_,
               "host memory write completion tag 0x%02x withdrawn or changed before its handshake", wr_cpl_tag_seen_);
  if (in.rd_cpl_valid && rd_live_[in.rd_cpl_tag & 255] && !rd_live_[in.rd_cpl_tag & 255]->t_cpl_presented)
    rd_live_[in.rd_cpl_tag & 255]->t_cpl_presented = now;
  if (in.wr_cpl_valid && wr_live_[in.wr_cpl_tag & 255] && !wr_live_[in.wr_cpl_tag & 255]->t_cpl_presented)
    wr_live_[in.wr_cpl_tag & 255]->t_cpl_presented = now;

  rd_cpl_was_valid_ = in.rd_cpl_valid && !out.rd_cpl_ready;
  rd_cpl_tag_seen_ = in.rd_cpl_tag & 255;
  wr_cpl_was_valid_ = in.wr_cpl_valid && !out.wr_cpl_ready;
  wr_cpl_tag_seen_ = in.wr_cpl_tag & 255;

  if (in.rd_cpl_valid && out.rd_cpl_ready) {
    handshakes++;
    unsigned tag = in.rd_cpl_tag & 255;
    HmAccessPtr a = rd_live_[tag];
    if (!a) {
      chk_.error("host memory read completion with tag 0x%02x that is not outstanding", tag);
    } else {
      a->keep = in.rd_cpl_keep;
      a->cpl_poison = in.rd_cpl_poison;
      a->cpl_data = in.rd_cpl_data;
      a->t_done = now;
      a->done = true;
      rd_live_[tag] = nullptr;
      rd_live_count_--;
      reads_done++;
      if (on_done) on_done(*a);
    }
  }
  if (in.wr_cpl_valid && out.wr_cpl_ready) {
    handshakes++;
    unsigned tag = in.wr_cpl_tag & 255;
    HmAccessPtr a = wr_live_[tag];
    if (!a) {
      chk_.error("host memory write completion with tag 0x%02x that is not outstanding", tag);
    } else {
      a->error = in.wr_cpl_error;
      a->t_done = now;
      a->done = true;
      wr_live_[tag] = nullptr;
      wr_live_count_--;
      writes_done++;
      if (on_done) on_done(*a);
    }
  }

  // REQUESTS TAKEN
  // The write is taken first, because one accepted in the same cycle as a read is ordered first.
  if (out.wr_req_valid && in.wr_req_ready) {
    handshakes++;
    HmAccessPtr a = wr_queue_.front();
    wr_queue_.pop_front();
    a->tag = out.wr_req_tag;
    a->t_accepted = now;
    a->accepted = true;
    wr_live_[a->tag] = a;
    wr_live_count_++;
    out.wr_req_valid = false;
    if (on_accept) on_accept(*a);
  }
  if (out.rd_req_valid && in.rd_req_ready) {
    handshakes++;
    HmAccessPtr a = rd_queue_.front();
    rd_queue_.pop_front();
    a->tag = out.rd_req_tag;
    a->t_accepted = now;
    a->accepted = true;
    rd_live_[a->tag] = a;
    rd_live_count_++;
    out.rd_req_valid = false;
    if (on_accept) on_accept(*a);
  }

  // NEXT REQUESTS
  // Valid is held with a stable payload until the handshake, and a tag is used again only after its completion.
  auto free_tag = [](std::array<HmAccessPtr, 256>& live, unsigned& next) -> int {
    for (unsigned i = 0; i < 256; i++) {
      unsigned t = (next + i) & 255;
      if (!live[t]) {
        next = t + 1;
        return int(t);
      }
    }
    return -1;
  };
  if (!out.rd_req_valid && !rd_queue_.empty() && !hold_requests && !rng_.chance(req_idle)) {
    int tag = free_tag(rd_live_, rd_next_);
    if (tag >= 0) {
      out.rd_req_valid = true;
      out.rd_req_tag = unsigned(tag);
      out.rd_req_addr = rd_queue_.front()->line;
      rd_queue_.front()->t_presented = now;
    }
  }
  if (!out.wr_req_valid && !wr_queue_.empty() && !hold_requests && !rng_.chance(req_idle)) {
    int tag = free_tag(wr_live_, wr_next_);
    if (tag >= 0) {
      HmAccess& a = *wr_queue_.front();
      out.wr_req_valid = true;
      out.wr_req_tag = unsigned(tag);
      out.wr_req_addr = a.line;
      out.wr_req_poison = a.poison;
      out.wr_req_mask = a.mask;
      out.wr_req_data = a.data;
      a.t_presented = now;
    }
  }
  out.rd_cpl_ready = !hold_completions && !rng_.chance(cpl_stall);
  out.wr_cpl_ready = !hold_completions && !rng_.chance(cpl_stall);
}

}  // namespace hdc
