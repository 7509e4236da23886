// Pcap file reader
#ifndef KN_PCAP_H
#define KN_PCAP_H

#include <cstdint>
#include <string>
#include <vector>

namespace kn {

struct PcapRecord {
  uint64_t timestamp_ns = 0;
  std::vector<uint8_t> data;
};

// Read a little-endian pcap file with microsecond or nanosecond stamps.
// Returns false and fills error when the file cannot be used.
bool read_pcap(const std::string &path, std::vector<PcapRecord> &records, std::string &error);

struct CaseExpectation {
  std::string name;
  unsigned length = 0;
  unsigned code = 0;
  unsigned packet_class = 0;
  int vlans = -1;
  int l3 = -1;
  int l4 = -1;
  int protocol = -1;
  int src_port = -1;
  int dst_port = -1;
  int key_type = -1;
  int sum_end = -1;
};

// Read the manifest written beside each generated pcap.
bool read_manifest(const std::string &path, std::vector<CaseExpectation> &cases,
                   std::string &error);

}  // namespace kn

#endif
