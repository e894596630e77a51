// Upset injection by name

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "svdpi.h"
#include "vpi_user.h"

// Writers exported by the upset writer modules
extern "C" void upset_write_copy(int first, int second);
extern "C" void upset_write_word_1p(int word, int first, int second);
extern "C" void upset_write_word_1r1w(int word, int first, int second);
extern "C" int upset_read_word_1r1w();

namespace {

std::unordered_map<std::string, vpiHandle> handles;

// Where a flip of a handle is written: the writer bound beside the copy or array, and the word
enum class Kind { Copy, Word1p, Word1r1w };
struct Writer {
  svScope scope;
  Kind kind;
  int word;
};
std::unordered_map<vpiHandle, Writer> writers;

// Find the writer of a copy (<copy>.copy_q) or of a word (<array>.words_q[word])
void add_writer(vpiHandle handle, const std::string& path, int word) {
  const std::string copy = ".copy_q";
  const std::string words = ".words_q";
  auto ends_with = [&path](const std::string& tail) {
    return path.size() > tail.size() && path.compare(path.size() - tail.size(), tail.size(), tail) == 0;
  };
  Writer writer{nullptr, Kind::Copy, word};
  if (ends_with(copy)) {
    const std::string parent = path.substr(0, path.size() - copy.size());
    writer.scope = svGetScopeFromName((parent + ".u_upset_writer").c_str());
  } else if (ends_with(words)) {
    const std::string parent = path.substr(0, path.size() - words.size());
    writer.kind = Kind::Word1p;
    writer.scope = svGetScopeFromName((parent + ".u_upset_writer_1p").c_str());
    if (writer.scope == nullptr) {
      writer.kind = Kind::Word1r1w;
      writer.scope = svGetScopeFromName((parent + ".u_upset_writer_1r1w").c_str());
    }
  } else {
    return;
  }
  if (writer.scope == nullptr) std::fprintf(stderr, "upset: no writer beside %s\n", path.c_str());
  writers[handle] = writer;
}

vpiHandle find(const std::string& path, int word) {
  const std::string name = word < 0 ? path : path + "[" + std::to_string(word) + "]";
  auto known = handles.find(name);
  if (known != handles.end()) return known->second;
  vpiHandle handle = vpi_handle_by_name(const_cast<PLI_BYTE8*>(name.c_str()), nullptr);
  if (handle == nullptr) std::fprintf(stderr, "upset: no signal %s\n", name.c_str());
  if (handle != nullptr) add_writer(handle, path, word);
  handles[name] = handle;
  return handle;
}

using Value = std::vector<uint32_t>;

Value read(vpiHandle handle) {
  const int width = vpi_get(vpiSize, handle);
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(handle, &value);
  Value result;
  for (int chunk = 0; chunk < (width + 31) / 32; chunk++) {
    result.push_back(value.value.vector[chunk].aval);
    result.push_back(value.value.vector[chunk].bval);
  }
  return result;
}

// Flip one or two bits of one value through its writer, rejecting any bit past its width
int flip(vpiHandle handle, const std::vector<int>& bits) {
  if (handle == nullptr) return -1;
  const int width = vpi_get(vpiSize, handle);
  for (int bit : bits) {
    if (bit < 0 || bit >= width) return -1;
  }
  auto writer = writers.find(handle);
  if (writer == writers.end() || writer->second.scope == nullptr || bits.empty() || bits.size() > 2) {
    return -1;
  }
  const int first = bits[0];
  const int second = bits.size() > 1 ? bits[1] : -1;
  const svScope previous = svSetScope(writer->second.scope);
  switch (writer->second.kind) {
    case Kind::Copy:
      upset_write_copy(first, second);
      break;
    case Kind::Word1p:
      upset_write_word_1p(writer->second.word, first, second);
      break;
    case Kind::Word1r1w:
      upset_write_word_1r1w(writer->second.word, first, second);
      break;
  }
  svSetScope(previous);
  return 0;
}

// Errors held in one array: the value each word had after its error went in
struct Held {
  std::vector<vpiHandle> words;
  std::vector<Value> injected;
  std::vector<std::vector<int>> bits;
  std::vector<bool> active;
  int width = 0;
  bool paired = false;
  bool every_write = false;
  svScope read_scope = nullptr;
  int reads = 0;
  std::mt19937 random;
};

std::vector<Held> held;

Held* held_at(int id) {
  if (id < 0 || static_cast<size_t>(id) >= held.size()) return nullptr;
  return &held[id];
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
  uint64_t hash = 1469598103934665603ull;
  for (uint32_t chunk : read(handle)) {
    hash ^= chunk;
    hash *= 1099511628211ull;
  }
  return static_cast<int64_t>(hash & 0x7FFFFFFFFFFFFFFFull);
}

// Take the words of one array for held errors, all of them or only one (word at or above 0),
// and return the number by which the other calls name them
extern "C" int upset_hold_start(const char* path, int word, int paired, int seed) {
  const int depth = upset_depth(path);
  if (depth <= 0 || word >= depth) return -1;
  Held array;
  for (int index = 0; index < depth; index++) {
    vpiHandle handle = find(path, index);
    if (handle == nullptr) return -1;
    array.words.push_back(handle);
  }
  array.width = vpi_get(vpiSize, array.words[0]);
  if (array.width < 2) return -1;
  array.injected.assign(depth, Value());
  array.bits.assign(depth, {});
  array.active.assign(depth, word < 0);
  if (word >= 0) array.active[word] = true;
  array.paired = paired != 0;
  array.random.seed(static_cast<uint32_t>(seed));
  held.push_back(std::move(array));
  return static_cast<int>(held.size()) - 1;
}

// Put an error into every held word whose value is not the one its last error left, which
// is every word at the first call and later each word that a write cleaned. A word that
// holds its value from before a single error was written back corrected, and keeps that
// value. A double error cannot be corrected, so a write of the same data brings a new pair.
// Double errors go into two adjacent bits of the first segment, so that SECDED sees two.
extern "C" int upset_hold_step(int id) {
  Held* array = held_at(id);
  if (array == nullptr) return -1;
  int count = 0;
  for (size_t index = 0; index < array->words.size(); index++) {
    if (!array->active[index]) continue;
    Value now = read(array->words[index]);
    if (!array->injected[index].empty()) {
      if (now == array->injected[index]) continue;
      Value original = array->injected[index];
      for (int bit : array->bits[index]) original[2 * (bit / 32)] ^= 1u << (bit % 32);
      if (now == original && !array->every_write && !array->paired) continue;
    }
    if (array->paired) {
      array->bits[index] = {0, 1};
    } else {
      std::uniform_int_distribution<int> draw(0, array->width - 1);
      array->bits[index] = {draw(array->random)};
    }
    flip(array->words[index], array->bits[index]);
    array->injected[index] = read(array->words[index]);
    count++;
  }

  // Count a read of the next rising edge that takes a word still holding its error
  if (array->read_scope != nullptr) {
    const svScope previous = svSetScope(array->read_scope);
    const int word = upset_read_word_1r1w();
    svSetScope(previous);
    if (word >= 0 && static_cast<size_t>(word) < array->words.size() && array->active[word] &&
        !array->injected[word].empty() && read(array->words[word]) == array->injected[word]) {
      array->reads++;
    }
  }
  return count;
}

// Count the reads that meet a held error, on a two-port array only. A read in the cycle
// that writes the same word still takes the old word, which the wrapper promises.
extern "C" int upset_hold_watch_reads(int id) {
  Held* array = held_at(id);
  if (array == nullptr) return -1;
  auto writer = writers.find(array->words[0]);
  if (writer == writers.end() || writer->second.kind != Kind::Word1r1w) return -1;
  array->read_scope = writer->second.scope;
  return array->read_scope == nullptr ? -1 : 0;
}

// Reads that met a held error so far
extern "C" int upset_hold_reads(int id) {
  Held* array = held_at(id);
  return array == nullptr ? -1 : array->reads;
}

// Put the error in again after every write, also one that stores the value the word had
// before its error. Without it such a write counts as a write-back of the corrected word.
extern "C" int upset_hold_every_write(int id) {
  Held* array = held_at(id);
  if (array == nullptr) return -1;
  array->every_write = true;
  return 0;
}

// Stop putting errors in, remove every error that no access has met and return their number
extern "C" int upset_hold_end(int id) {
  Held* array = held_at(id);
  if (array == nullptr) return -1;
  int count = 0;
  for (size_t index = 0; index < array->words.size(); index++) {
    if (!array->active[index] || array->injected[index].empty()) continue;
    if (read(array->words[index]) != array->injected[index]) continue;
    flip(array->words[index], array->bits[index]);
    count++;
  }
  array->active.assign(array->words.size(), false);
  return count;
}

// Whether one held word still holds the value its error left
extern "C" int upset_hold_intact(int id, int word) {
  Held* array = held_at(id);
  if (array == nullptr || word < 0 || static_cast<size_t>(word) >= array->words.size()) return -1;
  if (array->injected[word].empty()) return 0;
  return read(array->words[word]) == array->injected[word] ? 1 : 0;
}

// Forget every held array once a trial has ended them all
extern "C" void upset_hold_clear() { held.clear(); }

// Seed of the run. Verilator applies the last +verilator+seed+ argument, but $value$plusargs
// returns the first, and the upset targets pass the run's seed after the common one.
extern "C" int upset_run_seed() {
  const std::string prefix = "+verilator+seed+";
  s_vpi_vlog_info info;
  int seed = 0;
  if (!vpi_get_vlog_info(&info)) return 0;
  for (int index = 1; index < info.argc; index++) {
    const std::string argument = info.argv[index];
    if (argument.compare(0, prefix.size(), prefix) == 0)
      seed = std::atoi(argument.c_str() + prefix.size());
  }
  return seed;
}
