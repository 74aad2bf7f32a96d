/* -----------------------------------------------------------------------------
 * tb_csr_dpi.c : register header values for the CSR testbench
 * -------------------------------------------------------------------------- */
#include <stdio.h>
#include <string.h>

/* Found from this file, so the build needs no include path */
#include "../../../sw/dh_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* =============================================================================
 * Register table
 * ========================================================================== */
enum hdr_access {
  HDR_RO  = 0,
  HDR_RW  = 1,
  HDR_W1C = 2,
  HDR_WO  = 3
};

struct hdr_reg {
  const char *name;
  unsigned    offset;
  unsigned    reset;
  unsigned    write_mask;
  int         access;
};

#define HDR_NUM_GLOBAL 19
#define HDR_MAX_PARTS  8
#define HDR_MAX_REGS   (HDR_NUM_GLOBAL + 4 * HDR_MAX_PARTS + 2 * DH_NUM_COUNTERS * HDR_MAX_PARTS)

static struct hdr_reg hdr_table[HDR_MAX_REGS];
static char           hdr_names[HDR_MAX_REGS][32];
static int            hdr_count;
static int            hdr_error_count;

static void hdr_add(const char *name, unsigned offset, unsigned reset, unsigned write_mask,
                    int access) {
  struct hdr_reg *reg = &hdr_table[hdr_count];
  snprintf(hdr_names[hdr_count], sizeof(hdr_names[hdr_count]), "%s", name);
  reg->name       = hdr_names[hdr_count];
  reg->offset     = offset;
  reg->reset      = reset;
  reg->write_mask = write_mask;
  reg->access     = access;
  hdr_count++;
}

/* CONFIG value for a build with the given sizes */
unsigned hdr_config(int ports, int parts, int trackers, int capacity_kib) {
  return (((unsigned)ports << DH_CONFIG_PORTS_SHIFT) & DH_CONFIG_PORTS_MASK) |
         (((unsigned)(parts - 1) << DH_CONFIG_PARTS_M1_SHIFT) & DH_CONFIG_PARTS_M1_MASK) |
         (((unsigned)(trackers / 2) << DH_CONFIG_TRK_HALF_SHIFT) & DH_CONFIG_TRK_HALF_MASK) |
         (((unsigned)(capacity_kib / 4) << DH_CONFIG_CAP_QUARTER_SHIFT) &
          DH_CONFIG_CAP_QUARTER_MASK);
}

/* Builds the table for a build with the given sizes */
static void hdr_build(int ports, int parts, int trackers, int capacity_kib) {
  unsigned port_part_mask = 0;
  unsigned weight_lo_mask = 0;
  unsigned weight_hi_mask = 0;
  char     name[32];
  int      p;
  int      n;
  int      k;

  for (p = 0; p < ports; p++) {
    port_part_mask |= DH_PORT_PART_MASK(p);
    if (DH_WRR_WEIGHT_REG(p) == DH_WRR_WEIGHT_LO) {
      weight_lo_mask |= DH_WRR_WEIGHT_MASK(p);
    } else {
      weight_hi_mask |= DH_WRR_WEIGHT_MASK(p);
    }
  }

  hdr_count = 0;
  hdr_add("ID", DH_ID, DH_ID_VALUE, 0, HDR_RO);
  hdr_add("VERSION", DH_VERSION, DH_VERSION_VALUE & DH_VERSION_MASK, 0, HDR_RO);
  hdr_add("CONFIG", DH_CONFIG, hdr_config(ports, parts, trackers, capacity_kib), 0, HDR_RO);
  hdr_add("PORT_PART", DH_PORT_PART, DH_PORT_PART_RESET, port_part_mask, HDR_RW);
  hdr_add("WRR_WEIGHT_LO", DH_WRR_WEIGHT_LO, DH_WRR_WEIGHT_LO_RESET & weight_lo_mask,
          weight_lo_mask, HDR_RW);
  hdr_add("WRR_WEIGHT_HI", DH_WRR_WEIGHT_HI, DH_WRR_WEIGHT_HI_RESET & weight_hi_mask,
          weight_hi_mask, HDR_RW);
  hdr_add("IRQ_STATUS", DH_IRQ_STATUS, DH_IRQ_STATUS_RESET, DH_IRQ_ALL, HDR_W1C);
  hdr_add("IRQ_ENABLE", DH_IRQ_ENABLE, DH_IRQ_ENABLE_RESET, DH_IRQ_ALL, HDR_RW);
  hdr_add("FLUSH_CMD", DH_FLUSH_CMD, 0, DH_FLUSH_CMD_OP_MASK | DH_FLUSH_CMD_PART_MASK, HDR_WO);
  hdr_add("FLUSH_ADDR_LO", DH_FLUSH_ADDR_LO, DH_FLUSH_ADDR_LO_RESET, DH_FLUSH_ADDR_LO_MASK,
          HDR_RW);
  hdr_add("FLUSH_ADDR_HI", DH_FLUSH_ADDR_HI, DH_FLUSH_ADDR_HI_RESET, DH_FLUSH_ADDR_HI_MASK,
          HDR_RW);
  hdr_add("FLUSH_STATUS", DH_FLUSH_STATUS, 0, 0, HDR_RO);
  hdr_add("ECC_CE_COUNT", DH_ECC_CE_COUNT, 0, 0, HDR_RO);
  hdr_add("ECC_UE_COUNT", DH_ECC_UE_COUNT, 0, 0, HDR_RO);
  hdr_add("ECC_UE_ADDR_LO", DH_ECC_UE_ADDR_LO, 0, 0, HDR_RO);
  hdr_add("ECC_UE_ADDR_HI", DH_ECC_UE_ADDR_HI, 0, 0, HDR_RO);
  hdr_add("PROTO_ERR_COUNT", DH_PROTO_ERR_COUNT, 0, 0, HDR_RO);
  hdr_add("PROTO_ERR_LOG", DH_PROTO_ERR_LOG, 0, 0, HDR_RO);
  hdr_add("DROP_COUNT", DH_DROP_COUNT, 0, 0, HDR_RO);

  for (n = 0; n < parts; n++) {
    snprintf(name, sizeof(name), "PART_WAYMASK(%d)", n);
    hdr_add(name, DH_PART_WAYMASK(n), DH_PART_WAYMASK_RESET, DH_PART_WAYMASK_MASK, HDR_RW);
    snprintf(name, sizeof(name), "PART_TRK(%d)", n);
    hdr_add(name, DH_PART_TRK(n), DH_PART_TRK_RESET(trackers),
            DH_PART_TRK_RESERVE_MASK | DH_PART_TRK_POOL_CAP_MASK, HDR_RW);
    snprintf(name, sizeof(name), "PART_EVICT(%d)", n);
    hdr_add(name, DH_PART_EVICT(n), DH_PART_EVICT_RESET,
            DH_PART_EVICT_ENTRIES_MASK | DH_PART_EVICT_PULLS_MASK, HDR_RW);
    snprintf(name, sizeof(name), "PART_POLICY(%d)", n);
    hdr_add(name, DH_PART_POLICY(n), DH_PART_POLICY_RESET,
            DH_PART_POLICY_READ_ANY | DH_PART_POLICY_WRITE_CUR, HDR_RW);
  }

  for (n = 0; n < parts; n++) {
    for (k = 0; k < (int)DH_NUM_COUNTERS; k++) {
      snprintf(name, sizeof(name), "PART_COUNTER_LO(%d,%d)", n, k);
      hdr_add(name, DH_PART_COUNTER_LO(n, k), 0, 0, HDR_RO);
      snprintf(name, sizeof(name), "PART_COUNTER_HI(%d,%d)", n, k);
      hdr_add(name, DH_PART_COUNTER_HI(n, k), 0, 0, HDR_RO);
    }
  }
}

/* =============================================================================
 * Table access
 * ========================================================================== */
int hdr_reg_count(int ports, int parts, int trackers, int capacity_kib) {
  if (ports > 8 || parts > HDR_MAX_PARTS || ports < 1 || parts < 1) {
    hdr_error_count++;
    return 0;
  }
  hdr_build(ports, parts, trackers, capacity_kib);
  return hdr_count;
}

const char *hdr_reg_name(int idx) {
  if (idx < 0 || idx >= hdr_count) {
    hdr_error_count++;
    return "?";
  }
  return hdr_table[idx].name;
}

void hdr_reg_get(int idx, unsigned *offset, unsigned *reset, unsigned *write_mask, int *access) {
  if (idx < 0 || idx >= hdr_count) {
    hdr_error_count++;
    *offset     = 0;
    *reset      = 0;
    *write_mask = 0;
    *access     = HDR_RO;
    return;
  }
  *offset     = hdr_table[idx].offset;
  *reset      = hdr_table[idx].reset;
  *write_mask = hdr_table[idx].write_mask;
  *access     = hdr_table[idx].access;
}

/* =============================================================================
 * Address and field macros
 * ========================================================================== */
unsigned hdr_part_reg(int n, int field) {
  switch (field) {
    case 0: return DH_PART_WAYMASK(n);
    case 1: return DH_PART_TRK(n);
    case 2: return DH_PART_EVICT(n);
    case 3: return DH_PART_POLICY(n);
    default: hdr_error_count++; return 0;
  }
}

unsigned hdr_counter_lo(int n, int k) { return DH_PART_COUNTER_LO(n, k); }
unsigned hdr_counter_hi(int n, int k) { return DH_PART_COUNTER_HI(n, k); }
unsigned hdr_port_part_shift(int p) { return DH_PORT_PART_SHIFT(p); }
unsigned hdr_weight_reg(int p) { return DH_WRR_WEIGHT_REG(p); }
unsigned hdr_weight_shift(int p) { return DH_WRR_WEIGHT_SHIFT(p); }
unsigned hdr_part_trk_reset(int trackers) { return DH_PART_TRK_RESET(trackers); }
unsigned hdr_flush_cmd(int op, int part) { return DH_FLUSH_CMD_VALUE(op, part); }


/* =============================================================================
 * Constants by name
 * ========================================================================== */
struct hdr_const {
  const char *name;
  unsigned    value;
};

#define HDR_CONST(x) {#x, (unsigned)(x)}

static const struct hdr_const hdr_consts[] = {
  HDR_CONST(DH_ADDR_LIMIT),
  HDR_CONST(DH_ID_VALUE),
  HDR_CONST(DH_VERSION_VALUE),
  HDR_CONST(DH_NUM_COUNTERS),
  HDR_CONST(DH_CNT_HITS),
  HDR_CONST(DH_CNT_MISSES),
  HDR_CONST(DH_CNT_SNOOPS),
  HDR_CONST(DH_CNT_EVICTIONS),
  HDR_CONST(DH_CNT_TRK_FULL),
  HDR_CONST(DH_PART_COUNTER_HI_MASK),
  HDR_CONST(DH_COUNTER_WIDTH),
  HDR_CONST(DH_IRQ_STATUS),
  HDR_CONST(DH_IRQ_ENABLE),
  HDR_CONST(DH_IRQ_ECC_UE),
  HDR_CONST(DH_IRQ_ECC_CE),
  HDR_CONST(DH_IRQ_PROTO),
  HDR_CONST(DH_IRQ_FLUSH_DONE),
  HDR_CONST(DH_IRQ_DROP),
  HDR_CONST(DH_IRQ_ALL),
  HDR_CONST(DH_CONFIG),
  HDR_CONST(DH_PORT_PART),
  HDR_CONST(DH_FLUSH_CMD),
  HDR_CONST(DH_FLUSH_ADDR_LO),
  HDR_CONST(DH_FLUSH_ADDR_HI),
  HDR_CONST(DH_FLUSH_STATUS),
  HDR_CONST(DH_FLUSH_NONE),
  HDR_CONST(DH_FLUSH_ADDR),
  HDR_CONST(DH_FLUSH_PARTITION),
  HDR_CONST(DH_FLUSH_ALL),
  HDR_CONST(DH_FLUSH_ADDR_LO_MASK),
  HDR_CONST(DH_FLUSH_ADDR_HI_MASK),
  HDR_CONST(DH_FLUSH_STATUS_BUSY),
  HDR_CONST(DH_FLUSH_STATUS_DONE),
  HDR_CONST(DH_ECC_CE_COUNT),
  HDR_CONST(DH_ECC_UE_COUNT),
  HDR_CONST(DH_ECC_UE_ADDR_LO),
  HDR_CONST(DH_ECC_UE_ADDR_HI),
  HDR_CONST(DH_ECC_UE_ADDR_LO_MASK),
  HDR_CONST(DH_ECC_UE_ADDR_HI_MASK),
  HDR_CONST(DH_ECC_UE_ADDR_HI_VALID),
  HDR_CONST(DH_PROTO_ERR_COUNT),
  HDR_CONST(DH_PROTO_ERR_LOG),
  HDR_CONST(DH_PROTO_ERR_LOG_KIND_SHIFT),
  HDR_CONST(DH_PROTO_ERR_LOG_KIND_MASK),
  HDR_CONST(DH_PROTO_ERR_LOG_CQID_SHIFT),
  HDR_CONST(DH_PROTO_ERR_LOG_CQID_MASK),
  HDR_CONST(DH_PROTO_ERR_LOG_VALID),
  HDR_CONST(DH_DROP_COUNT),
  HDR_CONST(DH_PART_WAYMASK_SHIFT),
  HDR_CONST(DH_PART_WAYMASK_MASK),
  HDR_CONST(DH_PART_TRK_RESERVE_SHIFT),
  HDR_CONST(DH_PART_TRK_RESERVE_MASK),
  HDR_CONST(DH_PART_TRK_POOL_CAP_SHIFT),
  HDR_CONST(DH_PART_TRK_POOL_CAP_MASK),
  HDR_CONST(DH_PART_EVICT_ENTRIES_SHIFT),
  HDR_CONST(DH_PART_EVICT_ENTRIES_MASK),
  HDR_CONST(DH_PART_EVICT_PULLS_SHIFT),
  HDR_CONST(DH_PART_EVICT_PULLS_MASK),
  HDR_CONST(DH_PART_POLICY_READ_ANY),
  HDR_CONST(DH_PART_POLICY_WRITE_CUR)
};

unsigned hdr_value(const char *name) {
  size_t i;
  for (i = 0; i < sizeof(hdr_consts) / sizeof(hdr_consts[0]); i++) {
    if (strcmp(hdr_consts[i].name, name) == 0) {
      return hdr_consts[i].value;
    }
  }
  fprintf(stderr, "tb_csr_dpi: no header constant %s\n", name);
  hdr_error_count++;
  return 0xDEADBEEFu;
}

int hdr_errors(void) { return hdr_error_count; }

#ifdef __cplusplus
}
#endif
