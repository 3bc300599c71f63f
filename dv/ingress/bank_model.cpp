#include "bank_model.h"

#include "ingress_model.h"

namespace hdc {

constexpr unsigned kLineBuffers = 8;

BankModel::BankModel(Checker& chk, Rng& rng, unsigned bank, std::map<uint64_t, std::pair<Line, bool>>& memory)
    : chk_(chk), rng_(rng), bank_(bank), memory_(memory), lb_busy_(kLineBuffers, false) {}

Line& BankModel::line_data(uint64_t line) {
  auto found = memory_.find(line);
  if (found == memory_.end()) found = memory_.emplace(line, std::make_pair(IngressModel::initial_line(line), false)).first;
  return found->second.first;
}

bool BankModel::oldest_of_line(size_t index) const {
  for (size_t i = 0; i < index; i++)
    if (ops_[i].req.line == ops_[index].req.line) return false;
  return true;
}

void BankModel::reset() {
  ops_.clear();
  std::fill(lb_busy_.begin(), lb_busy_.end(), false);
  rsp_op_ = pull_op_ = -1;
  out = Out();
}

void BankModel::edge(const In& in) {
  // HANDSHAKES OF THIS EDGE
  if (in.req_valid && out.req_ready) {
    events++;
    last_req_cycle = chk_.cycle;
    const BankReq& req = in.req;
    for (const Op& op : ops_) {
      if (op.req.port != req.port || op.step == Step::kSent) continue;
      if (op.req.line == req.line && op.req.write != req.write)
        chk_.error("bank %u: %s of line 0x%llx from port %u while its %s is in flight", bank_,
                   req.write ? "write" : "read", (unsigned long long)req.line, req.port,
                   op.req.write ? "write" : "read");
      if (req.write && op.req.write && op.req.wslot == req.wslot)
        chk_.error("bank %u: port %u reuses write slot %u while it is in flight", bank_, req.port, req.wslot);
      if (!req.write && !op.req.write && op.req.rob == req.rob)
        chk_.error("bank %u: port %u reuses reorder slot %u while it is in flight", bank_, req.port, req.rob);
    }
    Op op;
    op.req = req;
    unsigned delay = unsigned(rng_.range(knobs.min_delay, knobs.max_delay));
    if (rng_.chance(knobs.long_delay)) delay += knobs.long_cycles;
    op.ready_cycle = chk_.cycle + (delay > 0 ? delay - 1 : 0);
    ops_.push_back(op);
    if (on_req) on_req(req);
  }
  if (out.rsp_valid && in.rsp_ready) {
    events++;
    Op& op = ops_[rsp_op_];
    op.step = Step::kSent;
    if (on_rsp) on_rsp(op.req);
    if (op.req.write && on_write_done) on_write_done(op.req);
    rsp_op_ = -1;
    out.rsp_valid = false;
  }
  if (out.pull_valid && in.pull_ready) {
    events++;
    ops_[pull_op_].step = Step::kData;
    pull_op_ = -1;
    out.pull_valid = false;
  }
  if (in.wdata_valid) {
    events++;
    if (in.wdata_bank != bank_) chk_.error("bank %u: write data addressed to bank %u", bank_, in.wdata_bank);
    bool found = false;
    for (Op& op : ops_) {
      if (op.step != Step::kData || op.lb != in.wdata_lb) continue;
      found = true;
      Line& data = line_data(op.req.line);
      auto& entry = memory_[op.req.line];
      merge(data, in.wdata, in.wdata_mask);
      entry.second = in.wdata_poison || (in.wdata_mask != kFullMask && entry.second);
      if (on_wdata) on_wdata(op.req, in.wdata_mask, in.wdata, in.wdata_poison);
      lb_busy_[op.lb] = false;
      op.step = Step::kRespond;
      break;
    }
    if (!found) chk_.error("bank %u: write data for line buffer %u, which has no pull outstanding", bank_, in.wdata_lb);
  }

  // RETIRE
  while (!ops_.empty() && ops_.front().step == Step::kSent) {
    ops_.pop_front();
    if (rsp_op_ > 0) rsp_op_--;
    if (pull_op_ > 0) pull_op_--;
  }
  for (size_t i = 0; i < ops_.size();) {
    if (ops_[i].step == Step::kSent && int(i) != rsp_op_ && int(i) != pull_op_) {
      ops_.erase(ops_.begin() + long(i));
      if (rsp_op_ > int(i)) rsp_op_--;
      if (pull_op_ > int(i)) pull_op_--;
    } else {
      i++;
    }
  }

  // START WORK
  // An operation runs once it is due and every older one on its line is done.
  for (size_t i = 0; i < ops_.size(); i++) {
    Op& op = ops_[i];
    if (op.step != Step::kWait || op.ready_cycle > chk_.cycle || !oldest_of_line(i)) continue;
    op.step = op.req.write ? Step::kPull : Step::kRespond;
  }

  // DRIVE
  if (!out.pull_valid && !knobs.pulls_frozen && !rng_.chance(knobs.pull_hold)) {
    for (size_t i = 0; i < ops_.size(); i++) {
      if (ops_[i].step != Step::kPull) continue;
      int lb = -1;
      for (unsigned j = 0; j < kLineBuffers; j++)
        if (!lb_busy_[j]) {
          lb = int(j);
          break;
        }
      if (lb < 0) break;
      lb_busy_[lb] = true;
      ops_[i].lb = unsigned(lb);
      ops_[i].step = Step::kData;  // data may land while the pull waits on ready
      pull_op_ = int(i);
      out.pull_valid = true;
      out.pull = {ops_[i].req.port, ops_[i].req.wslot, unsigned(lb)};
      break;
    }
  }
  if (!out.rsp_valid) {
    std::vector<size_t> candidates;
    for (size_t i = 0; i < ops_.size(); i++)
      if (ops_[i].step == Step::kRespond) candidates.push_back(i);
    if (!candidates.empty()) {
      size_t i = candidates[rng_.below(candidates.size())];
      Op& op = ops_[i];
      rsp_op_ = int(i);
      out.rsp_valid = true;
      out.rsp.port = op.req.port;
      out.rsp.write = op.req.write;
      out.rsp.slot = op.req.write ? op.req.wslot : op.req.rob;
      if (op.req.write) {
        out.rsp.poison = false;
        out.rsp.data = Line();
      } else {
        out.rsp.data = line_data(op.req.line);
        out.rsp.poison = memory_[op.req.line].second;
      }
    }
  }
  out.req_ready = !rng_.chance(knobs.req_stall);
}

}  // namespace hdc
