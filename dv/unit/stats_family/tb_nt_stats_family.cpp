#include "../../../include/nt_regs.h"

// keys as tb_nt_stats_family.sv numbers them
enum HeaderKey {
  KEY_FAMILY_SELECT,
  KEY_FAMILY_COUNT_LO,
  KEY_FAMILY_COUNT_HI,
  KEY_FAMILY_COUNTERS,
  KEY_FAMILY_SELECT_MAKE,
  KEY_FAMILY_ID,
  KEY_FILTER_COUNT,
  KEY_FRER_COUNT,
  KEY_COUNTER_LO,
  KEY_COUNTER_HI,
  KEY_CNT_PER_PORT,
  KEY_HOST_PORT,
  KEY_CNT_ID
};

static const unsigned kFamilyIds[] = {NT_FAMILY_FILTER, NT_FAMILY_METER, NT_FAMILY_RECOVERY,
                                      NT_FAMILY_SEQGEN};

static const unsigned kPortCounters[] = {
    NT_CNT_RX_FRAMES,       NT_CNT_RX_BYTES,       NT_CNT_RX_FCS_ERR,   NT_CNT_RX_RUNT,
    NT_CNT_RX_OVERSIZE,     NT_CNT_RX_CODE_ERR,    NT_CNT_RX_PREAMBLE,  NT_CNT_TX_FRAMES,
    NT_CNT_TX_BYTES,        NT_CNT_TX_UNDERRUN,    NT_CNT_DROP_VLAN,    NT_CNT_DROP_NO_BUFFER,
    NT_CNT_DROP_ADMISSION,  NT_CNT_DROP_NO_DEST,   NT_CNT_DROP_LINK,    NT_CNT_HOST_TRAP,
    NT_CNT_DROP_FILTER,     NT_CNT_DROP_GATE,      NT_CNT_DROP_METER,   NT_CNT_DROP_FRER,
    NT_CNT_MM_ASSEMBLY_ERR, NT_CNT_MM_SMD_ERR,     NT_CNT_MM_ASSEMBLY_OK, NT_CNT_MM_FRAG_RX,
    NT_CNT_MM_FRAG_TX,      NT_CNT_MM_HOLD,        NT_CNT_TX_OVERRUN};

extern "C" unsigned int tb_header_value(int key, int arg) {
  unsigned n = static_cast<unsigned>(arg);
  switch (key) {
    case KEY_FAMILY_SELECT: return NT_FAMILY_SELECT;
    case KEY_FAMILY_COUNT_LO: return NT_FAMILY_COUNT_LO(n);
    case KEY_FAMILY_COUNT_HI: return NT_FAMILY_COUNT_HI(n);
    case KEY_FAMILY_COUNTERS: return NT_FAMILY_COUNTERS;
    case KEY_FAMILY_SELECT_MAKE:
      return NT_FAMILY_SELECT_MAKE(kFamilyIds[(n >> 16) % 4u], n & 0xFFFFu);
    case KEY_FAMILY_ID: return kFamilyIds[n % 4u];
    case KEY_FILTER_COUNT: return NT_FILTER_COUNT;
    case KEY_FRER_COUNT: return NT_FRER_COUNT;
    case KEY_COUNTER_LO: return NT_COUNTER_LO(n / NT_CNT_PER_PORT, n % NT_CNT_PER_PORT);
    case KEY_COUNTER_HI: return NT_COUNTER_HI(n / NT_CNT_PER_PORT, n % NT_CNT_PER_PORT);
    case KEY_CNT_PER_PORT: return NT_CNT_PER_PORT;
    case KEY_HOST_PORT: return NT_HOST_PORT;
    case KEY_CNT_ID:
      return n < sizeof kPortCounters / sizeof kPortCounters[0] ? kPortCounters[n] : ~0u;
    default: return ~0u;
  }
}
