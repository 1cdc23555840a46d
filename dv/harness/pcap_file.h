#pragma once

#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

namespace nt {

std::vector<std::vector<uint8_t>> read_pcap(const std::string &path);

class PcapWriter {
 public:
  PcapWriter() = default;
  ~PcapWriter();
  PcapWriter(const PcapWriter &) = delete;
  PcapWriter &operator=(const PcapWriter &) = delete;

  bool open(const std::string &path);
  void write(const std::vector<uint8_t> &frame, uint64_t time_ns);
  void close();
  uint64_t frames() const { return frames_; }
  const std::string &path() const { return path_; }

 private:
  FILE *file_ = nullptr;
  uint64_t frames_ = 0;
  std::string path_;
};

}  // namespace nt
