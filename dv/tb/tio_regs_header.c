/* Register addresses and words built from the C register header, for the test
   that drives the block through it. */
#include "../../sw/tio_regs.h"

unsigned int tio_hdr_addr(unsigned int which, unsigned int index)
{
    switch (which) {
    case 0: return TIO_ID;
    case 1: return TIO_STATUS;
    case 2: return TIO_ERROR;
    case 3: return TIO_UNMAPPED;
    case 4: return TIO_SPLITS;
    case 5: return TIO_MAP_CMD;
    case 6: return TIO_KW01;
    case 7: return TIO_KW23;
    case 8: return TIO_KW4;
    case 9: return TIO_KCMD;
    case 10: return TIO_KSET_W01(index);
    case 11: return TIO_KSET_W23(index);
    case 12: return TIO_KSET_W4(index);
    case 13: return TIO_INTEREST(index);
    case 14: return TIO_CFG(index);
    case 15: return TIO_THRESHOLD(index);
    case 16: return TIO_CREDIT(index);
    case 17: return TIO_DROPS(index);
    case 18: return TIO_CONFLATIONS(index);
    case 19: return TIO_SUB(index);
    case 20: return TIO_RMAP(index);
    default: return 0xFFFFFFFFu;
    }
}

unsigned int tio_hdr_id_value(void)
{
    return TIO_ID_VALUE;
}

unsigned int tio_hdr_map_cmd(unsigned int map, unsigned int instr, unsigned int slot,
                             unsigned int kset)
{
    return TIO_FIELD_SET(TIO_MAP_CMD_MAP, map) | TIO_FIELD_SET(TIO_MAP_CMD_INSTR, instr) |
           TIO_FIELD_SET(TIO_MAP_CMD_SLOT, slot) | TIO_FIELD_SET(TIO_MAP_CMD_KSET, kset);
}

unsigned int tio_hdr_weights(unsigned int low, unsigned int high)
{
    return TIO_FIELD_SET(TIO_KW01_W0, low) | TIO_FIELD_SET(TIO_KW01_W1, high);
}

unsigned int tio_hdr_cfg(unsigned int j, unsigned int prio)
{
    return TIO_FIELD_SET(TIO_CFG_J, j) | TIO_FIELD_SET(TIO_CFG_PRIO, prio);
}

unsigned int tio_hdr_status_busy(unsigned int status)
{
    return TIO_FIELD_GET(TIO_STATUS_MAP_BUSY, status);
}

unsigned int tio_hdr_rmap_field(unsigned int field, unsigned int word)
{
    switch (field) {
    case 0: return TIO_FIELD_GET(TIO_RMAP_INSTR, word);
    case 1: return TIO_FIELD_GET(TIO_RMAP_KSET, word);
    default: return TIO_FIELD_GET(TIO_RMAP_VALID, word);
    }
}
