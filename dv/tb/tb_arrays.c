#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../model/dkt_model.h"

#ifdef __cplusplus
extern "C" {
#endif

enum { MAX_INSTANCES = 8, NUM_WALKERS = 16, CTX_ENTRIES = 128, MAX_SLICES = 8, LOOKUPS = 256 };
enum { HELD_FILLS = 8, VPN_BITS = 38, PARKED_LIMIT = 32 };
enum { KIND_L1 = 0, KIND_L2 = 1, KIND_HUGE = 2, KIND_VSWC = 3, KIND_GTLB = 4, KIND_GWC = 5 };
enum { STATUS_UNKNOWN = 0, STATUS_APPLIED = 1, STATUS_BLOCKED = 2 };

static const char *const kind_names[] = {"L1 entry", "L2 bank", "1G array", "VS walk cache", "G-TLB", "G walk cache"};
static const char *const op_names[] = {"translate", "sfence.vma", "hfence.vvma", "hfence.gvma"};

typedef struct {
  bool known;
  bool virt;
  int vs_mode;
  uint32_t asid;
  uint32_t vmid;
} context_t;

typedef struct {
  bool busy;
  int64_t start;
  int64_t last_read;
  context_t context;
} walk_t;

typedef struct {
  bool valid;
  uint64_t vpn;
  int vmid_idx;
  int ctx_idx;
  int vs_epoch;
  int ctx_epoch;
  walk_t walk;
} held_t;

typedef struct {
  bool valid;
  int slot;
  uint64_t vpn;
  int64_t cycle;
} lookup_t;

typedef struct {
  char *path;
  context_t pending;
  lookup_t lookups[LOOKUPS];
  int next;
} slice_t;

typedef struct {
  char *path;
  walk_t walkers[NUM_WALKERS];
  int committing;
  held_t held[HELD_FILLS];
  int held_next;
  context_t contexts[CTX_ENTRIES];
  slice_t slices[MAX_SLICES];
  int slice_count;
} instance_t;

typedef struct {
  char *path;
  int instance;
  int slice;
} unit_t;

typedef struct {
  int kind;
  context_t context;
  bool global;
  uint64_t page;
  int size;
  int vs_size;
} entry_t;

static instance_t instances[MAX_INSTANCES];
static unit_t *units;
static int unit_count;
static int unit_capacity;
static unsigned char *statuses;
static int status_capacity;
static int parked[MAX_INSTANCES][PARKED_LIMIT];
static int parked_count[MAX_INSTANCES];
static int errors;
static long long live_writes[6];
static long long dead_writes[6];
static int shown_limit = 40;

static void error_line(long long stamp, const char *text) {
  errors++;
  if (errors <= shown_limit)
    printf("ERROR: [%lld] arrays: %s\n", stamp, text);
  else if (errors == shown_limit + 1)
    printf("ERROR: arrays: further violations not shown\n");
  fflush(stdout);
}

static char *copy_of(const char *text, size_t length) {
  char *copy = (char *)malloc(length + 1);
  memcpy(copy, text, length);
  copy[length] = '\0';
  return copy;
}

static char *parent_path(const char *path) {
  const char *dot = strrchr(path, '.');
  return copy_of(path, dot ? (size_t)(dot - path) : strlen(path));
}

static bool inside(const char *path, const char *scope) {
  size_t length = strlen(scope);
  return strncmp(path, scope, length) == 0 && path[length] == '.';
}

static void clear_instance(instance_t *inst) {
  memset(inst->walkers, 0, sizeof(inst->walkers));
  memset(inst->held, 0, sizeof(inst->held));
  memset(inst->contexts, 0, sizeof(inst->contexts));
  inst->committing = -1;
  inst->held_next = 0;
  for (int s = 0; s < inst->slice_count; s++) {
    memset(inst->slices[s].lookups, 0, sizeof(inst->slices[s].lookups));
    inst->slices[s].next = 0;
    memset(&inst->slices[s].pending, 0, sizeof(context_t));
  }
}

// units are named by the hierarchical path of their monitor
int tb_arrays_unit(const char *path) {
  if (unit_count == unit_capacity) {
    unit_capacity = unit_capacity ? 2 * unit_capacity : 64;
    units = (unit_t *)realloc(units, (size_t)unit_capacity * sizeof(unit_t));
  }
  unit_t *unit = &units[unit_count];
  unit->path = copy_of(path, strlen(path));
  unit->instance = -1;
  unit->slice = -1;
  return unit_count++;
}

void tb_arrays_instance(int unit, int id) {
  if (unit < 0 || unit >= unit_count || id < 0 || id >= MAX_INSTANCES) return;
  instance_t *inst = &instances[id];
  char *scope = parent_path(units[unit].path);
  if (inst->path && strcmp(inst->path, scope) == 0) {
    free(scope);
    return;
  }
  free(inst->path);
  inst->path = scope;
  inst->slice_count = 0;
  clear_instance(inst);
  for (int u = 0; u < unit_count; u++) {
    units[u].instance = -1;
    units[u].slice = -1;
  }
  units[unit].instance = id;
}

static instance_t *instance_of(int unit, long long stamp) {
  if (unit < 0 || unit >= unit_count) return NULL;
  unit_t *u = &units[unit];
  if (u->instance < 0)
    for (int i = 0; i < MAX_INSTANCES; i++)
      if (instances[i].path && inside(u->path, instances[i].path)) u->instance = i;
  if (u->instance < 0) {
    char text[512];
    snprintf(text, sizeof(text), "%s belongs to no instance that has given its id", u->path);
    error_line(stamp, text);
    return NULL;
  }
  return &instances[u->instance];
}

// a slice monitor names its slice, and the array monitor below it finds the slice by prefix
static slice_t *slice_of(int unit, bool own, long long stamp) {
  instance_t *inst = instance_of(unit, stamp);
  if (!inst) return NULL;
  unit_t *u = &units[unit];
  if (u->slice < 0) {
    char *scope = own ? parent_path(u->path) : NULL;
    for (int s = 0; s < inst->slice_count && u->slice < 0; s++)
      if (own ? strcmp(inst->slices[s].path, scope) == 0 : inside(u->path, inst->slices[s].path)) u->slice = s;
    if (u->slice < 0 && own && inst->slice_count < MAX_SLICES) {
      slice_t *slice = &inst->slices[inst->slice_count];
      memset(slice, 0, sizeof(*slice));
      slice->path = scope;
      scope = NULL;
      u->slice = inst->slice_count++;
    }
    free(scope);
  }
  if (u->slice < 0) {
    char text[512];
    snprintf(text, sizeof(text), "%s belongs to no slice that has made a lookup", u->path);
    error_line(stamp, text);
    return NULL;
  }
  return &inst->slices[u->slice];
}

void tb_arrays_reset(int unit) {
  if (unit < 0 || unit >= unit_count || units[unit].instance < 0) return;
  clear_instance(&instances[units[unit].instance]);
  parked_count[units[unit].instance] = 0;
}

static bool same_fence(const dkt_request *a, const dkt_request *b) {
  return a->op == b->op && a->rs1 == b->rs1 && a->rs2 == b->rs2 && a->rs1_x0 == b->rs1_x0 && a->rs2_x0 == b->rs2_x0 &&
         a->virt == b->virt && a->broadcast == b->broadcast && a->satp == b->satp && a->hgatp == b->hgatp;
}

// an apply of another instance's broadcast fence may be in the fence unit
static bool remote_broadcast_open(int id) {
  for (int f = dkt_model_fence_count() - 1; f >= 0; f--) {
    int owner;
    dkt_request req;
    int64_t handshake, answer;
    dkt_model_fence_info(f, &owner, &req, &handshake, &answer);
    if (owner != id && req.broadcast && answer < 0) return true;
  }
  return false;
}

// An applied status that follows no core fence handshake is a retry, or an apply from the tree.
// It binds the parked fences only when they are alike, so that it cannot belong to another
// register's park entry, and when no apply can be in the fence unit. Otherwise they keep binding
// from their answers.
static void retry_applied(int id, long long cycle) {
  int kept = 0;
  for (int k = 0; k < parked_count[id]; k++) {
    int owner;
    dkt_request req;
    int64_t handshake, answer;
    dkt_model_fence_info(parked[id][k], &owner, &req, &handshake, &answer);
    if (answer < 0) parked[id][kept++] = parked[id][k];
  }
  parked_count[id] = kept;
  if (kept == 0 || remote_broadcast_open(id)) return;

  dkt_request first;
  for (int k = 0; k < kept; k++) {
    int owner;
    dkt_request req;
    int64_t handshake, answer;
    dkt_model_fence_info(parked[id][k], &owner, &req, &handshake, &answer);
    if (k == 0) first = req;
    if (!same_fence(&first, &req)) return;
  }
  for (int k = 0; k < kept; k++) {
    dkt_model_fence_effect(parked[id][k], cycle);
    if (dkt_model_fence_effect_cycle(parked[id][k]) >= 0) statuses[parked[id][k]] = STATUS_APPLIED;
  }
  parked_count[id] = 0;
}

// fence status of the fence unit, two cycles after a core fence handshake
void tb_arrays_status(int unit, long long cycle, int blocked) {
  instance_t *inst = instance_of(unit, cycle);
  if (!inst) return;
  int id = units[unit].instance;
  int count = dkt_model_fence_count();
  if (count > status_capacity) {
    int capacity = status_capacity ? status_capacity : 256;
    while (capacity < count) capacity *= 2;
    statuses = (unsigned char *)realloc(statuses, (size_t)capacity);
    memset(statuses + status_capacity, 0, (size_t)(capacity - status_capacity));
    status_capacity = capacity;
  }
  bool matched = false;
  for (int f = count - 1; f >= 0; f--) {
    int owner;
    dkt_request req;
    int64_t handshake, answer;
    dkt_model_fence_info(f, &owner, &req, &handshake, &answer);
    if (handshake < cycle - 2) break;
    if (owner != id || handshake != cycle - 2) continue;
    matched = true;
    statuses[f] = blocked ? STATUS_BLOCKED : STATUS_APPLIED;
    if (!blocked) continue;
    dkt_model_fence_parked(f);
    if (parked_count[id] < PARKED_LIMIT) parked[id][parked_count[id]++] = f;
  }
  if (!matched && !blocked) retry_applied(id, cycle);
}

static int shift_of(int size) {
  static const int shifts[] = {0, 4, 9, 18, 27};
  return size >= 0 && size <= 4 ? shifts[size] : 0;
}

static bool same_page(uint64_t a, uint64_t b, int size) {
  uint64_t mask = ((1ull << VPN_BITS) - 1) & ~((1ull << shift_of(size)) - 1);
  return (a & mask) == (b & mask);
}

// Address and asid fences order leaf changes only, and a walk-cache entry may come from a global
// table, so those fences are taken not to cover walk-cache entries.
static bool covers(const dkt_request *req, const entry_t *e) {
  const context_t *c = &e->context;
  int op = req->op == OP_SFENCE_VMA && req->virt ? OP_HFENCE_VVMA : req->op;
  uint32_t fence_vmid = (uint32_t)((req->hgatp >> 44) & 0x3fff);

  if (op == OP_HFENCE_GVMA) {
    if (!c->virt || (!req->rs2_x0 && (req->rs2 & 0x3fff) != c->vmid)) return false;
    switch (e->kind) {
      case KIND_GTLB:
        return req->rs1_x0 || same_page((req->rs1 >> 10), e->page, e->size);
      case KIND_GWC:
      case KIND_VSWC:
        return req->rs1_x0;
      default:
        return true;
    }
  }

  if (e->kind == KIND_GTLB || e->kind == KIND_GWC) return false;
  if (op == OP_SFENCE_VMA ? c->virt : (!c->virt || c->vmid != fence_vmid)) return false;
  if (e->kind == KIND_VSWC) return req->rs1_x0 && req->rs2_x0;
  if (!req->rs2_x0 && (e->global || c->vs_mode == 0 || (req->rs2 & 0xffff) != c->asid)) return false;
  if (req->rs1_x0) return true;
  int size = c->vs_mode == 0 ? e->size : e->vs_size;
  return same_page(req->rs1 >> 12, e->page, size);
}

static int first_fence_from(int64_t handshake) {
  int low = 0, high = dkt_model_fence_count();
  while (low < high) {
    int middle = (low + high) / 2;
    int owner;
    dkt_request req;
    int64_t at, answer;
    dkt_model_fence_info(middle, &owner, &req, &at, &answer);
    if (at < handshake)
      low = middle + 1;
    else
      high = middle;
  }
  return low;
}

// A fence took effect in this instance no earlier than two cycles after its handshake, and
// surely at that cycle when its own instance reported it applied, at its retry when it was
// parked and the retry is known, otherwise by its answer.
static void check(int id, const entry_t *e, int64_t started, int64_t written, long long stamp, const char *origin) {
  int count = dkt_model_fence_count();
  for (int f = first_fence_from(started - 2); f < count; f++) {
    int owner;
    dkt_request req;
    int64_t handshake, answer;
    dkt_model_fence_info(f, &owner, &req, &handshake, &answer);
    if (handshake >= written) break;
    if (owner != id && !req.broadcast) continue;
    int64_t low = handshake + 2;
    // an applied fence with no effect cycle in the model is an address fence, which is never
    // reported applied after a park
    int64_t effect = dkt_model_fence_effect_cycle(f);
    bool applied = owner == id && f < status_capacity && statuses[f] == STATUS_APPLIED;
    int64_t high = !applied ? answer : effect >= 0 ? effect : low;
    if (started > low || high < 0 || high >= written || !covers(&req, e)) continue;

    char text[768];
    snprintf(text, sizeof(text),
             "instance %d %s written in cycle %lld holds page %llx (size %d, vs leaf %d, global %d) of "
             "virt %d vmid %u asid %u from %s %lld, but fence %d (%s rs1 %llx%s rs2 %x%s virt %d vmid %u%s, "
             "core handshake in cycle %lld on instance %d) covers it and took effect by cycle %lld",
             id, kind_names[e->kind], (long long)written, (unsigned long long)e->page, e->size, e->vs_size,
             e->global, (int)e->context.virt, e->context.vmid, e->context.asid, origin, (long long)started, f,
             op_names[req.op & 3], (unsigned long long)req.rs1, req.rs1_x0 ? " (x0)" : "", req.rs2,
             req.rs2_x0 ? " (x0)" : "", req.virt, (unsigned)((req.hgatp >> 44) & 0x3fff),
             req.broadcast ? " broadcast" : "", (long long)handshake, owner, (long long)high);
    error_line(stamp, text);
    return;
  }
}

// slices: context binds and lookups
void tb_arrays_resolve_key(int unit, int virt, int vs_mode, int asid, int vmid) {
  slice_t *slice = slice_of(unit, true, 0);
  if (!slice) return;
  slice->pending.known = true;
  slice->pending.virt = virt;
  slice->pending.vs_mode = vs_mode;
  slice->pending.asid = (uint32_t)asid;
  slice->pending.vmid = (uint32_t)vmid;
}

void tb_arrays_resolve_bind(int unit, int ctx_idx) {
  slice_t *slice = slice_of(unit, true, 0);
  if (!slice || ctx_idx < 0 || ctx_idx >= CTX_ENTRIES) return;
  instances[units[unit].instance].contexts[ctx_idx] = slice->pending;
}

void tb_arrays_lookup(int unit, long long cycle, int slot, long long vpn) {
  slice_t *slice = slice_of(unit, true, cycle);
  if (!slice) return;
  lookup_t *l = &slice->lookups[slice->next];
  slice->next = (slice->next + 1) % LOOKUPS;
  l->valid = true;
  l->slot = slot;
  l->vpn = (uint64_t)vpn;
  l->cycle = cycle;
}

// A refill waits in the slots' fill register, where it can outlive its slot, so it is tied to
// the latest lookup of its page in the slice. A later lookup than its own only delays the start.
void tb_arrays_l1_fill(int unit, long long cycle, long long stamp, int ctx_idx, long long vpn, int size, int vs_size,
                       int global) {
  slice_t *slice = slice_of(unit, false, stamp);
  if (!slice) return;
  instance_t *inst = &instances[units[unit].instance];
  int64_t started = -1;
  int slot = -1;
  for (int k = 0; k < LOOKUPS; k++) {
    const lookup_t *l = &slice->lookups[k];
    if (l->valid && l->cycle < cycle && l->cycle > started && same_page(l->vpn, (uint64_t)vpn, size)) {
      started = l->cycle;
      slot = l->slot;
    }
  }
  const context_t *context = ctx_idx >= 0 && ctx_idx < CTX_ENTRIES ? &inst->contexts[ctx_idx] : NULL;
  if (started < 0 || !context || !context->known) {
    char text[256];
    snprintf(text, sizeof(text), "instance %d L1 refill of page %llx in cycle %lld: %s", units[unit].instance,
             (unsigned long long)vpn, cycle,
             started < 0 ? "no lookup of the page in the slice" : "the context of the refill was never resolved");
    error_line(stamp, text);
    return;
  }
  entry_t e = {KIND_L1, *context, global != 0, (uint64_t)vpn, size, vs_size};
  live_writes[KIND_L1]++;
  char origin[64];
  snprintf(origin, sizeof(origin), "the lookup of slot %d handshaken in cycle", slot);
  check(units[unit].instance, &e, started, cycle, stamp, origin);
}

// walkers
void tb_arrays_walk_start(int unit, long long cycle, int walker, int virt, int vs_mode, int asid, int vmid) {
  instance_t *inst = instance_of(unit, cycle);
  if (!inst || walker < 0 || walker >= NUM_WALKERS) return;
  walk_t *w = &inst->walkers[walker];
  w->busy = true;
  w->start = cycle;
  w->last_read = -1;
  w->context.known = true;
  w->context.virt = virt;
  w->context.vs_mode = vs_mode;
  w->context.asid = (uint32_t)asid;
  w->context.vmid = (uint32_t)vmid;
}

void tb_arrays_walk_read(int unit, long long cycle, int walker) {
  instance_t *inst = instance_of(unit, cycle);
  if (!inst || walker < 0 || walker >= NUM_WALKERS) return;
  inst->walkers[walker].last_read = cycle;
}

void tb_arrays_commit(int unit, int walker) {
  instance_t *inst = instance_of(unit, 0);
  if (inst) inst->committing = walker;
}

static const walk_t *committed_walk(instance_t *inst, long long cycle, long long stamp, const char *what) {
  int walker = inst->committing;
  if (walker >= 0 && walker < NUM_WALKERS && inst->walkers[walker].busy) return &inst->walkers[walker];
  char text[256];
  snprintf(text, sizeof(text), "%s fill in cycle %lld while no started walker commits", what, cycle);
  error_line(stamp, text);
  return NULL;
}

static int64_t started_of(const walk_t *w) { return w->last_read >= 0 ? w->last_read : w->start; }

// walk-cache fills are written at their handshake, dead ones carry an epoch that has moved
void tb_arrays_wc_fill(int unit, long long cycle, long long stamp, int kind, long long page, int size, int live) {
  instance_t *inst = instance_of(unit, stamp);
  if (!inst) return;
  if (kind < KIND_VSWC || kind > KIND_GWC) return;
  const walk_t *w = committed_walk(inst, cycle, stamp, kind_names[kind]);
  if (!w) return;
  (live ? live_writes : dead_writes)[kind]++;
  if (!live) return;
  entry_t e = {kind, w->context, false, (uint64_t)page, size, size};
  check(units[unit].instance, &e, started_of(w), cycle, stamp, "a walk whose last read was in cycle");
}

// an L2 fill waits in the fill register, so its walk is noted when the register takes it
void tb_arrays_l2_accept(int unit, long long cycle, long long vpn, int vmid_idx, int ctx_idx, int vs_epoch,
                         int ctx_epoch) {
  instance_t *inst = instance_of(unit, cycle);
  if (!inst) return;
  const walk_t *w = committed_walk(inst, cycle, cycle, "L2");
  if (!w) return;
  held_t *h = &inst->held[inst->held_next];
  inst->held_next = (inst->held_next + 1) % HELD_FILLS;
  h->valid = true;
  h->vpn = (uint64_t)vpn;
  h->vmid_idx = vmid_idx;
  h->ctx_idx = ctx_idx;
  h->vs_epoch = vs_epoch;
  h->ctx_epoch = ctx_epoch;
  h->walk = *w;
}

void tb_arrays_l2_write(int unit, long long cycle, long long stamp, int huge, long long vpn, int vmid_idx,
                        int ctx_idx, int vs_epoch, int ctx_epoch, int size, int vs_size, int global, int live) {
  instance_t *inst = instance_of(unit, stamp);
  if (!inst) return;
  held_t *found = NULL;
  for (int k = 1; k <= HELD_FILLS && !found; k++) {
    held_t *h = &inst->held[(inst->held_next + HELD_FILLS - k) % HELD_FILLS];
    if (h->valid && h->vpn == (uint64_t)vpn && h->vmid_idx == vmid_idx && h->ctx_idx == ctx_idx &&
        h->vs_epoch == vs_epoch && h->ctx_epoch == ctx_epoch)
      found = h;
  }
  if (!found) {
    char text[256];
    snprintf(text, sizeof(text), "instance %d %s write of page %llx in cycle %lld matches no fill that the L2 took",
             units[unit].instance, huge ? "1G array" : "L2 bank", (unsigned long long)vpn, cycle);
    error_line(stamp, text);
    return;
  }
  found->valid = false;
  (live ? live_writes : dead_writes)[huge ? KIND_HUGE : KIND_L2]++;
  if (!live) return;
  entry_t e = {huge ? KIND_HUGE : KIND_L2, found->walk.context, global != 0, (uint64_t)vpn, size, vs_size};
  check(units[unit].instance, &e, started_of(&found->walk), cycle, stamp, "a walk whose last read was in cycle");
}

int tb_arrays_errors(void) { return errors; }

void tb_arrays_limit(int shown) { shown_limit = shown; }

void tb_arrays_report(void) {
  printf("arrays: writes checked (live, dead):");
  for (int k = 0; k < 6; k++) printf("%s %s %lld, %lld", k ? ";" : "", kind_names[k], live_writes[k], dead_writes[k]);
  printf(", %d violations\n", errors);
  fflush(stdout);
}

#ifdef __cplusplus
}
#endif
