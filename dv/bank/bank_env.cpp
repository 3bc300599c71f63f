#include "bank_env.h"

#include <algorithm>
#include <cstdio>
#include <set>

#include "hdc_ram_hook.h"

namespace bank_tb {

using hdc::sig_get_words;
using hdc::sig_set;
using hdc::sig_set_words;

namespace {

template <typename W>
Line get_line(const W& sig) {
  Line line;
  sig_get_words(sig, 0, hdc::kLineWords, line.w.data());
  return line;
}

template <typename W>
void set_line(W& sig, const Line& line) {
  sig_set_words(sig, 0, hdc::kLineWords, line.w.data());
}

constexpr uint64_t kFlushBase = 0x3000;

}  // namespace

Env::Env(int argc, char** argv, uint64_t seed) : rng(seed) {
  hdc_ram_set_seed(seed);
  ctx_ = new VerilatedContext;
  ctx_->commandArgs(argc, argv);
  ctx_->fatalOnError(false);
  top_ = new Vhdc_bank_tb(ctx_);
  // Reset is entered by a falling edge, so asynchronous resets see an event.
  top_->clk_i = 0;
  top_->rst_ni = 1;
  top_->eval();

  geo_.bank = top_->cfg_bank_o;
  geo_.ways = top_->cfg_ways_o;
  geo_.bank_bits = top_->cfg_bank_bits_o;
  geo_.set_bits = top_->cfg_set_bits_o;
  geo_.trackers = top_->cfg_trackers_o;
  geo_.dirty_victims = top_->cfg_dirty_victims_o;
  geo_.clean_notices = top_->cfg_clean_notices_o;
  geo_.ports = top_->cfg_ports_o;
  geo_.rx_pool = top_->cfg_rx_pool_o;
  geo_.wait_entries = top_->cfg_wait_entries_o;
  model.reset(new BankModel(chk, geo_, seed));

  trk_.resize(geo_.trackers);
  pool_.resize(geo_.rx_pool);
  vb_.resize(32);
  vb_retired_.resize(32);
  chk.info("bank %u: %u ways, %u sets, %u trackers, %u ports, victim entries %u + %u, seed %llu", geo_.bank,
           geo_.ways, geo_.sets(), geo_.trackers, geo_.ports, geo_.dirty_victims, geo_.clean_notices,
           (unsigned long long)seed);
}

Env::~Env() {
  top_->final();
  delete top_;
  delete ctx_;
}

// CLOCK AND RESET
void Env::step() {
  drive();
  top_->clk_i = 0;
  top_->eval();
  sample();
  if (on_cycle) on_cycle();
  top_->clk_i = 1;
  top_->eval();
  cycle_++;
  chk.cycle = cycle_;
  if (ctx_->gotError() || ctx_->gotFinish()) {
    chk.error("simulation stopped by an assertion or $finish");
    throw std::runtime_error("simulation stopped");
  }
  check_progress();
  if (chk.stop()) throw std::runtime_error("too many errors");
}

void Env::reset_pulse(unsigned cycles) {
  in_reset_ = true;
  top_->rst_ni = 0;
  top_->eval();
  clear_agents();
  for (unsigned i = 0; i < cycles; i++) step();
  in_reset_ = false;
  last_progress_ = cycle_;
}

bool Env::wait_init(uint64_t limit) {
  uint64_t start = cycle_;
  while (!top_->init_done_o) {
    if (cycle_ - start > limit) {
      chk.error("init_done_o not seen within %llu cycles of reset", (unsigned long long)limit);
      return false;
    }
    step();
  }
  init_cycle = cycle_;
  last_progress_ = cycle_;
  chk.info("init done after %llu cycles", (unsigned long long)(cycle_ - start));
  return true;
}

void Env::clear_agents() {
  for (uint64_t seq : queue_) ops_.erase(seq);
  queue_.clear();
  presenting_ = false;
  for (auto& entry : ops_)
    if (!entry.second.done) entry.second.done = true;
  read_slots_.clear();
  write_slots_.clear();
  outstanding_ = 0;
  for (auto& trk : trk_) trk = TrackerView();
  for (auto& entry : pool_) entry = PoolEntry();
  go_q_.clear();
  data_q_.clear();
  pool_q_.clear();
  wdata_q_.clear();
  bias_q_.clear();
  hbm_q_.clear();
  hbm_presented_ = -1;
  for (auto& entry : vb_) entry = VbEntry();
  for (auto& entry : vb_retired_) entry = {0, 0};
  dirty_grant_ = notice_grant_ = -1;
  next_dirty_grant_ = next_notice_grant_ = 0;
  contain_ = false;
  errs = ErrorLog();
  snoops_.clear();
  ss_.clear();
  maint_.clear();
  snp_presented_ = ss_presented_ = maint_presented_ = ss_unlock_driven_ = 0;
  release_due_.clear();
  model->reset_all();
}

// STIMULUS
Op& Env::read(uint64_t addr, unsigned port, bool alloc, uint64_t not_before) {
  Op& op = ops_[next_seq_];
  op.seq = next_seq_++;
  op.write = false;
  op.alloc = alloc;
  op.port = port % geo_.ports;
  op.id = unsigned(rng.below(16));
  op.addr = addr;
  op.not_before = not_before;
  queue_.push_back(op.seq);
  return op;
}

Op& Env::write(uint64_t addr, unsigned port, const Line& data, LineMask mask, bool poison, uint64_t not_before) {
  Op& op = ops_[next_seq_];
  op.seq = next_seq_++;
  op.write = true;
  op.partial = mask != hdc::kFullMask;
  op.port = port % geo_.ports;
  op.id = unsigned(rng.below(16));
  op.addr = addr;
  op.wdata = data;
  op.mask = mask;
  op.wpoison = poison;
  op.not_before = not_before;
  queue_.push_back(op.seq);
  return op;
}

Op& Env::write_random(uint64_t addr, unsigned port, bool full, uint64_t not_before) {
  LineMask mask = hdc::kFullMask;
  if (!full) {
    do {
      switch (rng.below(3)) {
        case 0: mask = rng.next(); break;
        case 1: mask = uint64_t(0xff) << (8 * rng.below(8)); break;
        default: mask = (uint64_t(1) << rng.range(1, 63)) - 1; break;
      }
    } while (mask == hdc::kFullMask || mask == 0);
  }
  return write(addr, port, rng.line(), mask, false, not_before);
}

bool Env::slot_free(unsigned port, bool write, unsigned slot) const {
  const auto& slots = write ? write_slots_ : read_slots_;
  return slots.count({port, slot}) == 0;
}

bool Env::pick_slot(Op& op) {
  unsigned count = op.write ? 32 : 64;
  unsigned start = unsigned(rng.below(count));
  for (unsigned i = 0; i < count; i++) {
    unsigned slot = (start + i) % count;
    if (slot_free(op.port, op.write, slot)) {
      op.slot = slot;
      return true;
    }
  }
  return false;
}

bool Env::run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  uint64_t start = cycle_;
  while (!done()) {
    if (cycle_ - start > limit) {
      chk.error("timed out after %llu cycles waiting for %s", (unsigned long long)limit, what);
      return false;
    }
    step();
  }
  return true;
}

bool Env::drain(uint64_t limit) {
  return run_until([&] { return queue_.empty() && outstanding_ == 0 && !presenting_ && passes_idle(); }, limit,
                   "every operation to complete");
}

bool Env::wait_vb_empty(uint64_t limit) {
  return run_until(
      [&] {
        for (const auto& entry : vb_)
          if (entry.state == VbEntry::kBusy) return false;
        return true;
      },
      limit, "the victim buffer to drain");
}

// ADDRESSES
uint64_t Env::host_line(unsigned set, uint64_t index) const { return geo_.line_of(set, 1 + index); }

uint64_t Env::dev_line(unsigned set, uint64_t index, bool device_bias) const {
  uint64_t base = geo_.devmem_base_line() >> (geo_.bank_bits + geo_.set_bits);
  uint64_t line = geo_.line_of(set, base + 2 * index + (device_bias ? 1 : 0));
  model->set_bias(line >> 6, device_bias);
  return line;
}

// ERROR INJECTION
void Env::list_rams() {
  for (int ram = 0; ram < hdc_ram_count(); ram++)
    chk.info("ram %d: %s, %d x %d", ram, hdc_ram_path(ram), hdc_ram_depth(ram), hdc_ram_width(ram));
}

int Env::flip(const char* suffix, int row, int bit) {
  int code = hdc_ram_flip_request(suffix, row, bit);
  if (code != 0) chk.error("bit flip %s row %d bit %d refused (%d)", suffix, row, bit, code);
  return code;
}

// DRIVE
void Env::drive() {
  Vhdc_bank_tb& t = *top_;
  t.rst_ni = in_reset_ ? 0 : 1;
  t.devmem_base_i = geo_.devmem_base_page;
  t.devmem_limit_i = geo_.devmem_limit_page;
  t.bias_table_base_i = 0x1000000;
  t.scrub_interval_i = 0;
  t.contain_i = contain_;

  // Port request, held until accepted
  if (!presenting_ && !queue_.empty() && !in_reset_) {
    Op& op = ops_.at(queue_.front());
    if (cycle_ >= op.not_before && pick_slot(op)) {
      presenting_ = true;
      auto& slots = op.write ? write_slots_ : read_slots_;
      slots[{op.port, op.slot}] = op.seq;
    }
  }
  t.req_valid_i = presenting_;
  if (presenting_) {
    const Op& op = ops_.at(queue_.front());
    t.req_port_i = op.port;
    t.req_id_i = op.id;
    t.req_rob_i = op.write ? 0 : op.slot;
    t.req_wslot_i = op.write ? op.slot : 0;
    t.req_write_i = op.write;
    t.req_alloc_i = op.alloc;
    t.req_partial_i = op.partial;
    t.req_addr_i = op.addr;
  }

  t.rsp_ready_i = rng.chance(knobs.rsp_ready);
  t.pull_ready_i = rng.chance(knobs.pull_ready);
  t.d2h_req_ready_i = rng.chance(knobs.d2h_ready);
  t.pool_rd_ready_i = rng.chance(knobs.pool_rd_ready);
  t.hbm_rd_ready_i = rng.chance(knobs.hbm_rd_ready);
  t.bias_req_ready_i = rng.chance(knobs.bias_ready);

  // Host GO, earliest due first
  go_driven_ = false;
  if (!go_hold && !in_reset_) {
    auto due = go_q_.end();
    for (auto it = go_q_.begin(); it != go_q_.end(); ++it)
      if (it->at <= cycle_ && (due == go_q_.end() || it->at < due->at) && !snooped(trk_[it->a].host_addr)) due = it;
    if (due != go_q_.end()) {
      go_now_ = *due;
      go_q_.erase(due);
      go_driven_ = true;
    }
  }
  t.h2d_rsp_valid_i = go_driven_;
  t.h2d_rsp_op_i = go_driven_ ? go_now_.b : 0;
  t.h2d_rsp_tag_i = go_driven_ ? ((geo_.bank << 5) | go_now_.a) : 0;

  // Host data into a free receive-pool entry
  note_driven_ = false;
  if (!pool_fill_hold && !in_reset_) {
    auto due = data_q_.end();
    for (auto it = data_q_.begin(); it != data_q_.end(); ++it)
      if (it->at <= cycle_ && (due == data_q_.end() || it->at < due->at)) due = it;
    int entry = -1;
    for (unsigned i = 0; i < pool_.size() && entry < 0; i++)
      if (!pool_[i].busy) entry = int(i);
    if (due != data_q_.end() && entry >= 0) {
      note_now_ = *due;
      note_now_.b = unsigned(entry);
      data_q_.erase(due);
      pool_[entry].busy = true;
      pool_[entry].trk = note_now_.a;
      pool_[entry].value = note_now_.value;
      note_driven_ = true;
    }
  }
  t.rx_note_valid_i = note_driven_;
  t.rx_note_trk_i = note_driven_ ? note_now_.a : 0;
  t.rx_note_entry_i = note_driven_ ? note_now_.b : 0;
  t.rx_note_poison_i = note_driven_ ? note_now_.value.poison : 0;

  // Pool data, in the order of the reads
  pool_driven_ = false;
  if (!pool_q_.empty() && pool_q_.front().at <= cycle_ && !in_reset_) {
    const Timed& item = pool_q_.front();
    t.pool_data_lb_i = item.a;
    t.pool_data_poison_i = item.value.poison;
    set_line(t.pool_data_data_i, item.value.data);
    pool_driven_ = true;
  }
  t.pool_data_valid_i = pool_driven_;

  // Write data, in the order of the pulls
  wdata_driven_ = false;
  if (!wdata_q_.empty() && wdata_q_.front().at <= cycle_ && !in_reset_) {
    const Timed& item = wdata_q_.front();
    t.wdata_bank_i = geo_.bank;
    t.wdata_lb_i = item.a;
    t.wdata_poison_i = item.value.poison;
    t.wdata_mask_i = item.mask;
    set_line(t.wdata_data_i, item.value.data);
    wdata_driven_ = true;
  }
  t.wdata_valid_i = wdata_driven_;

  // HBM read data, any due response, held until taken
  if (hbm_presented_ < 0 && !in_reset_ && !rng.chance(knobs.hbm_rsp_hold)) {
    std::vector<size_t> due;
    for (size_t i = 0; i < hbm_q_.size(); i++) {
      if (hbm_q_[i].at <= cycle_) due.push_back(i);
      if (knobs.hbm_in_order) break;
    }
    if (!due.empty()) {
      size_t pick = due[rng.below(due.size())];
      hbm_current_ = hbm_q_[pick];
      hbm_q_.erase(hbm_q_.begin() + long(pick));
      hbm_presented_ = 1;
    }
  }
  t.hbm_rsp_valid_i = hbm_presented_ >= 0;
  if (hbm_presented_ >= 0) {
    t.hbm_rsp_id_i = hbm_current_.a;
    t.hbm_rsp_poison_i = hbm_current_.value.poison;
    set_line(t.hbm_rsp_data_i, hbm_current_.value.data);
  }

  // Bias answers
  bias_driven_ = false;
  if (!bias_q_.empty() && bias_q_.front().at <= cycle_ && !in_reset_) {
    t.bias_rsp_tag_i = (geo_.bank << 5) | bias_q_.front().a;
    t.bias_rsp_device_i = bias_q_.front().flag;
    bias_driven_ = true;
  }
  t.bias_rsp_valid_i = bias_driven_;

  // Victim buffer grants, one entry of each kind held out in advance
  if (!in_reset_) {
    if (dirty_grant_ < 0 && cycle_ >= next_dirty_grant_) {
      std::vector<int> free;
      for (unsigned i = 0; i < geo_.dirty_victims; i++)
        if (vb_[i].state == VbEntry::kFree) free.push_back(int(i));
      if (!free.empty()) {
        dirty_grant_ = free[rng.below(free.size())];
        vb_[dirty_grant_].state = VbEntry::kGranted;
      }
    }
    if (notice_grant_ < 0 && cycle_ >= next_notice_grant_) {
      std::vector<int> free;
      for (unsigned i = 16; i < 16 + geo_.clean_notices; i++)
        if (vb_[i].state == VbEntry::kFree) free.push_back(int(i));
      if (!free.empty()) {
        notice_grant_ = free[rng.below(free.size())];
        vb_[notice_grant_].state = VbEntry::kGranted;
      }
    }
  }
  t.vb_dirty_grant_valid_i = dirty_grant_ >= 0;
  t.vb_dirty_grant_idx_i = dirty_grant_ >= 0 ? unsigned(dirty_grant_) : 0;
  t.vb_notice_grant_valid_i = notice_grant_ >= 0;
  t.vb_notice_grant_idx_i = notice_grant_ >= 0 ? unsigned(notice_grant_) : 0;

  // Victim buffer view and retirement
  // Dirty entries are shown first and notices after them, one view slot per entry.
  uint32_t view_valid = 0;
  for (unsigned i = 0; i < 32; i++) sig_set(t.vb_view_addr_i, i * 42, 42, 0);
  for (unsigned i = 0; i < 32; i++) {
    if (vb_[i].state != VbEntry::kBusy) continue;
    unsigned position = i < 16 ? i : geo_.dirty_victims + (i - 16);
    view_valid |= 1u << position;
    sig_set(t.vb_view_addr_i, position * 42, 42, vb_[i].addr);
  }
  retire_driven_ = -1;
  if (!in_reset_) {
    std::vector<int> due;
    for (unsigned i = 0; i < 32; i++) {
      const VbEntry& entry = vb_[i];
      if (entry.state == VbEntry::kBusy && entry.retire_at && entry.retire_at <= cycle_) due.push_back(int(i));
    }
    if (!due.empty()) retire_driven_ = due[rng.below(due.size())];
  }
  t.vb_view_valid_i = view_valid;
  t.vb_retire_valid_i = retire_driven_ >= 0;
  t.vb_retire_addr_i = retire_driven_ >= 0 ? vb_[retire_driven_].addr : 0;

  drive_passes();
}

// SAMPLE
void Env::sample() {
  Vhdc_bank_tb& t = *top_;
  if (in_reset_) {
    const struct {
      const char* name;
      bool high;
    } outputs[] = {{"req_ready_o", bool(t.req_ready_o)},         {"rsp_valid_o", bool(t.rsp_valid_o)},
                   {"pull_valid_o", bool(t.pull_valid_o)},       {"d2h_req_valid_o", bool(t.d2h_req_valid_o)},
                   {"pool_rd_valid_o", bool(t.pool_rd_valid_o)}, {"hbm_rd_valid_o", bool(t.hbm_rd_valid_o)},
                   {"bias_req_valid_o", bool(t.bias_req_valid_o)},
                   {"vb_alloc_valid_o", bool(t.vb_alloc_valid_o)}, {"vb_data_valid_o", bool(t.vb_data_valid_o)},
                   {"init_done_o", bool(t.init_done_o)}};
    for (const auto& output : outputs)
      if (output.high) chk.error("%s high during reset", output.name);
    return;
  }

  // Deliveries of this cycle
  if (go_driven_) {
    TrackerView& trk = trk_[go_now_.a];
    trk.go_sent = true;
    trk.go = go_now_.b;
    trk.go_cycle = cycle_;
    if (trk.host_op == kRdOwnNoData && !trk.maint_own) {
      trk.own_granted = true;
      trk.own_addr = trk.host_addr;
    }
    // Line state after the install that the GO allows
    trk.installing = trk.go != kGoI && !trk.maint_own;
    // A RdOwnNoData for a full-line write reads nothing, even with reads of the line queued behind it
    const auto* waiting = model->pending(trk.host_addr);
    bool full_write_first = trk.host_op == kRdOwnNoData && waiting && !waiting->empty() &&
                            ops_.at(waiting->front()).write && !ops_.at(waiting->front()).partial;
    trk.awaiting_data = trk.installing && (trk.data_needed || !full_write_first);
    if (trk.installing) {
      unsigned state = kStateE;
      if (trk.host_op == kRdShared) state = trk.go == kGoS ? kStateS : kStateE;
      if (trk.host_op == kRdOwn) state = kStateM;
      // A RdOwnNoData serves the oldest operation of its line, and installs M for a write.
      const auto* queue = model->pending(trk.host_addr);
      if (trk.host_op == kRdOwnNoData && queue && !queue->empty() && ops_.at(queue->front()).write) state = kStateM;
      model->set_state(trk.host_addr, state);
    }
    if (!trk.data_needed || trk.data_read) trk.host_open = false;
  }
  if (note_driven_) trk_[note_now_.a].data_noted = true;
  if (pool_driven_) {
    if (pool_q_.front().b < trk_.size()) trk_[pool_q_.front().b].awaiting_data = false;
    pool_q_.pop_front();
  }
  if (wdata_driven_) wdata_q_.pop_front();
  if (bias_driven_) {
    TrackerView& trk = trk_[bias_q_.front().a];
    trk.bias_busy = false;
    trk.bias_known = true;
    trk.bias_device = bias_q_.front().flag;
    bias_q_.pop_front();
  }
  if (retire_driven_ >= 0) {
    VbEntry& entry = vb_[retire_driven_];
    if (entry.kind != kVbCleanNotice && sabotage_writeback)
      sabotage_writeback--;
    else if (entry.kind != kVbCleanNotice)
      model->write_back(entry.addr, entry.value.data, entry.value.poison);
    vb_retired_[retire_driven_] = {entry.addr, cycle_};
    entry = VbEntry();
  }

  // Passes handed over and taken this cycle go ahead of a port request accepted in it
  sample_handovers();

  // Port request
  if (t.req_valid_i && t.req_ready_o) {
    Op& op = ops_.at(queue_.front());
    queue_.pop_front();
    presenting_ = false;
    model->accept(op, cycle_);
    outstanding_++;
    last_accept_cycle = cycle_;
    last_progress_ = cycle_;
    chk.debug("accept op %llu %s line %llx port %u slot %u", (unsigned long long)op.seq, op.write ? "write" : "read",
              (unsigned long long)op.addr, op.port, op.slot);
  }

  if (t.rsp_valid_o) {
    auto& slots = t.rsp_write_o ? write_slots_ : read_slots_;
    auto found = slots.find({t.rsp_port_o, t.rsp_slot_o & (t.rsp_write_o ? 31 : 63)});
    if (found != slots.end()) {
      Op& op = ops_.at(found->second);
      if (!op.first_valid_cycle) op.first_valid_cycle = cycle_;
    }
    if (t.rsp_ready_i) on_rsp();
  }
  if (t.pull_valid_o && t.pull_ready_i) on_pull(t.pull_port_o, t.pull_wslot_o, t.pull_bank_o, t.pull_lb_o);
  if (t.d2h_req_valid_o && t.d2h_req_ready_i) on_d2h(t.d2h_req_op_o, t.d2h_req_tag_o, t.d2h_req_addr_o);
  if (t.pool_rd_valid_o && t.pool_rd_ready_i) on_pool_rd(t.pool_rd_entry_o, t.pool_rd_lb_o);
  if (t.hbm_rd_valid_o && t.hbm_rd_ready_i) on_hbm_rd(t.hbm_rd_id_o, t.hbm_rd_addr_o);
  if (hbm_presented_ >= 0 && t.hbm_rsp_ready_o) {
    unsigned id = hbm_current_.a;
    if (id < trk_.size()) {
      trk_[id].hbm_busy = false;
      trk_[id].awaiting_data = false;
    }
    hbm_presented_ = -1;
    last_progress_ = cycle_;
  }
  if (t.bias_req_valid_o && t.bias_req_ready_i) on_bias_req(t.bias_req_tag_o, t.bias_req_page_o);
  if (t.vb_alloc_valid_o) on_vb_alloc(t.vb_alloc_idx_o, t.vb_alloc_kind_o, t.vb_alloc_addr_o);
  if (t.vb_data_valid_o) on_vb_data(t.vb_data_idx_o, t.vb_data_poison_o, get_line(t.vb_data_data_o));
  sample_passes();

  // Error outputs
  if (t.err_tag_valid_o) {
    if (t.err_tag_cls_o == kErrCorrectable)
      errs.tag_correctable++;
    else
      errs.tag_other++;
    errs.tag_addrs.push_back(t.err_tag_addr_o);
    errs.tag_srcs.push_back(t.err_tag_src_o);
    errs.tag_classes.push_back(t.err_tag_cls_o);
    chk.info("tag error event, class %u, line %llx", t.err_tag_cls_o, (unsigned long long)t.err_tag_addr_o);
  }
  if (t.err_data_valid_o) {
    if (t.err_data_cls_o == kErrCorrectable)
      errs.data_correctable++;
    else
      errs.data_other++;
    errs.data_addrs.push_back(t.err_data_addr_o);
    errs.data_srcs.push_back(t.err_data_src_o);
    errs.data_classes.push_back(t.err_data_cls_o);
    chk.info("data error event, class %u, line %llx", t.err_data_cls_o, (unsigned long long)t.err_data_addr_o);
  }
  if (t.fatal_o && !errs.fatal) {
    errs.fatal = true;
    errs.fatal_cycle = cycle_;
    model->set_contained(true);
    chk.info("fatal_o asserted");
  }
  if (errs.fatal && !contain_ && cycle_ >= errs.fatal_cycle + knobs.contain_delay) {
    contain_ = true;
    contain_cycle_ = cycle_ + 1;
  }
}

void Env::force_contain() {
  contain_ = true;
  contain_cycle_ = cycle_ + 1;
  model->set_contained(true);
}

void Env::check_progress() {
  if (in_reset_) return;
  bool busy = outstanding_ > 0 || presenting_ || !passes_idle();
  if (!busy) {
    last_progress_ = cycle_;
    return;
  }
  if (cycle_ - last_progress_ <= knobs.watchdog) return;
  chk.error("no progress for %llu cycles with %zu operations outstanding", (unsigned long long)knobs.watchdog,
            outstanding_);
  unsigned shown = 0;
  for (const auto& entry : ops_) {
    const Op& op = entry.second;
    if (!op.accepted || op.done) continue;
    if (shown++ >= 16) break;
    chk.info("  waiting op %llu %s line %llx set %u port %u slot %u accepted at %llu", (unsigned long long)op.seq,
             op.write ? "write" : "read", (unsigned long long)op.addr, geo_.set_of(op.addr), op.port, op.slot,
             (unsigned long long)op.accept_cycle);
  }
  for (unsigned i = 0; i < trk_.size(); i++) {
    const TrackerView& trk = trk_[i];
    if (trk.host_open || trk.hbm_busy || trk.bias_busy)
      chk.info("  tracker %u: host %d op %s line %llx go %d noted %d read %d, bias %d, hbm %d", i, trk.host_open,
               d2h_name(trk.host_op), (unsigned long long)trk.host_addr, trk.go_sent, trk.data_noted, trk.data_read,
               trk.bias_busy, trk.hbm_busy);
  }
  throw std::runtime_error("watchdog");
}

// HANDLERS
void Env::on_rsp() {
  Vhdc_bank_tb& t = *top_;
  last_progress_ = cycle_;
  bool write = t.rsp_write_o;
  unsigned port = t.rsp_port_o;
  unsigned slot = t.rsp_slot_o & (write ? 31 : 63);
  auto& slots = write ? write_slots_ : read_slots_;
  auto found = slots.find({port, slot});
  if (found == slots.end()) {
    chk.error("%s response for port %u slot %u with no operation outstanding", write ? "write" : "read", port, slot);
    return;
  }
  Op& op = ops_.at(found->second);
  if (!op.accepted) {
    chk.error("response for port %u slot %u before its request was accepted", port, slot);
    return;
  }
  slots.erase(found);
  outstanding_--;
  if (write && !pass_since(op.addr, op.accept_cycle)) model->set_state(op.addr, kStateM);
  bool must_poison = contain_ && op.first_valid_cycle >= contain_cycle_ + knobs.contain_settle;
  chk.debug("response op %llu %s line %llx poison %d", (unsigned long long)op.seq, write ? "write" : "read",
            (unsigned long long)op.addr, int(t.rsp_poison_o));
  model->complete(op, get_line(t.rsp_data_o), t.rsp_poison_o, cycle_, must_poison);
}

void Env::on_pull(unsigned port, unsigned wslot, unsigned bank, unsigned lb) {
  last_progress_ = cycle_;
  if (bank != geo_.bank) chk.error("write pull names bank %u", bank);
  auto found = write_slots_.find({port, wslot});
  if (found == write_slots_.end() || !ops_.at(found->second).accepted) {
    chk.error("write pull for port %u slot %u with no write outstanding", port, wslot);
    return;
  }
  Op& op = ops_.at(found->second);
  op.pulls++;
  Timed item;
  uint64_t at = cycle_ + rng.range(knobs.wdata_min, knobs.wdata_max);
  if (!wdata_q_.empty()) at = std::max(at, wdata_q_.back().at + 1);
  item.at = at;
  item.a = lb;
  item.mask = op.mask;
  item.value.data = op.wdata;
  item.value.poison = op.wpoison;
  if (sabotage_wdata && op.mask) {
    unsigned byte = unsigned(__builtin_ctzll(op.mask));
    item.value.data.set_byte(byte, item.value.data.byte(byte) ^ 0x10);
    sabotage_wdata--;
  }
  wdata_q_.push_back(item);
}

bool Env::line_in_vb(uint64_t line) const {
  for (const auto& entry : vb_)
    if (entry.state == VbEntry::kBusy && entry.addr == line) return true;
  return false;
}

bool Env::line_has_chain(uint64_t line, int except_trk) const {
  for (unsigned i = 0; i < trk_.size(); i++) {
    if (int(i) == except_trk) continue;
    const TrackerView& trk = trk_[i];
    if (trk.host_open && trk.host_addr == line) return true;
    if (trk.hbm_busy && trk.hbm_addr == line) return true;
  }
  return false;
}

void Env::rebase(uint64_t line) { model->replay(line, model->memory(line)); }

LineValue Env::fill_value(uint64_t line, size_t from) {
  bool poison = poison_next_fill_.erase(line) != 0;
  if (poison) {
    model->poison_memory(line, from);
  }
  return model->memory(line);
}

void Env::on_d2h(unsigned op, unsigned tag, uint64_t addr) {
  last_progress_ = cycle_;
  d2h_count[addr]++;
  d2h_log.push_back({op, addr});
  unsigned idx = tag & 31;
  chk.debug("d2h %s tag %03x line %llx", d2h_name(op), tag, (unsigned long long)addr);
  if (op > kRdOwnNoData) {
    chk.error("bank sent d2h opcode %u (%s), which only the victim buffer or nobody sends", op, d2h_name(op));
    return;
  }
  fills[addr]++;
  if (geo_.bank_of(addr) != geo_.bank) chk.error("d2h request for line %llx of another bank", (unsigned long long)addr);
  if ((tag >> 8) != 0 || ((tag >> 5) & 7) != geo_.bank || idx >= geo_.trackers)
    chk.error("d2h request tag %03x is not a tracker tag of bank %u", tag, geo_.bank);
  if (idx >= trk_.size()) return;
  TrackerView& trk = trk_[idx];
  if (trk.host_open || trk.hbm_busy || trk.bias_busy)
    chk.error("d2h %s line %llx reuses tracker %u while its previous request is open", d2h_name(op),
              (unsigned long long)addr, idx);
  if (line_has_chain(addr, int(idx)))
    chk.error("d2h %s line %llx while another request of the line is outstanding", d2h_name(op),
              (unsigned long long)addr);
  if (line_in_vb(addr))
    chk.error("d2h %s line %llx while the line waits in the victim buffer", d2h_name(op), (unsigned long long)addr);

  bool own_pass = false;
  for (const auto& entry : maint_)
    if (entry.second.state == MaintPass::kBank && entry.second.op == kMopOwn && entry.second.addr == addr)
      own_pass = true;
  if (!model->is_devmem(addr)) {
    bool justified = false;
    if (op == kRdShared) justified = model->pending_kind(addr, false, true);
    if (op == kRdCurr) justified = model->pending_kind(addr, false, false);
    if (op == kRdOwn) justified = model->pending_kind(addr, true, false);
    if (op == kRdOwnNoData) chk.error("RdOwnNoData for host-memory line %llx", (unsigned long long)addr);
    else if (!justified)
      chk.error("d2h %s line %llx with no pending operation of that kind", d2h_name(op), (unsigned long long)addr);
  } else if (model->device_bias(addr)) {
    chk.error("d2h %s for device-bias line %llx", d2h_name(op), (unsigned long long)addr);
  } else {
    if (op != kRdOwnNoData)
      chk.error("d2h %s for host-bias device line %llx, expected RdOwnNoData", d2h_name(op), (unsigned long long)addr);
    if (!own_pass && (!trk.bias_known || trk.bias_page != (addr >> 6) || trk.bias_device))
      chk.error("d2h %s line %llx by tracker %u without a host-bias answer for its page", d2h_name(op),
                (unsigned long long)addr, idx);
    if (!model->pending_any(addr) && !own_pass)
      chk.error("d2h %s line %llx with no pending operation", d2h_name(op), (unsigned long long)addr);
  }
  if (line_locked(addr))
    chk.error("d2h %s line %llx while a self-snoop holds its lock", d2h_name(op), (unsigned long long)addr);

  trk.host_open = true;
  trk.host_op = op;
  trk.host_addr = addr;
  trk.go_sent = false;
  trk.data_needed = op != kRdOwnNoData;
  trk.data_noted = false;
  trk.data_read = false;
  trk.own_granted = false;
  trk.installing = false;
  trk.awaiting_data = false;
  trk.maint_own = own_pass && op == kRdOwnNoData;

  Timed go;
  go.at = cycle_ + rng.range(knobs.go_min, knobs.go_max);
  go.a = idx;
  switch (op) {
    case kRdShared: go.b = rng.chance(knobs.go_e_for_shared) ? kGoE : kGoS; break;
    case kRdOwn: go.b = rng.chance(knobs.go_m_for_own) ? kGoM : kGoE; break;
    case kRdCurr: go.b = kGoI; break;
    default: go.b = kGoE; break;
  }
  go_q_.push_back(go);
  if (trk.data_needed) {
    Timed data;
    data.at = cycle_ + rng.range(knobs.data_min, knobs.data_max);
    data.a = idx;
    // Requests of the line ahead of this one were performed from earlier data,
    // and a read among them may still wait for its R beats.
    if (rng.chance(knobs.fill_poison)) poison_next_fill_.insert(addr);
    data.value = fill_value(addr, model->pending_position(addr, op == kRdOwn, op == kRdShared));
    if (sabotage_fill) {
      data.value.data.w[2] ^= 4;
      sabotage_fill--;
    }
    data_q_.push_back(data);
  }
}

void Env::on_pool_rd(unsigned entry, unsigned lb) {
  last_progress_ = cycle_;
  if (entry >= pool_.size() || !pool_[entry].busy) {
    chk.error("pool read of entry %u that holds no data", entry);
    return;
  }
  PoolEntry& slot = pool_[entry];
  TrackerView& trk = trk_[slot.trk];
  if (!trk.host_open || !trk.data_noted)
    chk.error("pool read of entry %u for tracker %u that was not told of it", entry, slot.trk);
  if (!trk.go_sent) chk.error("pool read of entry %u by tracker %u before its GO", entry, slot.trk);
  trk.data_read = true;
  if (trk.go_sent) trk.host_open = false;
  Timed item;
  uint64_t at = cycle_ + rng.range(knobs.pool_min, knobs.pool_max);
  if (!pool_q_.empty()) at = std::max(at, pool_q_.back().at + 1);
  item.at = at;
  item.a = lb;
  item.b = slot.trk;
  item.value = slot.value;
  pool_q_.push_back(item);
  slot = PoolEntry();
}

void Env::on_hbm_rd(unsigned id, uint64_t hbm_addr) {
  last_progress_ = cycle_;
  uint64_t line = hbm_addr + geo_.devmem_base_line();
  hbm_count[line]++;
  fills[line]++;
  chk.debug("hbm read id %u line %llx", id, (unsigned long long)line);
  if (!model->is_devmem(line)) chk.error("HBM read of line %llx outside device memory", (unsigned long long)line);
  if (geo_.bank_of(line) != geo_.bank) chk.error("HBM read of line %llx of another bank", (unsigned long long)line);
  if (id >= trk_.size()) {
    chk.error("HBM read id %u is not a tracker index", id);
    return;
  }
  TrackerView& trk = trk_[id];
  if (trk.hbm_busy || trk.bias_busy || trk.host_open)
    chk.error("HBM read line %llx by tracker %u while its previous step is open", (unsigned long long)line, id);
  if (line_has_chain(line, int(id)))
    chk.error("HBM read line %llx while another request of the line is outstanding", (unsigned long long)line);
  if (line_in_vb(line)) chk.error("HBM read line %llx while the line waits in the victim buffer", (unsigned long long)line);
  if (!model->pending_any(line)) chk.error("HBM read line %llx with no pending operation", (unsigned long long)line);
  if (model->pending_only_full_writes(line))
    chk.error("HBM read line %llx for a full-line write", (unsigned long long)line);
  if (line_locked(line))
    chk.error("HBM read line %llx while a self-snoop holds its lock", (unsigned long long)line);
  if (model->device_bias(line)) model->set_state(line, kStateE);
  if (model->device_bias(line)) {
    if (!trk.bias_known || trk.bias_page != (line >> 6) || !trk.bias_device)
      chk.error("HBM read line %llx by tracker %u without a device-bias answer for its page",
                (unsigned long long)line, id);
  } else {
    if (!trk.own_granted || trk.own_addr != line)
      chk.error("HBM read of host-bias line %llx by tracker %u without GO-E for RdOwnNoData", (unsigned long long)line,
                id);
    trk.own_granted = false;
  }
  trk.hbm_busy = true;
  trk.hbm_addr = line;
  Timed item;
  item.at = cycle_ + rng.range(knobs.hbm_min, knobs.hbm_max);
  item.a = id;
  if (rng.chance(knobs.hbm_poison)) poison_next_fill_.insert(line);
  item.value = fill_value(line);
  if (sabotage_fill) {
    item.value.data.w[5] ^= 1ull << 40;
    sabotage_fill--;
  }
  hbm_q_.push_back(item);
}

void Env::on_bias_req(unsigned tag, uint64_t page) {
  last_progress_ = cycle_;
  unsigned idx = tag & 31;
  if (((tag >> 5) & 7) != geo_.bank || idx >= geo_.trackers) chk.error("bias request tag %02x is not of bank %u", tag, geo_.bank);
  if (page < geo_.devmem_base_page || page >= geo_.devmem_limit_page)
    chk.error("bias request for page %llx outside device memory", (unsigned long long)page);
  if (idx >= trk_.size()) return;
  TrackerView& trk = trk_[idx];
  if (trk.host_open || trk.hbm_busy || trk.bias_busy)
    chk.error("bias request by tracker %u while its previous step is open", idx);
  trk.bias_busy = true;
  trk.bias_known = false;
  trk.own_granted = false;
  trk.bias_page = page;
  Timed item;
  uint64_t at = cycle_ + rng.range(knobs.bias_min, knobs.bias_max);
  if (!bias_q_.empty()) at = std::max(at, bias_q_.back().at + 1);
  item.at = at;
  item.a = idx;
  item.flag = model->device_bias(page << 6);
  bias_q_.push_back(item);
}

void Env::on_vb_alloc(unsigned idx, unsigned kind, uint64_t addr) {
  last_progress_ = cycle_;
  vb_log.push_back({kind, addr});
  chk.debug("victim alloc idx %u kind %u line %llx", idx, kind, (unsigned long long)addr);
  if (kind > kVbCleanNotice) {
    chk.error("victim alloc with reserved kind %u", kind);
    return;
  }
  if (geo_.bank_of(addr) != geo_.bank) chk.error("victim alloc of line %llx of another bank", (unsigned long long)addr);
  bool dirty = kind != kVbCleanNotice;
  int& grant = dirty ? dirty_grant_ : notice_grant_;
  if (grant < 0 || unsigned(grant) != idx) {
    chk.error("victim alloc kind %u uses entry %u, but the grant is %d", kind, idx, grant);
    return;
  }
  if (line_in_vb(addr)) chk.error("victim alloc of line %llx already in the victim buffer", (unsigned long long)addr);
  if (model->host_owned(addr)) {
    if (kind == kVbDirtyDevice)
      chk.error("host-owned line %llx evicted as a device-bias dirty victim", (unsigned long long)addr);
  } else if (kind != kVbDirtyDevice) {
    chk.error("device-bias line %llx evicted with kind %u", (unsigned long long)addr, kind);
  }
  if (dirty && !model->ever_written(addr) && !model->contained())
    chk.error("dirty eviction of line %llx that was never written", (unsigned long long)addr);
  if (dirty)
    vb_dirty_allocs++;
  else
    vb_notice_allocs++;

  model->set_state(addr, kStateI);
  VbEntry& entry = vb_[idx];
  entry = VbEntry();
  entry.state = VbEntry::kBusy;
  entry.alloc_cycle = cycle_;
  entry.kind = kind;
  entry.addr = addr;
  entry.has_data = false;
  entry.retire_at = dirty ? 0 : cycle_ + rng.range(knobs.retire_min, knobs.retire_max);
  grant = -1;
  uint64_t& next = dirty ? next_dirty_grant_ : next_notice_grant_;
  next = cycle_ + rng.range(knobs.grant_min, knobs.grant_max);
}

void Env::on_vb_data(unsigned idx, bool poison, const Line& data) {
  last_progress_ = cycle_;
  if (idx >= vb_.size() || vb_[idx].state != VbEntry::kBusy || vb_[idx].kind == kVbCleanNotice || vb_[idx].has_data) {
    chk.error("victim data for entry %u that does not wait for data", idx);
    return;
  }
  VbEntry& entry = vb_[idx];
  entry.has_data = true;
  entry.value.data = data;
  entry.value.poison = poison;
  entry.retire_at = cycle_ + rng.range(knobs.retire_min, knobs.retire_max);
  if (!model->pending_any(entry.addr) && !model->contained() && !model->lost(entry.addr)) {
    // A self-snoop write is ordered at its acceptance, but the line can still
    // leave the bank with its old value until the self-snoop reaches stage 5.
    LineValue expect = model->arch(entry.addr);
    for (const auto& open : ss_)
      if (open.second.addr == entry.addr && open.second.write && open.second.state == SelfSnoop::kBank)
        expect = open.second.before;
    if (poison != expect.poison)
      chk.error("victim line %llx poison %d, expected %d", (unsigned long long)entry.addr, poison, expect.poison);
    else if (!poison && data != expect.data)
      chk.error("victim line %llx data mismatch\n  seen     %s\n  expected %s", (unsigned long long)entry.addr,
                hdc::hex(data).c_str(), hdc::hex(expect.data).c_str());
  }
}

// FINAL CHECKS
bool Env::read_back_all(uint64_t limit) {
  std::vector<uint64_t> lines;
  for (const auto& entry : model->arch_lines())
    if (geo_.bank_of(entry.first) == geo_.bank) lines.push_back(entry.first);
  std::sort(lines.begin(), lines.end());
  for (uint64_t line : lines) read(line, unsigned(rng.below(geo_.ports)));
  return drain(limit);
}

bool Env::flush_and_compare(uint64_t limit) {
  static uint64_t round = 0;
  std::set<unsigned> sets;
  std::vector<uint64_t> lines;
  for (const auto& entry : model->arch_lines()) {
    if (geo_.bank_of(entry.first) != geo_.bank) continue;
    sets.insert(geo_.set_of(entry.first));
    lines.push_back(entry.first);
  }
  // One miss per set at a time, so that replacement walks every way of the set.
  unsigned per_set = 2 * geo_.ways;
  for (unsigned i = 0; i < per_set; i++) {
    for (unsigned set : sets) read(host_line(set, kFlushBase + round * per_set + i), unsigned(rng.below(geo_.ports)));
    if (!drain(limit)) return false;
  }
  round++;
  if (!wait_vb_empty(limit)) return false;

  if (model->contained()) {
    chk.info("memory compare skipped: the bank is contained");
    return true;
  }
  unsigned bad = 0;
  std::sort(lines.begin(), lines.end());
  for (uint64_t line : lines) {
    const LineValue& expect = model->arch(line);
    const LineValue& seen = model->memory(line);
    bool ok = seen.poison == expect.poison && (expect.poison || seen.data == expect.data);
    if (!ok && bad++ < 8) {
      std::string kinds;
      for (const auto& entry : vb_log)
        if (entry.second == line) kinds += " " + std::to_string(entry.first);
      chk.error("memory image of line %llx (set %u, %s) after flush: poison %d data %s, expected poison %d data %s; "
                "victim kinds:%s",
                (unsigned long long)line, geo_.set_of(line),
                !model->is_devmem(line) ? "host memory" : model->device_bias(line) ? "device bias" : "host bias",
                seen.poison, hdc::hex(seen.data).c_str(), expect.poison, hdc::hex(expect.data).c_str(),
                kinds.empty() ? " none" : kinds.c_str());
    }
  }
  chk.info("memory image compared for %zu lines in %zu sets, %u wrong", lines.size(), sets.size(), bad);
  if (bad) {
    // Tell a line still held from one lost on the way out
    for (uint64_t line : lines) {
      const LineValue& expect = model->arch(line);
      const LineValue& seen = model->memory(line);
      if (seen.poison == expect.poison && (expect.poison || seen.data == expect.data)) continue;
      auto before = fills.count(line) ? fills[line] : 0;
      read(line, 0);
      drain(limit);
      auto after = fills.count(line) ? fills[line] : 0;
      chk.info("line %llx read after the flush: %s", (unsigned long long)line,
               after == before ? "hit, so it was never evicted" : "missed, so its data was lost");
    }
  }
  return bad == 0;
}

void start(Env& env) {
  env.reset_pulse(4);
  env.wait_init(200);
}

void fixed_timing(Env& env, unsigned hbm, unsigned wdata) {
  env.knobs.hbm_min = env.knobs.hbm_max = hbm;
  env.knobs.wdata_min = env.knobs.wdata_max = wdata;
  env.knobs.bias_min = env.knobs.bias_max = 2;
  env.knobs.go_min = env.knobs.go_max = 20;
  env.knobs.data_min = env.knobs.data_max = 24;
  env.knobs.retire_min = env.knobs.retire_max = 10;
  env.knobs.go_e_for_shared = 0.0;
}

bool finish(Env& env) {
  bool ok = env.drain(kDrain);
  ok = env.read_back_all(kDrain) && ok;
  ok = env.flush_and_compare(kDrain) && ok;
  return ok;
}

std::string data_ram(Env& env) {
  constexpr int kDataRowBits = 576;
  std::string path;
  for (int ram = 0; ram < hdc_ram_count(); ram++)
    if (hdc_ram_depth(ram) == int(env.geo_.sets() * env.geo_.ways) && hdc_ram_width(ram) == kDataRowBits)
      path = hdc_ram_path(ram);
  env.chk.check(!path.empty(), "no data RAM of %u x %d registered", env.geo_.sets() * env.geo_.ways, kDataRowBits);
  return path;
}

int data_row(Env& env, const std::string& ram, uint64_t line) {
  unsigned set = env.set_of(line);
  for (unsigned way = 0; way < env.geo_.ways; way++) {
    int row = int(set * env.geo_.ways + way);
    env.flip(ram.c_str(), row, 0);
    env.steps(2);
    size_t events = env.errs.data_addrs.size();
    env.read(line, 0);
    env.drain(kDrain);
    bool found = false;
    for (size_t i = events; i < env.errs.data_addrs.size(); i++) found = found || env.errs.data_addrs[i] == line;
    env.flip(ram.c_str(), row, 0);
    env.steps(2);
    if (found) return row;
  }
  env.chk.error("no data row of line %llx answered a probe", (unsigned long long)line);
  return -1;
}

}  // namespace bank_tb
