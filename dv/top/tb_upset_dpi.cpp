// Upset injection by name

#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "svdpi.h"
#include "vpi_user.h"

namespace {

vpiHandle find(const std::string& path, int word) {
  const std::string name = word < 0 ? path : path + "[" + std::to_string(word) + "]";
  vpiHandle handle = vpi_handle_by_name(const_cast<PLI_BYTE8*>(name.c_str()), nullptr);
  if (handle == nullptr) std::fprintf(stderr, "upset: no signal %s\n", name.c_str());
  return handle;
}

// Flip a list of bits in one value, rejecting any bit past its width
int flip(vpiHandle handle, const std::vector<int>& bits) {
  if (handle == nullptr) return -1;
  const int width = vpi_get(vpiSize, handle);
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(handle, &value);
  for (int bit : bits) {
    if (bit < 0 || bit >= width) return -1;
  }
  for (int bit : bits) value.value.vector[bit / 32].aval ^= 1u << (bit % 32);
  vpi_put_value(handle, &value, nullptr, vpiNoDelay);
  return 0;
}

}  // namespace

extern "C" int upset_width(const char* path, int word) {
  vpiHandle handle = find(path, word);
  return handle == nullptr ? -1 : vpi_get(vpiSize, handle);
}

extern "C" int upset_depth(const char* path) {
  vpiHandle handle = find(path, -1);
  if (handle == nullptr) return -1;
  vpiHandle range = vpi_handle(vpiLeftRange, handle);
  vpiHandle other = vpi_handle(vpiRightRange, handle);
  if (range == nullptr || other == nullptr) return -1;
  s_vpi_value left;
  s_vpi_value right;
  left.format = vpiIntVal;
  right.format = vpiIntVal;
  vpi_get_value(range, &left);
  vpi_get_value(other, &right);
  const int span = left.value.integer - right.value.integer;
  return (span < 0 ? -span : span) + 1;
}

extern "C" int upset_flip(const char* path, int word, int bit) {
  return flip(find(path, word), {bit});
}

extern "C" int upset_flip_pair(const char* path, int word, int first, int second) {
  return flip(find(path, word), {first, second});
}

// Hash of a value, enough to see a change or a difference between copies
extern "C" int64_t upset_signature(const char* path, int word) {
  vpiHandle handle = find(path, word);
  if (handle == nullptr) return -1;
  const int width = vpi_get(vpiSize, handle);
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(handle, &value);
  uint64_t hash = 1469598103934665603ull;
  for (int chunk = 0; chunk < (width + 31) / 32; chunk++) {
    hash ^= value.value.vector[chunk].aval;
    hash *= 1099511628211ull;
    hash ^= value.value.vector[chunk].bval;
    hash *= 1099511628211ull;
  }
  return static_cast<int64_t>(hash & 0x7FFFFFFFFFFFFFFFull);
}
