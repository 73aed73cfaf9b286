#include <stdio.h>
#include <string.h>

#include "../../model/dkt_model.h"

#ifdef __cplusplus
extern "C" {
#endif

int dkt_regs_count(void);
const char *dkt_regs_name(int index);
int dkt_regs_value(int index);

#ifdef __cplusplus
}
#endif

#define SATP_SV39 (8ull << 60)
#define ROOT_TABLE 0x80000000ull
#define MIDDLE_TABLE 0x80001000ull
#define LEAF_TABLE 0x80002000ull
#define LEAF_PPN 0x90000ull
#define MAX_VALUES 64

struct model_value {
  const char *name;
  int value;
};

static struct model_value values[MAX_VALUES];
static int value_count;
static int errors;
static int compared;

static void add(const char *name, int value) {
  if (value_count == MAX_VALUES) {
    printf("ERROR: regs_model.c holds at most %d model values\n", MAX_VALUES);
    errors++;
    return;
  }
  values[value_count].name = name;
  values[value_count].value = value;
  value_count++;
}

// response permissions of a single-stage Sv39 leaf at page index, through tables written by hand
static int leaf_perm(int index, uint64_t flags, int access, bool priv_s) {
  dkt_request req;
  dkt_response resp;

  dkt_model_poke(LEAF_TABLE + 8u * (uint64_t)index, ((LEAF_PPN + (uint64_t)index) << PTE_PPN_SHIFT) | flags);
  memset(&req, 0, sizeof(req));
  req.op = OP_TRANSLATE;
  req.rs1 = (uint64_t)index << 12;
  req.access = access;
  req.priv_s = priv_s;
  req.satp = SATP_SV39 | (ROOT_TABLE >> 12);
  dkt_model_translate(&req, dkt_model_version(), &resp);
  if (resp.status != RESP_OK) {
    printf("ERROR: the reference model does not translate the leaf with flags 0x%llx (status %d)\n",
           (unsigned long long)flags, resp.status);
    errors++;
  }
  return resp.perm;
}

// a mask that names exactly one bit
static int one_bit(const char *name, int mask) {
  if (mask == 0 || (mask & (mask - 1)) != 0) {
    printf("ERROR: the reference model gives 0x%x for %s, not one bit\n", mask, name);
    errors++;
  }
  return mask;
}

static void model_values(void) {
  int read_only;

  add("OP_TRANSLATE", OP_TRANSLATE);
  add("OP_SFENCE_VMA", OP_SFENCE_VMA);
  add("OP_HFENCE_VVMA", OP_HFENCE_VVMA);
  add("OP_HFENCE_GVMA", OP_HFENCE_GVMA);
  add("ACC_LOAD", ACC_LOAD);
  add("ACC_STORE", ACC_STORE);
  add("ACC_EXEC", ACC_EXEC);
  add("MODE_BARE", MODE_BARE);
  add("MODE_SV39", MODE_SV39);
  add("MODE_SV48", MODE_SV48);
  add("MODE_SV39X4", MODE_SV39);
  add("MODE_SV48X4", MODE_SV48);
  add("RESP_OK", RESP_OK);
  add("RESP_PAGE_FAULT", RESP_PAGE_FAULT);
  add("RESP_GUEST_PAGE_FAULT", RESP_GUEST_PAGE_FAULT);
  add("RESP_ACCESS_FAULT", RESP_ACCESS_FAULT);
  add("SIZE_4K", SIZE_4K);
  add("SIZE_64K", SIZE_64K);
  add("SIZE_2M", SIZE_2M);
  add("SIZE_1G", SIZE_1G);

  // exception codes as the model reports them
  add("EXC_INST_ACCESS", dkt_model_cause(RESP_ACCESS_FAULT, ACC_EXEC, false));
  add("EXC_LOAD_ACCESS", dkt_model_cause(RESP_ACCESS_FAULT, ACC_LOAD, false));
  add("EXC_STORE_ACCESS", dkt_model_cause(RESP_ACCESS_FAULT, ACC_STORE, false));
  add("EXC_INST_PAGE", dkt_model_cause(RESP_PAGE_FAULT, ACC_EXEC, false));
  add("EXC_LOAD_PAGE", dkt_model_cause(RESP_PAGE_FAULT, ACC_LOAD, false));
  add("EXC_STORE_PAGE", dkt_model_cause(RESP_PAGE_FAULT, ACC_STORE, false));
  add("EXC_INST_GUEST_PAGE", dkt_model_cause(RESP_GUEST_PAGE_FAULT, ACC_EXEC, false));
  add("EXC_LOAD_GUEST_PAGE", dkt_model_cause(RESP_GUEST_PAGE_FAULT, ACC_LOAD, false));
  add("EXC_STORE_GUEST_PAGE", dkt_model_cause(RESP_GUEST_PAGE_FAULT, ACC_STORE, false));

  // permission bits of translations through leaves that differ in one permission
  dkt_model_init(1, 0, 0);
  dkt_model_poke(ROOT_TABLE, ((MIDDLE_TABLE >> 12) << PTE_PPN_SHIFT) | PTE_V);
  dkt_model_poke(MIDDLE_TABLE, ((LEAF_TABLE >> 12) << PTE_PPN_SHIFT) | PTE_V);
  read_only = leaf_perm(1, PTE_V | PTE_R | PTE_A, ACC_LOAD, true);
  add("PERM_R", one_bit("PERM_R", read_only));
  add("PERM_W", one_bit("PERM_W", leaf_perm(2, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D, ACC_STORE, true) & ~read_only));
  add("PERM_X", one_bit("PERM_X", leaf_perm(3, PTE_V | PTE_X | PTE_A, ACC_EXEC, true)));
  add("PERM_U", one_bit("PERM_U", leaf_perm(4, PTE_V | PTE_R | PTE_U | PTE_A, ACC_LOAD, false) & ~read_only));
}

// shootdown link and strap layouts are defined by the block alone, so the model has none
static bool layout_value(const char *name) {
  static const char *const prefixes[] = {"FLIT_", "MSG_", "CREDIT_", "SDN_", "STRAP_"};
  for (unsigned k = 0; k < sizeof prefixes / sizeof prefixes[0]; k++)
    if (strncmp(name, prefixes[k], strlen(prefixes[k])) == 0) return true;
  return false;
}

#ifdef __cplusplus
extern "C" {
#endif

// every header value that is not a link or strap layout against the reference model
int dkt_regs_model_check(void) {
  errors = 0;
  compared = 0;
  value_count = 0;
  model_values();
  for (int index = 0; index < dkt_regs_count(); index++) {
    const char *name = dkt_regs_name(index);
    int found = -1;
    if (layout_value(name)) continue;
    for (int k = 0; k < value_count; k++)
      if (strcmp(values[k].name, name) == 0) found = k;
    if (found < 0) {
      printf("ERROR: DKT_%s has no counterpart in the reference model\n", name);
      errors++;
    } else if (values[found].value != dkt_regs_value(index)) {
      printf("ERROR: DKT_%s is %d in the header and %d in the reference model\n", name, dkt_regs_value(index),
             values[found].value);
      errors++;
    } else {
      compared++;
    }
  }
  fflush(stdout);
  return errors;
}

int dkt_regs_model_compared(void) { return compared; }

#ifdef __cplusplus
}
#endif
