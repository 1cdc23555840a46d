#include "top_recovery.h"

#include <array>

#include "nt_model_stream.h"

namespace nt {

namespace {

constexpr uint32_t ENABLE_BIT = 1u << 31;

}  // namespace

void write_recovery(Bench &bench, uint32_t function, bool match, int history, bool take_no_sequence) {
  std::array<uint32_t, 8> data{};
  data[0] = (match ? 1u : 0) | (take_no_sequence ? 2u : 0) | static_cast<uint32_t>(history) << 8 | 2u << 16;
  bench.table(TABLE_RECOVERY, OP_WRITE, function, data);
}

void read_recovery(Bench &bench, uint32_t function, bool individual) {
  std::array<uint32_t, 8> data{};
  data[7] = individual ? 1 : 0;
  bench.table(TABLE_RECOVERY, OP_READ, function, data);
}

void recovery_stream(Bench &bench, uint64_t destination, int listener, uint32_t handle, const HandleRecord &record) {
  bench.add_static(destination, 1, 1u << listener);
  std::array<uint32_t, 8> key{};
  key[0] = static_cast<uint32_t>(destination);
  key[1] = static_cast<uint32_t>(destination >> 32 & 0xFFFF) | 1u << 16;
  bench.write(reg::ID_KEY_CTRL, KEY_NULL);
  bench.write(reg::ID_KEY_PORTS, 0);
  bench.write(reg::ID_KEY_HANDLE, handle);
  bench.table(TABLE_STREAM, OP_ADD, 0, key);
  std::array<uint32_t, 8> words{};
  words[0] = record.filter;
  words[2] = record.individual | (record.individual_valid ? ENABLE_BIT : 0);
  words[3] = record.recovery | (record.recovery_valid ? ENABLE_BIT : 0);
  bench.table(TABLE_STREAM, OP_WRITE, HANDLE_RECORD_BASE + handle, words);
}

}  // namespace nt
