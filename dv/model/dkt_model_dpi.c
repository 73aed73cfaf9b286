#include <stdio.h>
#include <string.h>

#include "dkt_model.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

// request and response vectors, laid out as in tb_pkg
static uint64_t field(const svBitVecVal *bits, int low, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = low + i;
    value |= (uint64_t)((bits[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

static void put(svBitVecVal *bits, int low, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = low + i;
    svBitVecVal mask = 1u << (bit % 32);
    if ((value >> i) & 1)
      bits[bit / 32] |= mask;
    else
      bits[bit / 32] &= ~mask;
  }
}

static void unpack_request(const svBitVecVal *bits, dkt_request *req) {
  memset(req, 0, sizeof(*req));
  req->rs1 = field(bits, 0, 64);
  req->satp = field(bits, 64, 64);
  req->hgatp = field(bits, 128, 64);
  req->op = (int)field(bits, 192, 2);
  req->access = (int)field(bits, 194, 2);
  req->rs2 = (uint32_t)field(bits, 196, 16);
  req->rs1_x0 = field(bits, 212, 1);
  req->rs2_x0 = field(bits, 213, 1);
  req->priv_s = field(bits, 214, 1);
  req->virt = field(bits, 215, 1);
  req->hlvx = field(bits, 216, 1);
  req->sum = field(bits, 217, 1);
  req->mxr = field(bits, 218, 1);
  req->vmxr = field(bits, 219, 1);
  req->broadcast = field(bits, 220, 1);
}

static void pack_request(const dkt_request *req, svBitVecVal *bits) {
  memset(bits, 0, 32);
  put(bits, 0, 64, req->rs1);
  put(bits, 64, 64, req->satp);
  put(bits, 128, 64, req->hgatp);
  put(bits, 192, 2, (uint64_t)req->op);
  put(bits, 194, 2, (uint64_t)req->access);
  put(bits, 196, 16, req->rs2);
  put(bits, 212, 1, req->rs1_x0);
  put(bits, 213, 1, req->rs2_x0);
  put(bits, 214, 1, req->priv_s);
  put(bits, 215, 1, req->virt);
  put(bits, 216, 1, req->hlvx);
  put(bits, 217, 1, req->sum);
  put(bits, 218, 1, req->mxr);
  put(bits, 219, 1, req->vmxr);
  put(bits, 220, 1, req->broadcast);
}

void dkt_dpi_init(long long seed, double malformed, double axi_error) {
  dkt_model_init((uint64_t)seed, malformed, axi_error);
}

void dkt_dpi_seal(void) { dkt_model_seal(); }

int dkt_dpi_version(void) { return (int)dkt_model_version(); }

int dkt_dpi_space(int kind, int mode, int g_space, int id) {
  return dkt_model_space(kind, mode, g_space, (uint32_t)id);
}

void dkt_dpi_set_pool(int space, int size) { dkt_model_set_pool(space, size); }

void dkt_dpi_context(int space, svBitVecVal *bits) {
  dkt_request req;
  memset(&req, 0, sizeof(req));
  dkt_model_context(space, &req.virt, &req.satp, &req.hgatp);
  pack_request(&req, bits);
}

int dkt_dpi_map(int space, long long va, long long pa, int size, long long attr) {
  return dkt_model_map(space, (uint64_t)va, (uint64_t)pa, size, (uint64_t)attr);
}

long long dkt_dpi_map_random(int space, int size, long long attr) {
  return (long long)dkt_model_map_random(space, size, (uint64_t)attr);
}

int dkt_dpi_cover(int space, long long gva, int size, long long attr) {
  return dkt_model_cover(space, (uint64_t)gva, size, (uint64_t)attr);
}

long long dkt_dpi_pte_addr(int space, long long va, int level) {
  return (long long)dkt_model_pte_addr(space, (uint64_t)va, level);
}

long long dkt_dpi_table_gpa(int space, long long va, int level) {
  return (long long)dkt_model_table_gpa(space, (uint64_t)va, level);
}

int dkt_dpi_leaf_level(int space, long long va) { return dkt_model_leaf_level(space, (uint64_t)va); }

long long dkt_dpi_peek(long long addr) { return (long long)dkt_model_peek((uint64_t)addr); }

void dkt_dpi_poke(long long addr, long long value) { dkt_model_poke((uint64_t)addr, (uint64_t)value); }

void dkt_dpi_set_error(long long addr, int resp) { dkt_model_set_error((uint64_t)addr, resp); }

int dkt_dpi_read(long long addr, long long *data) {
  uint64_t value;
  int resp = dkt_model_read((uint64_t)addr, &value);
  *data = (long long)value;
  return resp;
}

static void pack_response(const dkt_response *resp, svBitVecVal *response) {
  memset(response, 0, 24);
  put(response, 0, 64, resp->ppn);
  put(response, 64, 64, resp->gpa);
  put(response, 128, 2, (uint64_t)resp->status);
  put(response, 130, 5, (uint64_t)resp->cause);
  put(response, 135, 3, (uint64_t)resp->size);
  put(response, 138, 4, (uint64_t)resp->perm);
  put(response, 142, 2, (uint64_t)resp->pbmt);
  put(response, 144, 1, resp->implicit_access);
  put(response, 152, 8, (uint64_t)resp->refs);
}

static void unpack_response(const svBitVecVal *bits, dkt_response *resp) {
  memset(resp, 0, sizeof(*resp));
  resp->ppn = field(bits, 0, 64);
  resp->gpa = field(bits, 64, 64);
  resp->status = (int)field(bits, 128, 2);
  resp->cause = (int)field(bits, 130, 5);
  resp->size = (int)field(bits, 135, 3);
  resp->perm = (int)field(bits, 138, 4);
  resp->pbmt = (int)field(bits, 142, 2);
  resp->implicit_access = field(bits, 144, 1);
}

void dkt_dpi_translate(const svBitVecVal *request, int version, svBitVecVal *response) {
  dkt_request req;
  dkt_response resp;
  unpack_request(request, &req);
  dkt_model_translate(&req, (uint32_t)version, &resp);
  memset(response, 0, 24);
  put(response, 0, 64, resp.ppn);
  put(response, 64, 64, resp.gpa);
  put(response, 128, 2, (uint64_t)resp.status);
  put(response, 130, 5, (uint64_t)resp.cause);
  put(response, 135, 3, (uint64_t)resp.size);
  put(response, 138, 4, (uint64_t)resp.perm);
  put(response, 142, 2, (uint64_t)resp.pbmt);
  put(response, 144, 1, resp.implicit_access);
  put(response, 152, 8, (uint64_t)resp.refs);
}

int dkt_dpi_walk_read(const svBitVecVal *request, int version, int index, long long *addr) {
  dkt_request req;
  uint64_t order[64];
  unpack_request(request, &req);
  int refs = dkt_model_walk_reads(&req, (uint32_t)version, order, 64);
  *addr = index >= 0 && index < refs && index < 64 ? (long long)order[index] : -1;
  return refs;
}

void dkt_dpi_explain(const svBitVecVal *request, int version) {
  dkt_request req;
  unpack_request(request, &req);
  dkt_model_explain(&req, (uint32_t)version);
  fflush(stdout);
}

int dkt_dpi_fence(const svBitVecVal *request) {
  dkt_request req;
  unpack_request(request, &req);
  return dkt_model_fence(&req);
}

int dkt_dpi_fence_issue(int instance, const svBitVecVal *request, long long cycle) {
  dkt_request req;
  unpack_request(request, &req);
  return dkt_model_fence_issue(instance, &req, (int64_t)cycle);
}

int dkt_dpi_covers(const svBitVecVal *request, long long addr, long long value) {
  dkt_request req;
  unpack_request(request, &req);
  return dkt_model_covers(&req, (uint64_t)addr, (uint64_t)value);
}

void dkt_dpi_fence_answer(int fence, long long cycle) { dkt_model_fence_answer(fence, (int64_t)cycle); }

int dkt_dpi_fence_count(void) { return dkt_model_fence_count(); }

int dkt_dpi_uncovered(void) { return dkt_model_uncovered(); }

int dkt_dpi_covering_fence(int version) { return dkt_model_covering_fence((uint32_t)version); }

int dkt_dpi_check(int instance, const svBitVecVal *request, long long accept, long long answer,
                  const svBitVecVal *seen, svBitVecVal *expected, int *version) {
  dkt_request req;
  dkt_response resp;
  dkt_response want;
  uint32_t matched;
  unpack_request(request, &req);
  unpack_response(seen, &resp);
  int result = dkt_model_check(instance, &req, (int64_t)accept, (int64_t)answer, &resp, &want, &matched);
  pack_response(&want, expected);
  *version = (int)matched;
  return result;
}

int dkt_dpi_build_world(int vms, int maps_per_space, int pages_per_map) {
  return dkt_model_build_world(vms, maps_per_space, pages_per_map);
}

void dkt_dpi_random_request(int core, svBitVecVal *bits) {
  dkt_request req;
  dkt_model_random_request(core, &req);
  pack_request(&req, bits);
}

int dkt_dpi_target(int index, int *space, int *g_space, long long *va) {
  uint64_t address = 0;
  int kind = dkt_model_target(index, space, g_space, &address);
  *va = (long long)address;
  return kind;
}

int dkt_dpi_target_count(void) { return dkt_model_target_count(); }

long long dkt_dpi_random_attr(int kind) { return (long long)dkt_model_random_attr(kind); }

int dkt_dpi_corrupt_tables(int *entries) { return dkt_model_corrupt_tables(entries); }

#ifdef __cplusplus
}
#endif
