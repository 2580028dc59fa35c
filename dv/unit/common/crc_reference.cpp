// Table-driven reference of the lookup key hash

#include <cstdint>

namespace {

// Build the MSB-first byte table for one polynomial
void build_table(uint32_t poly, uint32_t table[256]) {
  for (uint32_t byte = 0; byte < 256; byte++) {
    uint32_t crc = byte << 24;
    for (int bit = 0; bit < 8; bit++) {
      crc = (crc & 0x80000000u) ? (crc << 1) ^ poly : (crc << 1);
    }
    table[byte] = crc;
  }
}

}  // namespace

extern "C" uint32_t crc_reference(uint64_t key, uint32_t poly) {
  uint32_t table[256];
  build_table(poly, table);

  // Feed the key a byte at a time, most significant first
  uint32_t crc = 0xFFFFFFFFu;
  for (int shift = 56; shift >= 0; shift -= 8) {
    uint32_t byte = static_cast<uint32_t>(key >> shift) & 0xFFu;
    crc = (crc << 8) ^ table[((crc >> 24) ^ byte) & 0xFFu];
  }
  return crc;
}
