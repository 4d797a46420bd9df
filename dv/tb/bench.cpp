#include "bench.h"

namespace cht {

Txn blocking_read(Harness& h, Requester& r, uint64_t addr, uint8_t id, uint8_t domain, uint8_t len, uint8_t size,
                  uint8_t burst, bool lock, uint64_t limit) {
  Txn out;
  bool done = false;
  r.issue_read(addr, id, domain, len, size, burst, lock, [&](const Txn& t) {
    out = t;
    done = true;
  });
  if (!h.run_until([&] { return done; }, limit)) h.fail("blocking read did not complete");
  return out;
}

Txn blocking_write(Harness& h, Requester& r, uint64_t addr, uint8_t id, uint8_t domain, const std::vector<Beat>& data,
                   const std::vector<uint32_t>& strb, uint8_t len, uint8_t size, uint8_t burst, bool lock,
                   uint64_t limit) {
  Txn out;
  bool done = false;
  r.issue_write(addr, id, domain, data, strb, len, size, burst, lock, [&](const Txn& t) {
    out = t;
    done = true;
  });
  if (!h.run_until([&] { return done; }, limit)) h.fail("blocking write did not complete");
  return out;
}

}  // namespace cht
