// Pcap file reader
#include "kn_pcap.h"

#include <cstdio>
#include <fstream>
#include <sstream>

namespace kn {

namespace {

constexpr uint32_t kMagicMicro = 0xA1B2C3D4u;
constexpr uint32_t kMagicNano = 0xA1B23C4Du;
constexpr uint32_t kLinkEthernet = 1;
constexpr uint32_t kMaxRecord = 65535;

uint32_t le32(const uint8_t *bytes) {
  return uint32_t(bytes[0]) | uint32_t(bytes[1]) << 8 | uint32_t(bytes[2]) << 16 |
         uint32_t(bytes[3]) << 24;
}

int field(const std::string &text) { return text == "-" ? -1 : std::stoi(text); }

}  // namespace

bool read_pcap(const std::string &path, std::vector<PcapRecord> &records, std::string &error) {
  std::ifstream file(path, std::ios::binary);
  if (!file) {
    error = "cannot open " + path;
    return false;
  }

  // Check the global header
  uint8_t header[24];
  if (!file.read(reinterpret_cast<char *>(header), sizeof(header))) {
    error = path + ": short global header";
    return false;
  }
  const uint32_t magic = le32(header);
  if (magic != kMagicMicro && magic != kMagicNano) {
    error = path + ": not a little-endian pcap file";
    return false;
  }
  if (le32(header + 20) != kLinkEthernet) {
    error = path + ": link type is not Ethernet";
    return false;
  }
  const uint64_t fraction_ns = magic == kMagicNano ? 1 : 1000;

  // Read records until the end of the file
  uint8_t record[16];
  while (file.read(reinterpret_cast<char *>(record), sizeof(record))) {
    const uint32_t captured = le32(record + 8);
    const uint32_t original = le32(record + 12);
    if (captured > kMaxRecord || captured != original) {
      error = path + ": record " + std::to_string(records.size()) + " is cut or too long";
      return false;
    }
    PcapRecord entry;
    entry.timestamp_ns = uint64_t(le32(record)) * 1000000000ull + le32(record + 4) * fraction_ns;
    entry.data.resize(captured);
    if (!file.read(reinterpret_cast<char *>(entry.data.data()), captured)) {
      error = path + ": record " + std::to_string(records.size()) + " ends early";
      return false;
    }
    records.push_back(std::move(entry));
  }
  return true;
}

bool read_manifest(const std::string &path, std::vector<CaseExpectation> &cases,
                   std::string &error) {
  std::ifstream file(path);
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    CaseExpectation entry;
    std::string vlans, l3, l4, protocol, src_port, dst_port;
    if (!(fields >> entry.name >> entry.length >> entry.code >> entry.packet_class >> vlans >>
          l3 >> l4 >> protocol >> src_port >> dst_port)) {
      error = path + ": bad line: " + line;
      return false;
    }
    entry.vlans = field(vlans);
    entry.l3 = field(l3);
    entry.l4 = field(l4);
    entry.protocol = field(protocol);
    entry.src_port = field(src_port);
    entry.dst_port = field(dst_port);

    // Read the key type and frame sum end where the manifest has them
    std::string key_type, sum_end;
    if (fields >> key_type >> sum_end) {
      entry.key_type = field(key_type);
      entry.sum_end = field(sum_end);
    }
    cases.push_back(entry);
  }
  return true;
}

}  // namespace kn
