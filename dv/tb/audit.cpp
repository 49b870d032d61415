// Backdoor reads of slice state through the bound module pt_audit (dv/tb/pt_audit.sv)

#include "audit.h"

#include <vector>

#include "svdpi.h"

// Functions of pt_audit, declared here so that any simulator's build can link them
extern "C" {
void audit_register(int slice);
long long audit_sv_tag(int set, int way);
long long audit_sv_sct(int set);
int audit_sv_pressure(int set);
}

namespace {

constexpr int kAuditSlices = 4;

// A slice's captured number starts from a random value, so two instances can claim one number
// until the capture is done. Keep each instance's latest claim and look a slice up by it.
struct Claim {
  svScope scope;
  int slice;
};

std::vector<Claim> g_claims;

// The scope that claims a slice's number, or null when none or several do
svScope scope_of(int slice) {
  svScope found = nullptr;
  for (const Claim& claim : g_claims) {
    if (claim.slice != slice) continue;
    if (found) return nullptr;
    found = claim.scope;
  }
  return found;
}

bool select_slice(int slice) {
  const svScope scope = scope_of(slice);
  if (!scope) return false;
  svSetScope(scope);
  return true;
}

}  // namespace

// Each bound instance claims its number whenever its captured slice number changes
void audit_register(int slice) {
  const svScope scope = svGetScope();
  for (Claim& claim : g_claims) {
    if (claim.scope == scope) {
      claim.slice = slice;
      return;
    }
  }
  g_claims.push_back({scope, slice});
}

bool audit_available() {
  for (int slice = 0; slice < kAuditSlices; slice++) {
    if (!scope_of(slice)) return false;
  }
  return true;
}

AuditTag audit_tag(int slice, int set, int way) {
  AuditTag t;
  if (!select_slice(slice)) return t;
  const uint64_t bits = static_cast<uint64_t>(audit_sv_tag(set, way));
  t.tag = static_cast<uint32_t>(bits & 0x1FFFFFF);
  t.part = static_cast<uint32_t>((bits >> 25) & 0x7);
  t.src_set = static_cast<uint32_t>((bits >> 28) & 0x1FF);
  t.retained = (bits >> 37) & 1;
  t.valid = (bits >> 38) & 1;
  t.meta_error = (bits >> 39) & 1;
  t.dirty = t.valid && ((bits >> 40) & 1);
  return t;
}

AuditRow audit_sct(int slice, int set) {
  AuditRow row{};
  if (!select_slice(slice)) return row;
  const uint64_t bits = static_cast<uint64_t>(audit_sv_sct(set));
  for (int k = 0; k < 4; k++) {
    const uint64_t slot = (bits >> (15 * k)) & 0x7FFF;
    row[k].count = static_cast<uint32_t>(slot & 0x1F);
    row[k].dest = static_cast<uint32_t>((slot >> 5) & 0x1FF);
    row[k].valid = (slot >> 14) & 1;
  }
  return row;
}

int audit_pressure(int slice, int set) {
  if (!select_slice(slice)) return 0;
  return audit_sv_pressure(set);
}
