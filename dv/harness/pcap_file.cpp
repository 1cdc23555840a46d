#include "pcap_file.h"

#include <stdexcept>

namespace nt {

namespace {

constexpr uint32_t PCAP_MAGIC = 0xA1B2C3D4;
constexpr uint32_t PCAP_MAGIC_NS = 0xA1B23C4D;
constexpr uint32_t PCAP_MAGIC_SWAPPED = 0xD4C3B2A1;
constexpr uint32_t PCAP_MAGIC_NS_SWAPPED = 0x4D3CB2A1;
constexpr uint32_t LINKTYPE_ETHERNET = 1;
constexpr uint32_t SNAPLEN = 65535;

uint32_t swap32(uint32_t value) {
  return __builtin_bswap32(value);
}

}  // namespace

std::vector<std::vector<uint8_t>> read_pcap(const std::string &path) {
  FILE *file = fopen(path.c_str(), "rb");
  if (!file) throw std::runtime_error("cannot open " + path);
  uint32_t header[6];
  if (fread(header, sizeof(header), 1, file) != 1) {
    fclose(file);
    throw std::runtime_error("short pcap header in " + path);
  }
  bool swapped = header[0] == PCAP_MAGIC_SWAPPED || header[0] == PCAP_MAGIC_NS_SWAPPED;
  if (!swapped && header[0] != PCAP_MAGIC && header[0] != PCAP_MAGIC_NS) {
    fclose(file);
    throw std::runtime_error("not a pcap file: " + path);
  }
  uint32_t link = swapped ? swap32(header[5]) : header[5];
  if (link != LINKTYPE_ETHERNET) {
    fclose(file);
    throw std::runtime_error("pcap link type is not Ethernet: " + path);
  }

  std::vector<std::vector<uint8_t>> frames;
  uint32_t record[4];
  while (fread(record, sizeof(record), 1, file) == 1) {
    uint32_t captured = swapped ? swap32(record[2]) : record[2];
    uint32_t original = swapped ? swap32(record[3]) : record[3];
    if (captured != original || captured > SNAPLEN) {
      fclose(file);
      throw std::runtime_error("truncated record in " + path);
    }
    std::vector<uint8_t> frame(captured);
    if (captured && fread(frame.data(), captured, 1, file) != 1) {
      fclose(file);
      throw std::runtime_error("short record in " + path);
    }
    frames.push_back(std::move(frame));
  }
  fclose(file);
  return frames;
}

PcapWriter::~PcapWriter() {
  close();
}

bool PcapWriter::open(const std::string &path) {
  close();
  path_ = path;
  frames_ = 0;
  file_ = fopen(path.c_str(), "wb");
  if (!file_) return false;
  uint32_t header[6] = {PCAP_MAGIC_NS, 0x00040002, 0, 0, SNAPLEN, LINKTYPE_ETHERNET};
  fwrite(header, sizeof(header), 1, file_);
  return true;
}

void PcapWriter::write(const std::vector<uint8_t> &frame, uint64_t time_ns) {
  if (!file_) return;
  uint32_t record[4] = {static_cast<uint32_t>(time_ns / 1000000000u), static_cast<uint32_t>(time_ns % 1000000000u),
                        static_cast<uint32_t>(frame.size()), static_cast<uint32_t>(frame.size())};
  fwrite(record, sizeof(record), 1, file_);
  if (!frame.empty()) fwrite(frame.data(), frame.size(), 1, file_);
  frames_++;
}

void PcapWriter::close() {
  if (file_) fclose(file_);
  file_ = nullptr;
}

}  // namespace nt
