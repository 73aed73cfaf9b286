#ifndef DKT_MODEL_H
#define DKT_MODEL_H

#include <stdbool.h>
#include <stdint.h>

// the testbench build compiles the model as c++
#ifdef __cplusplus
extern "C" {
#endif

// request operations and access types, encoded as in dkt_pkg
enum { OP_TRANSLATE = 0, OP_SFENCE_VMA = 1, OP_HFENCE_VVMA = 2, OP_HFENCE_GVMA = 3 };
enum { ACC_LOAD = 0, ACC_STORE = 1, ACC_EXEC = 2 };
enum { SIZE_4K = 0, SIZE_64K = 1, SIZE_2M = 2, SIZE_1G = 3, SIZE_512G = 4 };
enum { RESP_OK = 0, RESP_PAGE_FAULT = 1, RESP_GUEST_PAGE_FAULT = 2, RESP_ACCESS_FAULT = 3 };
enum { MODE_BARE = 0, MODE_SV39 = 8, MODE_SV48 = 9 };
enum { AXI_OKAY = 0, AXI_SLVERR = 2, AXI_DECERR = 3 };

// page table spaces
enum { SPACE_HOST = 0, SPACE_G = 1, SPACE_VS = 2 };

// pte bits
#define PTE_V (1ull << 0)
#define PTE_R (1ull << 1)
#define PTE_W (1ull << 2)
#define PTE_X (1ull << 3)
#define PTE_U (1ull << 4)
#define PTE_G (1ull << 5)
#define PTE_A (1ull << 6)
#define PTE_D (1ull << 7)
#define PTE_PPN_SHIFT 10
#define PTE_PPN_MASK ((1ull << 44) - 1)
#define PTE_RESERVED (0x7full << 54)
#define PTE_PBMT_SHIFT 61
#define PTE_N (1ull << 63)

typedef struct {
  int op;
  uint64_t rs1;
  uint32_t rs2;
  bool rs1_x0;
  bool rs2_x0;
  int access;
  bool priv_s;
  bool virt;
  bool hlvx;
  bool sum;
  bool mxr;
  bool vmxr;
  bool broadcast;
  uint64_t satp;   // {mode[63:60], asid[59:44], ppn[43:0]}
  uint64_t hgatp;  // {mode[63:60], vmid[57:44], ppn[43:0]}
} dkt_request;

typedef struct {
  int status;
  int cause;
  uint64_t ppn;
  int size;
  int perm;  // {r, w, x, u} with r in bit 3
  int pbmt;
  uint64_t gpa;
  bool implicit_access;
  int refs;  // memory references of a cold walk
} dkt_response;

// setup
void dkt_model_init(uint64_t seed, double malformed, double axi_error);
void dkt_model_seal(void);
uint32_t dkt_model_version(void);

// page table builder
int dkt_model_space(int kind, int mode, int g_space, uint32_t id);
void dkt_model_set_pool(int vs_space, int size);
uint64_t dkt_model_atp(int space);
int dkt_model_context(int space, bool *virt, uint64_t *satp, uint64_t *hgatp);
int dkt_model_map(int space, uint64_t va, uint64_t pa, int size, uint64_t attr);
uint64_t dkt_model_map_random(int space, int size, uint64_t attr);
int dkt_model_cover(int vs_space, uint64_t gva, int size, uint64_t attr);
uint64_t dkt_model_pte_addr(int space, uint64_t va, int level);
uint64_t dkt_model_table_gpa(int space, uint64_t va, int level);
int dkt_model_leaf_level(int space, uint64_t va);
uint64_t dkt_model_peek(uint64_t addr);
void dkt_model_poke(uint64_t addr, uint64_t value);
void dkt_model_set_error(uint64_t addr, int resp);
uint64_t dkt_model_random_attr(int kind);

// memory port
int dkt_model_read(uint64_t addr, uint64_t *data);

// expected outcome at a table version
void dkt_model_translate(const dkt_request *req, uint32_t version, dkt_response *resp);
void dkt_model_explain(const dkt_request *req, uint32_t version);

// addresses of the reads of a walk with no walk cache, in walk order, up to the first fault
int dkt_model_walk_reads(const dkt_request *req, uint32_t version, uint64_t *addrs, int max);

// fences, returns the number of table changes left uncovered
int dkt_model_fence(const dkt_request *req);

// fences and checks per instance, cycles counted alike on every instance; a broadcast fence
// reaches every instance, and answer cycles must not decrease between checks of one instance
bool dkt_model_covers(const dkt_request *req, uint64_t addr, uint64_t value);
int dkt_model_fence_issue(int instance, const dkt_request *req, int64_t cycle);
void dkt_model_fence_answer(int fence, int64_t cycle);
void dkt_model_fence_parked(int fence);
void dkt_model_fence_effect(int fence, int64_t cycle);
int64_t dkt_model_fence_effect_cycle(int fence);
int dkt_model_fence_count(void);
bool dkt_model_fence_info(int fence, int *instance, dkt_request *req, int64_t *handshake, int64_t *answer);
int dkt_model_uncovered(void);
int dkt_model_covering_fence(uint32_t version);
int dkt_model_check(int instance, const dkt_request *req, int64_t accept, int64_t answer, const dkt_response *seen,
                    dkt_response *expected, uint32_t *version);

// random traffic
int dkt_model_build_world(int vms, int maps_per_space, int pages_per_map);
void dkt_model_random_request(int core, dkt_request *req);
int dkt_model_target_count(void);
int dkt_model_target(int index, int *space, int *g_space, uint64_t *va);
int dkt_model_corrupt_tables(int *entries);

// helpers shared with the self-test
uint64_t dkt_model_rand(void);
int dkt_model_cause(int status, int access, bool hlvx);
int dkt_model_self_test(void);

#ifdef __cplusplus
}
#endif

#endif
