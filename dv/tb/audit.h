// Backdoor reads of slice state for end-of-test audits

#pragma once

#include <array>
#include <cstdint>

// One tag entry as stored, meta code already corrected, with the way's dirty bit
struct AuditTag {
  bool valid = false;
  bool retained = false;
  bool meta_error = false;
  uint32_t tag = 0;
  uint32_t src_set = 0;
  uint32_t part = 0;
  bool dirty = false;
};

struct AuditSlot {
  bool valid = false;
  uint32_t dest = 0;
  uint32_t count = 0;
};

using AuditRow = std::array<AuditSlot, 4>;

// Read while the block is idle (no pass in flight); false if the build has no backdoor
bool audit_available();
AuditTag audit_tag(int slice, int set, int way);
AuditRow audit_sct(int slice, int set);
// Pressure counter of a set
int audit_pressure(int slice, int set);
