#include <stdio.h>
#include <string.h>

#include "dkt_model.h"

static int failures;
static int checks;

#define CHECK(cond)                                                   \
  do {                                                                \
    checks++;                                                         \
    if (!(cond)) {                                                    \
      failures++;                                                     \
      printf("ERROR %s:%d: %s\n", __FILE__, __LINE__, #cond);         \
    }                                                                 \
  } while (0)

#define SV39 (8ull << 60)
#define SV48 (9ull << 60)
#define LEAF_RWXAD (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define G_LEAF (PTE_V | PTE_R | PTE_W | PTE_X | PTE_U | PTE_A | PTE_D)

static dkt_request request(bool virt, uint64_t satp, uint64_t hgatp, uint64_t va, int access) {
  dkt_request req;
  memset(&req, 0, sizeof(req));
  req.op = OP_TRANSLATE;
  req.virt = virt;
  req.satp = satp;
  req.hgatp = hgatp;
  req.rs1 = va;
  req.access = access;
  req.priv_s = true;
  return req;
}

static dkt_response run(const dkt_request *req) {
  dkt_response resp;
  dkt_model_translate(req, dkt_model_version(), &resp);
  return resp;
}

static dkt_request space_request(int space, uint64_t va, int access) {
  dkt_request req = request(false, 0, 0, va, access);
  dkt_model_context(space, &req.virt, &req.satp, &req.hgatp);
  return req;
}

static void test_identity(void) {
  dkt_model_init(1, 0, 0);
  dkt_request req = request(false, 0, 0, 0x00fedcba98765432ull, ACC_STORE);
  dkt_response resp = run(&req);
  CHECK(resp.status == RESP_OK && resp.ppn == 0xfedcba98765ull && resp.size == SIZE_4K && resp.perm == 0xf);
  CHECK(resp.pbmt == 0 && resp.refs == 0);

  req.rs1 = 0x0100000000001000ull;
  resp = run(&req);
  CHECK(resp.status == RESP_ACCESS_FAULT && resp.cause == 7 && resp.ppn == 0 && resp.perm == 0);

  // v=1 with both stages bare, hgatp vmid alone does not enable the g stage
  req = request(true, 0, 0x0000123000000000ull, 0x123456789ull, ACC_EXEC);
  resp = run(&req);
  CHECK(resp.status == RESP_OK && resp.ppn == 0x123456ull);
  req.rs1 = 0xff00000000000000ull;
  resp = run(&req);
  CHECK(resp.status == RESP_ACCESS_FAULT && resp.cause == 1);
}

// sv39 tables written word by word
static void test_sv39_by_hand(void) {
  dkt_model_init(2, 0, 0);
  dkt_model_poke(0x80000008ull, 0x20000401ull);
  dkt_model_poke(0x80001010ull, 0x20000801ull);
  dkt_model_poke(0x80002018ull, 0x048d14cfull);
  dkt_model_poke(0x80001028ull, 0x00100053ull);
  uint64_t satp = SV39 | (5ull << 44) | 0x80000ull;

  dkt_request req = request(false, satp, 0, 0x40403456ull, ACC_STORE);
  dkt_response resp = run(&req);
  CHECK(resp.status == RESP_OK && resp.ppn == 0x12345ull && resp.size == SIZE_4K && resp.perm == 0xe);
  CHECK(resp.refs == 3 && resp.gpa == 0 && !resp.implicit_access);

  // 2M user leaf, S access needs SUM
  req = request(false, satp, 0, 0x40a12345ull, ACC_LOAD);
  resp = run(&req);
  CHECK(resp.status == RESP_PAGE_FAULT && resp.cause == 13 && resp.refs == 2);
  req.sum = true;
  resp = run(&req);
  CHECK(resp.status == RESP_OK && resp.ppn == 0x412ull && resp.size == SIZE_2M && resp.perm == 0x9);
  req.priv_s = false;
  req.sum = false;
  resp = run(&req);
  CHECK(resp.status == RESP_OK && resp.ppn == 0x412ull);
  req.access = ACC_STORE;
  resp = run(&req);
  CHECK(resp.status == RESP_PAGE_FAULT && resp.cause == 15);

  // unmapped vpn0 reads a zero pte
  req = request(false, satp, 0, 0x40404000ull, ACC_EXEC);
  resp = run(&req);
  CHECK(resp.status == RESP_PAGE_FAULT && resp.cause == 12 && resp.refs == 3);

  // bit 39 differs from bit 38
  req = request(false, satp, 0, 0x8040403456ull, ACC_LOAD);
  resp = run(&req);
  CHECK(resp.status == RESP_PAGE_FAULT && resp.cause == 13 && resp.refs == 0);

  // read error on the root pte
  dkt_model_set_error(0x80000008ull, AXI_SLVERR);
  req = request(false, satp, 0, 0x40403456ull, ACC_LOAD);
  resp = run(&req);
  CHECK(resp.status == RESP_ACCESS_FAULT && resp.cause == 5 && resp.refs == 1);
  uint64_t data;
  CHECK(dkt_model_read(0x80000008ull, &data) == AXI_SLVERR);
  CHECK(dkt_model_read(0x80001010ull, &data) == AXI_OKAY && data == 0x20000801ull);
}

// sv39 over sv39x4 written word by word
static void test_nested_by_hand(void) {
  dkt_model_init(3, 0, 0);
  dkt_model_poke(0x90000000ull, (0x90004ull << 10) | PTE_V);
  dkt_model_poke(0x90004000ull, (0x90005ull << 10) | PTE_V);
  for (uint64_t i = 1; i <= 3; i++) dkt_model_poke(0x90005000ull + i * 8, ((0xa0000ull + i) << 10) | 0xd7);
  dkt_model_poke(0x90005028ull, (0xb0005ull << 10) | 0xdf);
  dkt_model_poke(0xa0001008ull, 0x801ull);
  dkt_model_poke(0xa0002010ull, 0xc01ull);
  dkt_model_poke(0xa0003018ull, 0x14c7ull);
  uint64_t vsatp = SV39 | (7ull << 44) | 0x1ull;
  uint64_t hgatp = SV39 | (17ull << 44) | 0x90000ull;

  dkt_request req = request(true, vsatp, hgatp, 0x40403456ull, ACC_LOAD);
  dkt_response resp = run(&req);
  CHECK(resp.status == RESP_OK && resp.ppn == 0xb0005ull && resp.size == SIZE_4K && resp.perm == 0xc);
  CHECK(resp.refs == 15);

  // same request with v=0 ignores hgatp and walks vsatp as satp
  req.virt = false;
  resp = run(&req);
  CHECK(resp.status == RESP_PAGE_FAULT && resp.refs == 1);

  // the vs leaf is not executable, so a vs page fault comes before any g check
  req = request(true, vsatp, hgatp, 0x40403456ull, ACC_EXEC);
  resp = run(&req);
  CHECK(resp.status == RESP_PAGE_FAULT && resp.cause == 12 && resp.refs == 12);

  // g leaf of the vs level-1 table made execute-only
  dkt_model_poke(0x90005010ull, (0xa0002ull << 10) | 0x59);
  req = request(true, vsatp, hgatp, 0x40403456ull, ACC_STORE);
  resp = run(&req);
  CHECK(resp.status == RESP_GUEST_PAGE_FAULT && resp.cause == 23 && resp.gpa == 0x2010ull);
  CHECK(resp.implicit_access && resp.refs == 7 && resp.ppn == 0);

  // sstatus.mxr does not make it readable for the implicit access
  req.mxr = true;
  resp = run(&req);
  CHECK(resp.status == RESP_GUEST_PAGE_FAULT && resp.implicit_access);
  dkt_model_poke(0x90005010ull, (0xa0002ull << 10) | 0xd7);

  // final g leaf without write permission
  dkt_model_poke(0x90005028ull, (0xb0005ull << 10) | 0xdb);
  req = request(true, vsatp, hgatp, 0x40403456ull, ACC_STORE);
  resp = run(&req);
  CHECK(resp.status == RESP_GUEST_PAGE_FAULT && resp.cause == 23 && resp.gpa == 0x5456ull);
  CHECK(!resp.implicit_access && resp.refs == 15);

  // vs bare with the g stage active takes rs1 as the gpa
  req = request(true, 0, hgatp, 0x5abcull, ACC_LOAD);
  resp = run(&req);
  CHECK(resp.status == RESP_OK && resp.ppn == 0xb0005ull && resp.perm == 0xb && resp.refs == 3);
  req.rs1 = (1ull << 41) | 0x5abcull;
  resp = run(&req);
  CHECK(resp.status == RESP_GUEST_PAGE_FAULT && resp.gpa == req.rs1 && resp.refs == 0 && resp.cause == 21);
}

static int make_vm(int g_mode, int vs_mode, uint32_t vmid, uint32_t asid, int pool) {
  int g = dkt_model_space(SPACE_G, g_mode, -1, vmid);
  int vs = dkt_model_space(SPACE_VS, vs_mode, g, asid);
  dkt_model_set_pool(vs, pool);
  return vs;
}

static void test_reference_counts(void) {
  static const struct {
    int g_mode, vs_mode, refs;
  } cases[] = {
      {MODE_SV48, MODE_SV48, 24}, {MODE_SV39, MODE_SV39, 15}, {MODE_SV39, MODE_SV48, 19},
      {MODE_SV48, MODE_SV39, 19}, {MODE_BARE, MODE_SV48, 4},  {MODE_BARE, MODE_SV39, 3},
  };
  for (unsigned i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
    dkt_model_init(10 + i, 0, 0);
    int vs = make_vm(cases[i].g_mode, cases[i].vs_mode, 3 + i, 9, SIZE_4K);
    uint64_t va = dkt_model_map_random(vs, SIZE_4K, LEAF_RWXAD);
    CHECK(va != ~0ull);
    CHECK(dkt_model_cover(vs, va, SIZE_4K, G_LEAF) >= 0);
    dkt_request req = space_request(vs, va | 0x123, ACC_LOAD);
    dkt_response resp = run(&req);
    CHECK(resp.status == RESP_OK && resp.refs == cases[i].refs);
    if (resp.refs != cases[i].refs) printf("  case %u: %d references\n", i, resp.refs);
  }

  // a 1G pool leaf shortens every implicit walk
  dkt_model_init(20, 0, 0);
  int vs = make_vm(MODE_SV48, MODE_SV48, 4, 1, SIZE_1G);
  uint64_t va = dkt_model_map_random(vs, SIZE_4K, LEAF_RWXAD);
  dkt_model_cover(vs, va, SIZE_4K, G_LEAF);
  dkt_request req = space_request(vs, va, ACC_LOAD);
  dkt_response resp = run(&req);
  CHECK(resp.status == RESP_OK && resp.refs == 4 * (2 + 1) + 4);
}

static void test_sizes(void) {
  static const int expect[5][5] = {
      {SIZE_4K, SIZE_4K, SIZE_4K, SIZE_4K, SIZE_4K},    {SIZE_4K, SIZE_64K, SIZE_64K, SIZE_64K, SIZE_64K},
      {SIZE_4K, SIZE_64K, SIZE_2M, SIZE_2M, SIZE_2M},   {SIZE_4K, SIZE_64K, SIZE_2M, SIZE_1G, SIZE_1G},
      {SIZE_4K, SIZE_64K, SIZE_2M, SIZE_1G, SIZE_1G},
  };
  dkt_model_init(30, 0, 0);
  uint32_t asid = 1;
  for (int vs_size = SIZE_4K; vs_size <= SIZE_512G; vs_size++)
    for (int g_size = SIZE_4K; g_size <= SIZE_512G; g_size++) {
      int vs = make_vm(MODE_SV48, MODE_SV48, 100 + asid, asid, SIZE_4K);
      asid++;
      uint64_t va = dkt_model_map_random(vs, vs_size, LEAF_RWXAD | PTE_U);
      CHECK(va != ~0ull);
      uint64_t probe = va + (vs_size >= SIZE_2M ? 0x12345000ull & ((1ull << 21) - 1) : 0) + 0x678;
      CHECK(dkt_model_cover(vs, probe, g_size, G_LEAF) == 0);
      CHECK(dkt_model_leaf_level(vs, probe) == (vs_size == SIZE_512G ? 3 : vs_size == SIZE_1G ? 2 : vs_size == SIZE_2M ? 1 : 0));
      dkt_request req = space_request(vs, probe, ACC_STORE);
      req.sum = true;
      dkt_response resp = run(&req);
      CHECK(resp.status == RESP_OK && resp.size == expect[vs_size][g_size] && resp.perm == 0xf);
      if (resp.status != RESP_OK || resp.size != expect[vs_size][g_size])
        printf("  vs size %d over g size %d: status %d size %d\n", vs_size, g_size, resp.status, resp.size);
    }

  // host sv48 512G leaf reports 1G, pa keeps the offset bits below 512G
  dkt_model_init(31, 0, 0);
  int host = dkt_model_space(SPACE_HOST, MODE_SV48, -1, 3);
  CHECK(dkt_model_map(host, 0xffff808000000000ull, 0x0000c00000000000ull, SIZE_512G, LEAF_RWXAD) == 0);
  dkt_request req = space_request(host, 0xffff8080fedcb123ull, ACC_EXEC);
  dkt_response resp = run(&req);
  CHECK(resp.status == RESP_OK && resp.size == SIZE_1G && resp.ppn == (0x0000c000fedcb000ull >> 12));
  CHECK(resp.refs == 1);

  // 64K napot keeps the va bits 15:12
  CHECK(dkt_model_map(host, 0x12340000ull, 0x5670000ull, SIZE_64K, LEAF_RWXAD) == 0);
  req = space_request(host, 0x1234b678ull, ACC_LOAD);
  resp = run(&req);
  CHECK(resp.status == RESP_OK && resp.size == SIZE_64K && resp.ppn == 0x567bull && resp.refs == 4);
  uint64_t pte = dkt_model_peek(dkt_model_pte_addr(host, 0x1234b678ull, 0));
  CHECK((pte & PTE_N) && ((pte >> 10) & 0xf) == 0x8);
}

// one malformed pte at a time, at every place a walk can meet it
typedef struct {
  const char *name;
  uint64_t set;
  uint64_t clear;
} corruption_t;

static void test_malformed(void) {
  static const corruption_t leaf_cases[] = {
      {"v clear", 0, PTE_V},
      {"w without r", PTE_W, PTE_R | PTE_X},
      {"reserved bit 54", 1ull << 54, 0},
      {"reserved bit 60", 1ull << 60, 0},
      {"pbmt 3", 3ull << 61, 0},
      {"a clear", 0, PTE_A},
      {"n on 4K leaf with ppn 0", PTE_N, 0xfull << 10},
  };
  static const corruption_t pointer_cases[] = {
      {"pbmt on pointer", 1ull << 61, 0}, {"n on pointer", PTE_N, 0}, {"d on pointer", PTE_D, 0},
      {"a on pointer", PTE_A, 0},         {"u on pointer", PTE_U, 0}, {"w on pointer", PTE_W, 0},
  };
  for (int stage = 0; stage < 3; stage++) {
    // stage 0 vs tables, stage 1 final g leaf, stage 2 g leaf of a vs table
    for (unsigned i = 0; i < sizeof(leaf_cases) / sizeof(leaf_cases[0]) + sizeof(pointer_cases) / sizeof(pointer_cases[0]); i++) {
      bool pointer = i >= sizeof(leaf_cases) / sizeof(leaf_cases[0]);
      const corruption_t *c = pointer ? &pointer_cases[i - sizeof(leaf_cases) / sizeof(leaf_cases[0])] : &leaf_cases[i];
      dkt_model_init(40 + i, 0, 0);
      int vs = make_vm(MODE_SV39, MODE_SV39, 5, 6, SIZE_4K);
      int g = 0;
      uint64_t va = dkt_model_map_random(vs, SIZE_4K, LEAF_RWXAD);
      dkt_model_cover(vs, va, SIZE_4K, G_LEAF);
      dkt_request req = space_request(vs, va | 0x10, ACC_LOAD);
      dkt_response good = run(&req);
      CHECK(good.status == RESP_OK);

      uint64_t addr, gpa = 0;
      if (stage == 0) {
        addr = dkt_model_pte_addr(vs, va, pointer ? 1 : 0);
      } else if (stage == 1) {
        gpa = ((dkt_model_peek(dkt_model_pte_addr(vs, va, 0)) >> 10) << 12) | ((va | 0x10) & 0xfff);
        addr = dkt_model_pte_addr(g, gpa, pointer ? 1 : 0);
      } else {
        gpa = dkt_model_table_gpa(vs, va, pointer ? 2 : 1);
        addr = dkt_model_pte_addr(g, gpa, pointer ? 1 : 0);
      }
      CHECK(addr != ~0ull);
      uint64_t pte = dkt_model_peek(addr);
      dkt_model_poke(addr, (pte & ~c->clear) | c->set);
      dkt_response resp = run(&req);
      int status = stage == 0 ? RESP_PAGE_FAULT : RESP_GUEST_PAGE_FAULT;
      CHECK(resp.status == status && resp.gpa == gpa && resp.implicit_access == (stage == 2));
      if (resp.status != status || resp.gpa != gpa)
        printf("  %s at stage %d: status %d gpa %llx\n", c->name, stage, resp.status, (unsigned long long)resp.gpa);
    }
  }

  // level-specific cases on host tables
  dkt_model_init(60, 0, 0);
  int host = dkt_model_space(SPACE_HOST, MODE_SV39, -1, 1);
  uint64_t va2m = dkt_model_map_random(host, SIZE_2M, LEAF_RWXAD);
  uint64_t va4k = dkt_model_map_random(host, SIZE_4K, LEAF_RWXAD);
  uint64_t va64k = dkt_model_map_random(host, SIZE_64K, LEAF_RWXAD);
  dkt_request req = space_request(host, va2m, ACC_LOAD);
  uint64_t addr = dkt_model_pte_addr(host, va2m, 1);
  uint64_t pte = dkt_model_peek(addr);
  dkt_model_poke(addr, pte | (1ull << 10));
  CHECK(run(&req).status == RESP_PAGE_FAULT);
  dkt_model_poke(addr, pte | PTE_N);
  CHECK(run(&req).status == RESP_PAGE_FAULT);
  dkt_model_poke(addr, pte);
  CHECK(run(&req).status == RESP_OK);

  req = space_request(host, va4k, ACC_LOAD);
  addr = dkt_model_pte_addr(host, va4k, 0);
  pte = dkt_model_peek(addr);
  dkt_model_poke(addr, pte & ~(PTE_R | PTE_W | PTE_X | PTE_A | PTE_D));
  CHECK(run(&req).status == RESP_PAGE_FAULT);

  req = space_request(host, va64k + 0x3000, ACC_LOAD);
  addr = dkt_model_pte_addr(host, va64k + 0x3000, 0);
  pte = dkt_model_peek(addr);
  CHECK(run(&req).status == RESP_OK);
  dkt_model_poke(addr, (pte & ~(0xfull << 10)) | (0xcull << 10));
  CHECK(run(&req).status == RESP_PAGE_FAULT);
  dkt_model_poke(addr, (pte & ~(0xfull << 10)) | (0x8ull << 10));
  CHECK(run(&req).status == RESP_OK);

  // g leaf without u
  dkt_model_init(61, 0, 0);
  int vs = make_vm(MODE_SV48, MODE_BARE, 9, 0, SIZE_4K);
  uint64_t gpa = dkt_model_map_random(vs, SIZE_2M, G_LEAF);
  req = space_request(vs, gpa + 0x1234, ACC_LOAD);
  CHECK(run(&req).status == RESP_OK);
  addr = dkt_model_pte_addr(0, gpa, 1);
  dkt_model_poke(addr, dkt_model_peek(addr) & ~PTE_U);
  dkt_response resp = run(&req);
  CHECK(resp.status == RESP_GUEST_PAGE_FAULT && resp.gpa == gpa + 0x1234 && !resp.implicit_access);
}

static void test_permissions(void) {
  dkt_model_init(70, 0, 0);
  int vs = make_vm(MODE_SV39, MODE_SV39, 11, 2, SIZE_4K);
  uint64_t user_x = dkt_model_map_random(vs, SIZE_4K, PTE_X | PTE_U | PTE_A);
  uint64_t super_rw = dkt_model_map_random(vs, SIZE_4K, PTE_R | PTE_W | PTE_A);
  uint64_t xr = dkt_model_map_random(vs, SIZE_4K, PTE_R | PTE_X | PTE_A | PTE_D);
  dkt_model_cover(vs, user_x, SIZE_4K, PTE_X | PTE_U | PTE_A);
  dkt_model_cover(vs, super_rw, SIZE_4K, G_LEAF);
  dkt_model_cover(vs, xr, SIZE_4K, PTE_R | PTE_W | PTE_U | PTE_A);

  // u page executed by s faults whatever sum says
  dkt_request req = space_request(vs, user_x, ACC_EXEC);
  req.sum = true;
  CHECK(run(&req).status == RESP_PAGE_FAULT);
  req.priv_s = false;
  dkt_response resp = run(&req);
  CHECK(resp.status == RESP_OK && resp.perm == 0x3);

  // execute-only page read by u: vs mxr from either register, g mxr only from sstatus
  req.access = ACC_LOAD;
  CHECK(run(&req).status == RESP_PAGE_FAULT);
  req.vmxr = true;
  resp = run(&req);
  CHECK(resp.status == RESP_GUEST_PAGE_FAULT && resp.cause == 21 && !resp.implicit_access);
  req.vmxr = false;
  req.mxr = true;
  CHECK(run(&req).status == RESP_OK);

  // vmxr does nothing when v=0
  dkt_model_init(71, 0, 0);
  int host = dkt_model_space(SPACE_HOST, MODE_SV39, -1, 1);
  uint64_t hx = dkt_model_map_random(host, SIZE_4K, PTE_X | PTE_A);
  req = space_request(host, hx, ACC_LOAD);
  req.vmxr = true;
  CHECK(run(&req).status == RESP_PAGE_FAULT);
  req.mxr = true;
  CHECK(run(&req).status == RESP_OK);

  // hlvx needs x at both stages and not r
  dkt_model_init(70, 0, 0);
  vs = make_vm(MODE_SV39, MODE_SV39, 11, 2, SIZE_4K);
  user_x = dkt_model_map_random(vs, SIZE_4K, PTE_X | PTE_U | PTE_A);
  super_rw = dkt_model_map_random(vs, SIZE_4K, PTE_R | PTE_W | PTE_A);
  xr = dkt_model_map_random(vs, SIZE_4K, PTE_R | PTE_X | PTE_A | PTE_D);
  dkt_model_cover(vs, user_x, SIZE_4K, PTE_X | PTE_U | PTE_A);
  dkt_model_cover(vs, super_rw, SIZE_4K, G_LEAF);
  dkt_model_cover(vs, xr, SIZE_4K, PTE_R | PTE_W | PTE_U | PTE_A);
  req = space_request(vs, user_x, ACC_LOAD);
  req.priv_s = false;
  req.hlvx = true;
  resp = run(&req);
  CHECK(resp.status == RESP_OK && resp.perm == 0x3);
  req = space_request(vs, super_rw, ACC_LOAD);
  req.hlvx = true;
  resp = run(&req);
  CHECK(resp.status == RESP_PAGE_FAULT && resp.cause == 13);
  req = space_request(vs, xr, ACC_LOAD);
  req.hlvx = true;
  resp = run(&req);
  CHECK(resp.status == RESP_GUEST_PAGE_FAULT && resp.cause == 21);
  req.hlvx = false;
  resp = run(&req);
  CHECK(resp.status == RESP_OK && resp.perm == 0x8);

  // store needs d at the vs stage
  req = space_request(vs, super_rw, ACC_STORE);
  CHECK(run(&req).status == RESP_PAGE_FAULT);
  req.access = ACC_LOAD;
  resp = run(&req);
  CHECK(resp.status == RESP_OK && resp.perm == 0xc);

  // vs permission is reported before a g fault of the final gpa
  req = space_request(vs, xr, ACC_STORE);
  resp = run(&req);
  CHECK(resp.status == RESP_PAGE_FAULT && resp.cause == 15);

  // u request on a supervisor page
  req = space_request(vs, super_rw, ACC_LOAD);
  req.priv_s = false;
  CHECK(run(&req).status == RESP_PAGE_FAULT);
}

static void test_pbmt_and_range(void) {
  dkt_model_init(80, 0, 0);
  int vs = make_vm(MODE_SV39, MODE_SV48, 12, 3, SIZE_4K);
  uint64_t pages[3];
  for (int i = 0; i < 3; i++) {
    pages[i] = dkt_model_map_random(vs, SIZE_4K, LEAF_RWXAD | ((uint64_t)i << 61));
    dkt_model_cover(vs, pages[i], SIZE_4K, G_LEAF | (1ull << 61));
  }
  int expect[3] = {1, 1, 2};
  for (int i = 0; i < 3; i++) {
    dkt_request req = space_request(vs, pages[i], ACC_LOAD);
    dkt_response resp = run(&req);
    CHECK(resp.status == RESP_OK && resp.pbmt == expect[i]);
  }

  // vs leaf pointing past the sv39x4 range
  uint64_t va = 0x0000123400000000ull;
  CHECK(dkt_model_map(vs, va, 1ull << 41, SIZE_4K, LEAF_RWXAD) == 0);
  dkt_request req = space_request(vs, va + 0x88, ACC_EXEC);
  dkt_response resp = run(&req);
  CHECK(resp.status == RESP_GUEST_PAGE_FAULT && resp.cause == 20 && resp.gpa == (1ull << 41) + 0x88);
  CHECK(!resp.implicit_access && resp.refs == 16);

  // vs pointer past the range faults on the implicit access
  uint64_t addr = dkt_model_pte_addr(vs, va, 1);
  uint64_t pte = dkt_model_peek(addr);
  dkt_model_poke(addr, pte | (1ull << (41 - 12 + 10)));
  resp = run(&req);
  uint64_t table = ((pte >> 10) & ((1ull << 44) - 1)) << 12;
  CHECK(resp.status == RESP_GUEST_PAGE_FAULT && resp.implicit_access);
  CHECK(resp.gpa == (table | (1ull << 41)) + ((va >> 12) & 0x1ff) * 8);
}

static void test_versions_and_fences(void) {
  dkt_model_init(90, 0, 0);
  int vs = make_vm(MODE_SV39, MODE_SV39, 13, 4, SIZE_4K);
  uint64_t va = dkt_model_map_random(vs, SIZE_4K, LEAF_RWXAD);
  dkt_model_cover(vs, va, SIZE_4K, G_LEAF);
  dkt_model_seal();
  uint32_t before = dkt_model_version();
  dkt_request req = space_request(vs, va, ACC_STORE);
  CHECK(run(&req).status == RESP_OK);

  uint64_t addr = dkt_model_pte_addr(vs, va, 0);
  dkt_model_poke(addr, dkt_model_peek(addr) & ~PTE_W);
  CHECK(dkt_model_version() == before + 1);
  CHECK(run(&req).status == RESP_PAGE_FAULT);
  dkt_response old;
  dkt_model_translate(&req, before, &old);
  CHECK(old.status == RESP_OK);

  // a g fence of another vmid, or a vs fence of another vmid, leaves the vs change uncovered
  dkt_request fence = req;
  fence.op = OP_HFENCE_GVMA;
  fence.rs1_x0 = true;
  fence.rs2_x0 = false;
  fence.rs2 = 14;
  CHECK(dkt_model_fence(&fence) == 1);
  fence.op = OP_HFENCE_VVMA;
  fence.hgatp = SV39 | (14ull << 44);
  CHECK(dkt_model_fence(&fence) == 1);
  fence = req;
  fence.op = OP_HFENCE_VVMA;
  fence.rs1 = va + 0x1000;
  fence.rs2_x0 = true;
  CHECK(dkt_model_fence(&fence) == 1);
  fence.rs1 = va + 0xfff;
  fence.rs2 = 4;
  fence.rs2_x0 = false;
  CHECK(dkt_model_fence(&fence) == 0);

  // sfence.vma with v=1 acts on the vs stage, a g change needs hfence.gvma
  uint64_t gpa = ((dkt_model_peek(addr) >> 10) << 12);
  uint64_t gaddr = dkt_model_pte_addr(0, gpa, 0);
  dkt_model_poke(gaddr, dkt_model_peek(gaddr) & ~PTE_W);
  fence = req;
  fence.op = OP_SFENCE_VMA;
  fence.rs1_x0 = true;
  fence.rs2_x0 = true;
  CHECK(dkt_model_fence(&fence) == 1);
  fence.op = OP_HFENCE_GVMA;
  fence.rs1_x0 = false;
  fence.rs1 = gpa >> 2;
  fence.rs2 = 13;
  fence.rs2_x0 = false;
  CHECK(dkt_model_fence(&fence) == 0);
}

// a store to one sv39 page, answered once, after which the write bit of its vs leaf is cleared
typedef struct {
  dkt_request req;
  dkt_response old;
  int vs;
  uint64_t va;
  uint64_t addr;
} store_change_t;

static store_change_t store_change(uint64_t seed, uint32_t vmid, uint32_t asid) {
  store_change_t change;
  dkt_model_init(seed, 0, 0);
  change.vs = make_vm(MODE_SV39, MODE_SV39, vmid, asid, SIZE_4K);
  change.va = dkt_model_map_random(change.vs, SIZE_4K, LEAF_RWXAD);
  dkt_model_cover(change.vs, change.va, SIZE_4K, G_LEAF);
  dkt_model_seal();
  change.req = space_request(change.vs, change.va, ACC_STORE);
  change.old = run(&change.req);
  change.addr = dkt_model_pte_addr(change.vs, change.va, 0);
  dkt_model_poke(change.addr, dkt_model_peek(change.addr) & ~PTE_W);
  return change;
}

static void test_fence_binding(void) {
  store_change_t change = store_change(91, 21, 6);
  int vs = change.vs;
  dkt_request req = change.req;
  dkt_response old = change.old, expected;
  uint32_t version;
  uint64_t va = change.va;
  uint64_t addr = change.addr;
  CHECK(dkt_model_uncovered() == 1);

  // an unfenced change leaves the old answer free
  CHECK(dkt_model_check(0, &req, 10, 20, &old, &expected, &version) == 1 && version == 0);
  CHECK(expected.status == RESP_PAGE_FAULT);

  // a context fence binds lookups from its handshake plus two, on its own instance only
  dkt_request fence = req;
  fence.op = OP_HFENCE_VVMA;
  fence.rs1_x0 = true;
  fence.rs2_x0 = true;
  int context = dkt_model_fence_issue(0, &fence, 100);
  CHECK(dkt_model_uncovered() == 0);
  CHECK(dkt_model_check(0, &req, 101, 130, &old, &expected, &version) == 1);
  CHECK(dkt_model_check(0, &req, 102, 130, &old, &expected, &version) == -1);
  CHECK(dkt_model_check(1, &req, 102, 130, &old, &expected, &version) == 1);

  // its answer binds every later response, also of requests taken before it
  dkt_model_fence_answer(context, 140);
  CHECK(dkt_model_check(0, &req, 99, 139, &old, &expected, &version) == 1);
  CHECK(dkt_model_check(0, &req, 99, 140, &old, &expected, &version) == -1);

  // an address fence binds from its answer, a broadcast one on every instance
  dkt_response mid = run(&req);
  dkt_model_poke(addr, dkt_model_peek(addr) | PTE_W);
  fence.rs1_x0 = false;
  fence.rs1 = va;
  fence.broadcast = true;
  int address = dkt_model_fence_issue(2, &fence, 200);
  CHECK(dkt_model_check(3, &req, 202, 210, &mid, &expected, &version) == 1 && version == 1);
  dkt_model_fence_answer(address, 215);
  CHECK(dkt_model_check(3, &req, 203, 214, &mid, &expected, &version) == 1);
  CHECK(dkt_model_check(3, &req, 203, 215, &mid, &expected, &version) == -1);
  CHECK(dkt_model_check(0, &req, 150, 216, &old, &expected, &version) == 1 && version == 2);

  // a change no fence reaches stays free beside a bound one
  uint64_t other = dkt_model_map_random(vs, SIZE_4K, LEAF_RWXAD);
  dkt_model_cover(vs, other, SIZE_4K, G_LEAF);
  dkt_request far = space_request(vs, other, ACC_LOAD);
  dkt_response before = run(&far);
  uint64_t other_addr = dkt_model_pte_addr(vs, other, 0);
  int uncovered = dkt_model_uncovered();
  dkt_model_poke(other_addr, 0);
  CHECK(dkt_model_uncovered() == uncovered + 1);
  CHECK(dkt_model_check(0, &far, 300, 310, &before, &expected, &version) == 1);
  CHECK(expected.status == RESP_PAGE_FAULT);
}

// a parked context fence binds from its retry plus two, and from its answer while the retry is unknown
static void test_parked_binding(void) {
  store_change_t change = store_change(93, 23, 8);
  dkt_request req = change.req;
  dkt_response old = change.old, expected;
  uint32_t version;
  uint64_t va = change.va;

  dkt_request fence = req;
  fence.op = OP_HFENCE_VVMA;
  fence.rs1_x0 = true;
  fence.rs2_x0 = false;
  fence.rs2 = (uint32_t)((req.satp >> 44) & 0xffff);
  int parked = dkt_model_fence_issue(0, &fence, 100);
  CHECK(dkt_model_fence_effect_cycle(parked) == 102);
  dkt_model_fence_parked(parked);
  CHECK(dkt_model_fence_effect_cycle(parked) == -1);
  CHECK(dkt_model_check(0, &req, 102, 130, &old, &expected, &version) == 1);
  CHECK(dkt_model_check(0, &req, 400, 430, &old, &expected, &version) == 1);

  // the retry taken in cycle 498 takes effect in 500
  dkt_model_fence_effect(parked, 500);
  CHECK(dkt_model_check(0, &req, 499, 530, &old, &expected, &version) == 1);
  CHECK(dkt_model_check(0, &req, 500, 530, &old, &expected, &version) == -1);
  CHECK(dkt_model_check(1, &req, 500, 530, &old, &expected, &version) == 1);
  dkt_model_fence_answer(parked, 540);
  CHECK(dkt_model_check(0, &req, 480, 540, &old, &expected, &version) == -1);

  // an address fence takes no effect cycle
  fence.rs1_x0 = false;
  fence.rs1 = va;
  int address = dkt_model_fence_issue(0, &fence, 600);
  CHECK(dkt_model_fence_effect_cycle(address) == -1);
  dkt_model_fence_effect(address, 602);
  CHECK(dkt_model_fence_effect_cycle(address) == -1);
}

// a walk may read a new vs leaf and still use a g leaf whose earlier change is not yet bound
static void test_mixed_entries(void) {
  dkt_model_init(92, 0, 0);
  int vs = make_vm(MODE_SV39, MODE_SV39, 22, 7, SIZE_4K);
  int g = vs - 1;
  uint64_t va = dkt_model_map_random(vs, SIZE_4K, LEAF_RWXAD);
  uint64_t other = dkt_model_map_random(vs, SIZE_4K, LEAF_RWXAD);
  dkt_model_cover(vs, va, SIZE_4K, G_LEAF);
  dkt_model_cover(vs, other, SIZE_4K, G_LEAF);
  dkt_model_seal();
  dkt_request req = space_request(vs, va, ACC_LOAD);
  dkt_request far = space_request(vs, other, ACC_LOAD);
  dkt_response old = run(&req), mixed = run(&far), expected;
  uint32_t version;
  uint64_t leaf = dkt_model_pte_addr(vs, va, 0);
  uint64_t other_leaf = dkt_model_pte_addr(vs, other, 0);
  uint64_t gpa = (dkt_model_peek(other_leaf) >> PTE_PPN_SHIFT) << 12;
  uint64_t g_leaf = dkt_model_pte_addr(g, gpa, 0);

  // the other page's g leaf moves first, then va's vs leaf takes that guest page
  dkt_model_poke(g_leaf, dkt_model_peek(g_leaf) ^ (1ull << (PTE_PPN_SHIFT + 4)));
  dkt_model_poke(leaf, dkt_model_peek(other_leaf));
  CHECK(run(&req).ppn != mixed.ppn);
  CHECK(dkt_model_check(0, &req, 10, 20, &mixed, &expected, &version) == 1 && version == 0);

  // binding the vs change alone leaves the g change free, and the old vs leaf forbidden
  dkt_request fence = req;
  fence.op = OP_HFENCE_VVMA;
  fence.rs1 = va;
  fence.rs2 = 7;
  dkt_model_fence_answer(dkt_model_fence_issue(0, &fence, 100), 110);
  CHECK(dkt_model_check(0, &req, 120, 130, &mixed, &expected, &version) == 1);
  CHECK(dkt_model_check(0, &req, 120, 130, &old, &expected, &version) == -1);

  // a context fence of the vmid binds the g change too
  fence.op = OP_HFENCE_GVMA;
  fence.rs1_x0 = true;
  fence.rs2 = 22;
  dkt_model_fence_issue(0, &fence, 200);
  CHECK(dkt_model_check(0, &req, 205, 210, &mixed, &expected, &version) != 1);
}

static void test_world(void) {
  int status[4] = {0, 0, 0, 0};
  int implicit = 0;
  uint64_t digest = 0;
  for (int pass = 0; pass < 2; pass++) {
    dkt_model_init(1234, 0.05, 0.01);
    int targets = dkt_model_build_world(8, 24, 3);
    CHECK(targets > 500);
    dkt_model_seal();
    uint64_t sum = 0;
    for (int i = 0; i < 50000; i++) {
      dkt_request req;
      dkt_model_random_request(i & 7, &req);
      dkt_response resp = run(&req);
      CHECK(resp.status >= RESP_OK && resp.status <= RESP_ACCESS_FAULT);
      CHECK(resp.refs <= 24);
      CHECK(resp.status == RESP_OK || (resp.ppn == 0 && resp.perm == 0 && resp.size == 0 && resp.pbmt == 0));
      CHECK(resp.status == RESP_GUEST_PAGE_FAULT || (resp.gpa == 0 && !resp.implicit_access));
      sum = sum * 31 + resp.ppn + (uint64_t)resp.status * 7 + resp.gpa + (uint64_t)resp.refs;
      if (pass == 0) {
        status[resp.status]++;
        implicit += resp.implicit_access;
      }
    }
    if (pass == 0)
      digest = sum;
    else
      CHECK(digest == sum);
  }
  printf("world: ok %d page %d guest %d (implicit %d) access %d\n", status[0], status[1], status[2], implicit,
         status[3]);
  CHECK(status[0] > 5000 && status[1] > 1000 && status[2] > 500 && status[3] > 100 && implicit > 50);

  // error fraction of the address hash
  dkt_model_init(99, 0, 0.01);
  int errors = 0;
  uint64_t data;
  for (uint64_t a = 0; a < 100000; a++) errors += dkt_model_read(0x4000000ull + a * 8, &data) != AXI_OKAY;
  CHECK(errors > 800 && errors < 1200);

  // every entry of a napot range answers like the first
  dkt_model_init(98, 0, 0.5);
  int host = dkt_model_space(SPACE_HOST, MODE_SV39, -1, 1);
  for (int i = 0; i < 16; i++) {
    uint64_t va = dkt_model_map_random(host, SIZE_64K, LEAF_RWXAD);
    uint64_t first = dkt_model_pte_addr(host, va, 0);
    int resp = dkt_model_read(first, &data);
    for (uint64_t k = 1; k < 16; k++) CHECK(dkt_model_read(first + 8 * k, &data) == resp);
  }
}

int dkt_model_self_test(void) {
  failures = 0;
  checks = 0;
  test_identity();
  test_sv39_by_hand();
  test_nested_by_hand();
  test_reference_counts();
  test_sizes();
  test_malformed();
  test_permissions();
  test_pbmt_and_range();
  test_versions_and_fences();
  test_fence_binding();
  test_parked_binding();
  test_mixed_entries();
  test_world();
  printf("model self-test: %d checks, %d failures\n", checks, failures);
  fflush(stdout);
  return failures;
}

// the testbench links the self-test without this entry point
#ifndef DKT_MODEL_NO_MAIN
int main(void) {
  if (dkt_model_self_test() != 0) return 1;
  printf("TEST PASSED\n");
  return 0;
}
#endif
