#include "hdc_apb.h"

namespace hdc {

void ApbDriver::reset() {
  queue_.clear();
  out = ApbOut();
  waited_ = 0;
}

void ApbDriver::edge(const ApbIn& in) {
  if (out.psel && out.penable) {
    if (in.pready) {
      Access a = queue_.front();
      queue_.pop_front();
      handshakes++;
      chk_.check(a.error_expected || !in.pslverr, "APB %s of 0x%03x answered PSLVERR", a.write ? "write" : "read", a.addr);
      if (a.done) a.done(in.prdata, in.pslverr);
      out = ApbOut();
      waited_ = 0;
    } else if (++waited_ > timeout) {
      chk_.error("APB access to 0x%03x got no PREADY in %u cycles", queue_.front().addr, timeout);
      queue_.pop_front();
      out = ApbOut();
      waited_ = 0;
    }
    return;
  }
  if (out.psel) {
    out.penable = true;
    return;
  }
  if (!queue_.empty()) {
    const Access& a = queue_.front();
    out.psel = true;
    out.penable = false;
    out.pwrite = a.write;
    out.paddr = a.addr;
    out.pwdata = a.data;
    out.pstrb = a.write ? 0xf : 0;
  }
}

}  // namespace hdc
