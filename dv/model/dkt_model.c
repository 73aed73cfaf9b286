#include "dkt_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_SPACES 256
#define PAGE_WORDS 512
#define MEM_BUCKETS (1u << 18)
#define REG_BUCKETS (1u << 20)
#define RECENT_TARGETS 32
#define NUM_CORES 8
#define SIZE_NONE 64
#define MAX_INSTANCES 8
#define MAX_READ_WORDS 64
#define MAX_FREE_CHANGES 10

// address space layout
#define HOST_TABLE_BASE 0x0000001000000000ull
#define POOL_HPA_BASE 0x0010000000000000ull
#define PA_BITS 56

typedef struct history {
  struct history *next;
  uint32_t version;
  uint16_t index;
  uint64_t old;
} history_t;

typedef struct page {
  struct page *next;
  uint64_t ppn;
  history_t *history;
  uint64_t word[PAGE_WORDS];
} page_t;

// where a pte word belongs, for corruption and fence scope
typedef struct record {
  struct record *next;
  uint64_t addr;
  uint64_t va;
  int space;
  int level;
  bool napot;
} record_t;

typedef struct error_entry {
  struct error_entry *next;
  uint64_t addr;
  int resp;
} error_entry_t;

typedef struct change {
  struct change *next;
  uint64_t addr;
  uint64_t old;
  uint64_t value;
  uint32_t version;
} change_t;

typedef struct {
  int kind;
  int mode;
  int levels;
  uint32_t id;
  uint64_t root;
  int g_space;
  int pool_size;
  uint64_t pool_gpa;
  uint64_t pool_hpa;
  uint64_t pool_left;
  uint64_t gpa_next;
} space_t;

typedef struct {
  int space;
  uint64_t va;
} target_t;

// a fence as seen at the instance boundary
typedef struct {
  dkt_request req;
  int instance;
  bool context;
  int64_t handshake;
  int64_t effect;
  int64_t answer;
} fence_t;

// a table change with the fences that cover it
typedef struct {
  uint64_t addr;
  uint64_t old;
  uint64_t value;
  int *fences;
  int fence_count;
  int fence_capacity;
} tracked_t;

static struct {
  page_t *buckets[MEM_BUCKETS];
  record_t *records[REG_BUCKETS];
  error_entry_t *errors[1024];
  record_t *record_list;
  size_t record_count;
  change_t *pending;
  space_t spaces[MAX_SPACES];
  int space_count;
  uint64_t host_next;
  uint64_t pool_hpa_next;
  uint64_t seed;
  uint64_t rng[4];
  uint64_t traffic_rng[4];
  double malformed;
  double axi_error;
  bool sealed;
  uint32_t version;
  target_t *targets;
  int target_count;
  int target_capacity;
  int contexts[MAX_SPACES];
  int context_count;
  target_t recent[NUM_CORES][RECENT_TARGETS];
  int recent_count[NUM_CORES];
  fence_t *fences;
  int fence_count;
  int fence_capacity;
  tracked_t *tracked;
  uint32_t tracked_capacity;
  uint32_t settled[MAX_INSTANCES];
  int64_t last_answer[MAX_INSTANCES];
  bool *required;
  bool *mixed;
  const bool *view;
  uint64_t read_words[MAX_READ_WORDS];
  int read_count;
  bool log_reads;
  uint64_t *walk_order;
  int walk_order_max;
  bool initialized;
} model;

// random numbers
static uint64_t splitmix(uint64_t *state) {
  uint64_t z = (*state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

static uint64_t next_random(uint64_t *s) {
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

static void seed_random(uint64_t *s, uint64_t seed) {
  for (int i = 0; i < 4; i++) s[i] = splitmix(&seed);
}

uint64_t dkt_model_rand(void) { return next_random(model.rng); }

static uint64_t below(uint64_t n) { return n ? dkt_model_rand() % n : 0; }

static bool chance(double p) { return (double)(dkt_model_rand() >> 11) * (1.0 / 9007199254740992.0) < p; }

static uint64_t traffic_below(uint64_t n) { return n ? next_random(model.traffic_rng) % n : 0; }

static uint64_t hash64(uint64_t x) {
  uint64_t s = x;
  return splitmix(&s);
}

// sizes
static int size_shift(int size) {
  static const int shift[] = {12, 16, 21, 30, 39};
  return (size >= SIZE_4K && size <= SIZE_512G) ? shift[size] : SIZE_NONE;
}

static int level_of_size(int size) {
  static const int level[] = {0, 0, 1, 2, 3};
  return level[size];
}

static uint64_t size_bytes(int size) { return 1ull << size_shift(size); }

// sparse memory
static page_t *find_page(uint64_t ppn, bool create) {
  uint32_t bucket = (uint32_t)(hash64(ppn) & (MEM_BUCKETS - 1));
  for (page_t *p = model.buckets[bucket]; p; p = p->next)
    if (p->ppn == ppn) return p;
  if (!create) return NULL;
  page_t *p = (page_t *)calloc(1, sizeof(page_t));
  if (!p) {
    fprintf(stderr, "dkt_model: out of memory\n");
    exit(2);
  }
  p->ppn = ppn;
  p->next = model.buckets[bucket];
  model.buckets[bucket] = p;
  return p;
}

static uint64_t mem_at(uint64_t addr, uint32_t version) {
  page_t *p = find_page(addr >> 12, false);
  if (!p) return 0;
  uint16_t index = (addr >> 3) & (PAGE_WORDS - 1);
  uint64_t value = p->word[index];
  for (history_t *h = p->history; h; h = h->next) {
    if (h->index != index) continue;
    if (h->version <= version || (model.view && model.view[h->version])) break;
    value = h->old;
  }
  return value;
}

uint64_t dkt_model_peek(uint64_t addr) { return mem_at(addr, UINT32_MAX); }

static record_t *find_record(uint64_t addr) {
  uint32_t bucket = (uint32_t)(hash64(addr >> 3) & (REG_BUCKETS - 1));
  for (record_t *r = model.records[bucket]; r; r = r->next)
    if (r->addr == addr) return r;
  return NULL;
}

static void add_record(uint64_t addr, int space, int level, uint64_t va, bool napot) {
  record_t *r = find_record(addr);
  if (!r) {
    uint32_t bucket = (uint32_t)(hash64(addr >> 3) & (REG_BUCKETS - 1));
    r = (record_t *)calloc(1, sizeof(record_t));
    r->addr = addr;
    r->next = model.records[bucket];
    model.records[bucket] = r;
    model.record_count++;
  }
  r->space = space;
  r->level = level;
  r->va = va;
  r->napot = napot;
}

static void track_change(uint64_t addr, uint64_t old, uint64_t value) {
  if (model.version >= model.tracked_capacity) {
    uint32_t capacity = model.tracked_capacity ? 2 * model.tracked_capacity : 1024;
    model.tracked = (tracked_t *)realloc(model.tracked, (size_t)capacity * sizeof(tracked_t));
    model.required = (bool *)realloc(model.required, (size_t)capacity * sizeof(bool));
    model.mixed = (bool *)realloc(model.mixed, (size_t)capacity * sizeof(bool));
    model.tracked_capacity = capacity;
  }
  tracked_t *t = &model.tracked[model.version];
  memset(t, 0, sizeof(*t));
  t->addr = addr;
  t->old = old;
  t->value = value;
}

void dkt_model_poke(uint64_t addr, uint64_t value) {
  addr &= ~7ull;
  page_t *p = find_page(addr >> 12, true);
  uint16_t index = (addr >> 3) & (PAGE_WORDS - 1);
  if (model.sealed) {
    history_t *h = (history_t *)calloc(1, sizeof(history_t));
    change_t *c = (change_t *)calloc(1, sizeof(change_t));
    model.version++;
    h->version = model.version;
    h->index = index;
    h->old = p->word[index];
    h->next = p->history;
    p->history = h;
    c->addr = addr;
    c->old = p->word[index];
    c->value = value;
    c->version = model.version;
    c->next = model.pending;
    model.pending = c;
    track_change(addr, h->old, value);
  }
  p->word[index] = value;
}

// axi error map
void dkt_model_set_error(uint64_t addr, int resp) {
  uint32_t bucket = (uint32_t)(hash64(addr >> 3) & 1023);
  for (error_entry_t *e = model.errors[bucket]; e; e = e->next)
    if (e->addr == (addr & ~7ull)) {
      e->resp = resp;
      return;
    }
  error_entry_t *e = (error_entry_t *)calloc(1, sizeof(error_entry_t));
  e->addr = addr & ~7ull;
  e->resp = resp;
  e->next = model.errors[bucket];
  model.errors[bucket] = e;
}

static int error_of(uint64_t addr) {
  addr &= ~7ull;
  uint32_t bucket = (uint32_t)(hash64(addr >> 3) & 1023);
  for (error_entry_t *e = model.errors[bucket]; e; e = e->next)
    if (e->addr == addr) return e->resp;
  if (model.axi_error <= 0.0) return AXI_OKAY;

  // the 16 entries of a napot range answer alike, so a cached range cannot hide an error
  record_t *r = find_record(addr);
  if (r && r->napot) addr &= ~0x7full;
  uint64_t h = hash64(addr ^ (model.seed * 0x2545f4914f6cdd1dull) ^ 0x5bd1e995ull);
  if ((double)(h >> 11) * (1.0 / 9007199254740992.0) >= model.axi_error) return AXI_OKAY;
  return (h & 1) ? AXI_SLVERR : AXI_DECERR;
}

int dkt_model_read(uint64_t addr, uint64_t *data) {
  int resp = error_of(addr);
  *data = resp == AXI_OKAY ? dkt_model_peek(addr & ~7ull) : 0;
  return resp;
}

// setup
static void free_all(void) {
  for (uint32_t i = 0; i < MEM_BUCKETS; i++) {
    page_t *p = model.buckets[i];
    while (p) {
      page_t *next = p->next;
      history_t *h = p->history;
      while (h) {
        history_t *hn = h->next;
        free(h);
        h = hn;
      }
      free(p);
      p = next;
    }
  }
  for (uint32_t i = 0; i < REG_BUCKETS; i++) {
    record_t *r = model.records[i];
    while (r) {
      record_t *next = r->next;
      free(r);
      r = next;
    }
  }
  for (uint32_t i = 0; i < 1024; i++) {
    error_entry_t *e = model.errors[i];
    while (e) {
      error_entry_t *next = e->next;
      free(e);
      e = next;
    }
  }
  change_t *c = model.pending;
  while (c) {
    change_t *next = c->next;
    free(c);
    c = next;
  }
  free(model.targets);
  for (uint32_t v = 1; v <= model.version && v < model.tracked_capacity; v++) free(model.tracked[v].fences);
  free(model.tracked);
  free(model.required);
  free(model.mixed);
  free(model.fences);
}

void dkt_model_init(uint64_t seed, double malformed, double axi_error) {
  if (model.initialized) free_all();
  memset(&model, 0, sizeof(model));
  model.initialized = true;
  model.seed = seed;
  model.malformed = malformed;
  model.axi_error = axi_error;
  model.host_next = HOST_TABLE_BASE;
  model.pool_hpa_next = POOL_HPA_BASE;
  seed_random(model.rng, seed);
  seed_random(model.traffic_rng, seed ^ 0x7472616666696331ull);
}

void dkt_model_seal(void) { model.sealed = true; }

uint32_t dkt_model_version(void) { return model.version; }

// spaces
static space_t *space_of(int index) {
  if (index < 0 || index >= model.space_count) return NULL;
  return &model.spaces[index];
}

static uint64_t alloc_host_pages(int pages) {
  uint64_t align = pages > 1 ? 0x4000ull : 0x1000ull;
  uint64_t addr = (model.host_next + align - 1) & ~(align - 1);
  model.host_next = addr + (uint64_t)pages * 0x1000ull;
  return addr;
}

static int g_levels(int mode) { return mode == MODE_SV48 ? 4 : 3; }

static int va_bits(const space_t *s) {
  if (s->kind == SPACE_G) return s->mode == MODE_SV48 ? 50 : 41;
  return s->mode == MODE_SV48 ? 48 : 39;
}

int dkt_model_space(int kind, int mode, int g_space, uint32_t id) {
  if (model.space_count >= MAX_SPACES) return -1;
  if (mode != MODE_BARE && mode != MODE_SV39 && mode != MODE_SV48) return -1;
  if (kind == SPACE_VS && !space_of(g_space)) return -1;
  if (kind == SPACE_VS && model.spaces[g_space].kind != SPACE_G) return -1;
  int index = model.space_count++;
  space_t *s = &model.spaces[index];
  memset(s, 0, sizeof(*s));
  s->kind = kind;
  s->mode = mode;
  s->levels = mode == MODE_BARE ? 0 : g_levels(mode);
  s->id = id;
  s->g_space = kind == SPACE_VS ? g_space : -1;
  s->pool_size = SIZE_4K;
  if (mode != MODE_BARE && kind != SPACE_VS) s->root = alloc_host_pages(kind == SPACE_G ? 4 : 1);
  if (kind == SPACE_G && mode != MODE_BARE) s->gpa_next = 1ull << (va_bits(s) - 1);
  return index;
}

void dkt_model_set_pool(int vs_space, int size) {
  space_t *s = space_of(vs_space);
  if (s && size >= SIZE_4K && size <= SIZE_512G) {
    s->pool_size = size;
    s->pool_left = 0;
  }
}

static space_t *g_of(const space_t *s) {
  if (s->kind != SPACE_VS) return NULL;
  space_t *g = &model.spaces[s->g_space];
  return g->mode == MODE_BARE ? NULL : g;
}

static uint64_t alloc_table(int space);

// a vs root comes from the table pool, so it is taken once the pool size is known
static uint64_t root_of(space_t *s) {
  if (s->kind == SPACE_VS && s->mode != MODE_BARE && s->root == 0) s->root = alloc_table((int)(s - model.spaces));
  return s->root;
}

static void context_of(space_t *s, bool *virt, uint64_t *satp, uint64_t *hgatp) {
  *virt = s->kind != SPACE_HOST;
  *satp = 0;
  *hgatp = 0;
  const space_t *g = s->kind == SPACE_G ? s : (s->kind == SPACE_VS ? &model.spaces[s->g_space] : NULL);
  if (s->kind != SPACE_G && s->mode != MODE_BARE)
    *satp = ((uint64_t)s->mode << 60) | ((uint64_t)(s->id & 0xffff) << 44) | (root_of(s) >> 12);
  if (g && g->mode != MODE_BARE)
    *hgatp = ((uint64_t)g->mode << 60) | ((uint64_t)(g->id & 0x3fff) << 44) | (g->root >> 12);
}

uint64_t dkt_model_atp(int space) {
  space_t *s = space_of(space);
  bool virt;
  uint64_t satp, hgatp;
  if (!s) return 0;
  context_of(s, &virt, &satp, &hgatp);
  return s->kind == SPACE_G ? hgatp : satp;
}

int dkt_model_context(int space, bool *virt, uint64_t *satp, uint64_t *hgatp) {
  space_t *s = space_of(space);
  if (!s) return -1;
  context_of(s, virt, satp, hgatp);
  return 0;
}

// raw walks used by the builder, no checks
static uint64_t table_index(const space_t *s, uint64_t va, int level) {
  uint64_t index = va >> (12 + 9 * level);
  bool wide = s->kind == SPACE_G && level == s->levels - 1;
  return index & (wide ? 0x7ffull : 0x1ffull);
}

static bool is_leaf(uint64_t pte) { return (pte & (PTE_R | PTE_X)) != 0; }

static uint64_t pte_ppn(uint64_t pte) { return (pte >> PTE_PPN_SHIFT) & PTE_PPN_MASK; }

static uint64_t raw_leaf_pa(uint64_t pte, int level, uint64_t va) {
  int shift = (pte & PTE_N) ? 16 : 12 + 9 * level;
  uint64_t mask = (1ull << shift) - 1;
  return ((pte_ppn(pte) << 12) & ~mask) | (va & mask);
}

static int raw_walk(space_t *s, uint64_t va, int stop_level, uint64_t *pte_addr, uint64_t *pte_gpa,
                    uint64_t *leaf);

static uint64_t raw_g(space_t *g, uint64_t gpa) {
  if (!g) return gpa;
  uint64_t leaf;
  int level = raw_walk(g, gpa, -1, NULL, NULL, &leaf);
  if (level < 0) return ~0ull;
  return raw_leaf_pa(leaf, level, gpa);
}

// returns the leaf level, or -1, walking down to stop_level at most
static int raw_walk(space_t *s, uint64_t va, int stop_level, uint64_t *pte_addr, uint64_t *pte_gpa,
                    uint64_t *leaf) {
  space_t *g = g_of(s);
  uint64_t table = root_of(s);
  if (s->mode == MODE_BARE) return -1;
  for (int level = s->levels - 1; level >= 0; level--) {
    uint64_t gaddr = table + table_index(s, va, level) * 8;
    uint64_t haddr = raw_g(g, gaddr);
    if (haddr == ~0ull) return -1;
    if (level == stop_level) {
      if (pte_addr) *pte_addr = haddr;
      if (pte_gpa) *pte_gpa = gaddr;
      return level;
    }
    uint64_t pte = dkt_model_peek(haddr);
    if (!(pte & PTE_V)) return -1;
    if (is_leaf(pte)) {
      if (leaf) *leaf = pte;
      if (pte_addr) *pte_addr = haddr;
      if (pte_gpa) *pte_gpa = gaddr;
      return level;
    }
    table = pte_ppn(pte) << 12;
  }
  return -1;
}

uint64_t dkt_model_pte_addr(int space, uint64_t va, int level) {
  space_t *s = space_of(space);
  uint64_t addr = ~0ull;
  if (!s || raw_walk(s, va, level, &addr, NULL, NULL) != level) return ~0ull;
  return addr;
}

uint64_t dkt_model_table_gpa(int space, uint64_t va, int level) {
  space_t *s = space_of(space);
  uint64_t gpa = ~0ull;
  if (!s || raw_walk(s, va, level, NULL, &gpa, NULL) != level) return ~0ull;
  return gpa;
}

int dkt_model_leaf_level(int space, uint64_t va) {
  space_t *s = space_of(space);
  uint64_t leaf;
  if (!s) return -1;
  if (s->kind == SPACE_VS && s->mode == MODE_BARE) s = &model.spaces[s->g_space];
  return raw_walk(s, va, -1, NULL, NULL, &leaf);
}

// table allocation
static int g_map(int g_index, uint64_t gpa, uint64_t hpa, int size, uint64_t attr);

static uint64_t alloc_table(int space) {
  space_t *s = &model.spaces[space];
  if (!g_of(s)) return alloc_host_pages(1);
  if (s->pool_left == 0) {
    space_t *g = g_of(s);
    uint64_t bytes = size_bytes(s->pool_size);
    uint64_t gpa = (g->gpa_next + bytes - 1) & ~(bytes - 1);
    uint64_t hpa = (model.pool_hpa_next + bytes - 1) & ~(bytes - 1);
    if (gpa + bytes > (1ull << va_bits(g))) return ~0ull;
    g->gpa_next = gpa + bytes;
    model.pool_hpa_next = hpa + bytes;
    if (g_map(s->g_space, gpa, hpa, s->pool_size, PTE_R | PTE_W | PTE_U | PTE_A | PTE_D) < 0) return ~0ull;
    s->pool_gpa = gpa;
    s->pool_hpa = hpa;
    s->pool_left = bytes;
  }
  uint64_t gpa = s->pool_gpa;
  s->pool_gpa += 0x1000;
  s->pool_hpa += 0x1000;
  s->pool_left -= 0x1000;
  return gpa;
}

static void write_pte(int space, uint64_t addr, uint64_t value, int level, uint64_t va, bool napot) {
  dkt_model_poke(addr, value);
  add_record(addr, space, level, va, napot);
}

static int map_space(int space, uint64_t va, uint64_t pa, int size, uint64_t attr) {
  space_t *s = &model.spaces[space];
  space_t *g = g_of(s);
  int leaf_level = level_of_size(size);
  if (s->mode == MODE_BARE || leaf_level >= s->levels) return -1;
  if ((va | pa) & (size_bytes(size) - 1)) return -1;

  uint64_t table = root_of(s);
  if (table == ~0ull) return -1;
  for (int level = s->levels - 1; level > leaf_level; level--) {
    uint64_t haddr = raw_g(g, table + table_index(s, va, level) * 8);
    if (haddr == ~0ull) return -1;
    uint64_t pte = dkt_model_peek(haddr);
    if (!(pte & PTE_V)) {
      if (pte != 0) return -1;
      uint64_t next = alloc_table(space);
      if (next == ~0ull) return -1;
      uint64_t mask = ~((1ull << (12 + 9 * level)) - 1);
      write_pte(space, haddr, PTE_V | ((next >> 12) << PTE_PPN_SHIFT), level, va & mask, false);
      table = next;
    } else if (is_leaf(pte)) {
      return -1;
    } else {
      table = pte_ppn(pte) << 12;
    }
  }

  int copies = size == SIZE_64K ? 16 : 1;
  uint64_t first = table_index(s, va, leaf_level) & ~(uint64_t)(copies - 1);
  uint64_t ppn = pa >> 12;
  uint64_t leaf = (attr & ~(PTE_PPN_MASK << PTE_PPN_SHIFT)) | PTE_V;
  if (size == SIZE_64K) {
    ppn = (ppn & ~0xfull) | 0x8;
    leaf |= PTE_N;
  }
  leaf |= (ppn & PTE_PPN_MASK) << PTE_PPN_SHIFT;
  uint64_t haddr[16];
  for (int i = 0; i < copies; i++) {
    haddr[i] = raw_g(g, table + (first + i) * 8);
    if (haddr[i] == ~0ull || dkt_model_peek(haddr[i]) != 0) return -1;
  }
  for (int i = 0; i < copies; i++) {
    uint64_t page_va = (va & ~(size_bytes(size) - 1)) + ((uint64_t)i << 12);
    write_pte(space, haddr[i], leaf, leaf_level, copies > 1 ? page_va : va, copies > 1);
  }
  return 0;
}

static int g_map(int g_index, uint64_t gpa, uint64_t hpa, int size, uint64_t attr) {
  return map_space(g_index, gpa, hpa, size, attr);
}

int dkt_model_map(int space, uint64_t va, uint64_t pa, int size, uint64_t attr) {
  space_t *s = space_of(space);
  if (!s || size < SIZE_4K || size > SIZE_512G) return -1;
  if (s->kind == SPACE_VS && s->mode == MODE_BARE) return dkt_model_map(s->g_space, va, pa, size, attr);
  return map_space(space, va, pa, size, attr);
}

static uint64_t random_va(const space_t *s, int size) {
  int bits = va_bits(s);
  uint64_t align = size_bytes(size);
  if (s->kind == SPACE_G) {
    uint64_t va = below(1ull << (bits - 1)) & ~(align - 1);
    return va;
  }
  uint64_t va = below(1ull << (bits - 1)) & ~(align - 1);
  if (below(4) == 0) va |= ~((1ull << (bits - 1)) - 1);
  return va;
}

static uint64_t random_pa(const space_t *s, int size) {
  uint64_t align = size_bytes(size);
  space_t *g = g_of(s);
  if (g) return below(1ull << (va_bits(g) - 1)) & ~(align - 1);
  return below(1ull << PA_BITS) & ~(align - 1);
}

uint64_t dkt_model_map_random(int space, int size, uint64_t attr) {
  space_t *s = space_of(space);
  if (!s) return ~0ull;
  if (s->kind == SPACE_VS && s->mode == MODE_BARE) return dkt_model_map_random(s->g_space, size, attr);
  if (s->mode == MODE_BARE || level_of_size(size) >= s->levels) return ~0ull;
  for (int attempt = 0; attempt < 200; attempt++) {
    uint64_t va = random_va(s, size);
    uint64_t pa = random_pa(s, size);
    if (map_space(space, va, pa, size, attr) == 0) return va;
  }
  return ~0ull;
}

// g leaf for the final gpa of gva, 1 when one already covers it
int dkt_model_cover(int vs_space, uint64_t gva, int size, uint64_t attr) {
  space_t *s = space_of(vs_space);
  if (!s) return -1;
  int g_index = s->kind == SPACE_G ? vs_space : s->g_space;
  if (s->kind == SPACE_HOST || g_index < 0 || model.spaces[g_index].mode == MODE_BARE) return 0;
  space_t *g = &model.spaces[g_index];
  uint64_t gpa = gva;
  if (s->kind == SPACE_VS && s->mode != MODE_BARE) {
    uint64_t leaf;
    int level = raw_walk(s, gva, -1, NULL, NULL, &leaf);
    if (level < 0) return -1;
    gpa = raw_leaf_pa(leaf, level, gva);
  }
  if (gpa >> va_bits(g)) return -1;
  if (raw_g(g, gpa) != ~0ull) return 1;
  uint64_t align = size_bytes(size);
  uint64_t hpa = below(1ull << PA_BITS) & ~(align - 1);
  return g_map(g_index, gpa & ~(align - 1), hpa, size, attr);
}

uint64_t dkt_model_random_attr(int kind) {
  uint64_t attr = PTE_R;
  if (kind == SPACE_G) {
    if (below(8) == 0) attr = below(2) ? PTE_X : PTE_R;
    if (below(4)) attr |= PTE_W | PTE_R;
    if (below(3)) attr |= PTE_X;
    attr |= PTE_U | PTE_A;
    if (below(8)) attr |= PTE_D;
  } else {
    if (below(10) == 0) attr = PTE_X;
    if (below(3)) attr |= PTE_W | PTE_R;
    if (below(2)) attr |= PTE_X;
    if (below(2)) attr |= PTE_U;
    if (below(40)) attr |= PTE_A;
    if (below(6)) attr |= PTE_D;
  }
  uint64_t pbmt = below(10);
  if (pbmt >= 8) attr |= (pbmt - 7) << PTE_PBMT_SHIFT;
  return attr;
}

// translation
typedef struct {
  const dkt_request *req;
  uint32_t version;
  bool trace;
  int refs;
  int status;
  uint64_t gpa;
  bool implicit_access;
  int g_mode;
  uint64_t g_root;
} walk_t;

typedef struct {
  uint64_t pa;
  int shift;
  bool r, w, x, u;
  int pbmt;
} stage_t;

int dkt_model_cause(int status, int access, bool hlvx) {
  int kind = hlvx ? ACC_LOAD : access;
  switch (status) {
    case RESP_PAGE_FAULT: return kind == ACC_EXEC ? 12 : kind == ACC_STORE ? 15 : 13;
    case RESP_GUEST_PAGE_FAULT: return kind == ACC_EXEC ? 20 : kind == ACC_STORE ? 23 : 21;
    case RESP_ACCESS_FAULT: return kind == ACC_EXEC ? 1 : kind == ACC_STORE ? 7 : 5;
    default: return 0;
  }
}

static void note_read(uint64_t addr) {
  for (int k = 0; k < model.read_count; k++)
    if (model.read_words[k] == addr) return;
  if (model.read_count < MAX_READ_WORDS) model.read_words[model.read_count++] = addr;
}

static bool fetch(walk_t *w, uint64_t addr, uint64_t *pte) {
  w->refs++;
  *pte = mem_at(addr, w->version);
  if (model.walk_order && w->refs <= model.walk_order_max) model.walk_order[w->refs - 1] = addr & ~7ull;
  if (model.log_reads) note_read(addr);
  if (w->trace)
    printf("  model: read %2d at %014llx gives %016llx%s\n", w->refs, (unsigned long long)addr,
           (unsigned long long)*pte, error_of(addr) != AXI_OKAY ? " with an error response" : "");
  if (error_of(addr) != AXI_OKAY) {
    w->status = RESP_ACCESS_FAULT;
    return false;
  }
  return true;
}

// 0 pointer, 1 leaf, -1 malformed
static int pte_check(uint64_t pte, int level, bool g_stage) {
  uint64_t pbmt = (pte >> PTE_PBMT_SHIFT) & 3;
  bool r = pte & PTE_R, w = pte & PTE_W, x = pte & PTE_X;
  if (!(pte & PTE_V) || (pte & PTE_RESERVED) || pbmt == 3 || (!r && w)) return -1;
  if (!r && !x) {
    if (pbmt || (pte & (PTE_N | PTE_D | PTE_A | PTE_U)) || level == 0) return -1;
    return 0;
  }
  if ((pte & PTE_N) && (level != 0 || (pte_ppn(pte) & 0xf) != 0x8)) return -1;
  if (level > 0 && (pte_ppn(pte) & ((1ull << (9 * level)) - 1))) return -1;
  if (!(pte & PTE_A)) return -1;
  if (g_stage && !(pte & PTE_U)) return -1;
  return 1;
}

static void leaf_stage(uint64_t pte, int level, uint64_t va, stage_t *out) {
  out->pa = raw_leaf_pa(pte, level, va);
  out->shift = (pte & PTE_N) ? 16 : 12 + 9 * level;
  out->r = pte & PTE_R;
  out->w = pte & PTE_W;
  out->x = pte & PTE_X;
  out->u = pte & PTE_U;
  out->pbmt = (pte >> PTE_PBMT_SHIFT) & 3;
}

static void guest_fault(walk_t *w, uint64_t gpa, bool implicit_access) {
  if (w->trace)
    printf("  model: guest-page fault at gpa %llx%s\n", (unsigned long long)gpa,
           implicit_access ? " on an implicit access" : "");
  w->status = RESP_GUEST_PAGE_FAULT;
  w->gpa = gpa;
  w->implicit_access = implicit_access;
}

static void page_fault(walk_t *w) {
  if (w->trace) printf("  model: page fault\n");
  w->status = RESP_PAGE_FAULT;
}

static bool g_stage(walk_t *w, uint64_t gpa, bool implicit_access, stage_t *out) {
  const dkt_request *req = w->req;
  if (w->g_mode == MODE_BARE) {
    out->pa = gpa;
    out->shift = SIZE_NONE;
    out->r = out->w = out->x = out->u = true;
    out->pbmt = 0;
    return true;
  }
  int levels = g_levels(w->g_mode);
  int bits = w->g_mode == MODE_SV48 ? 50 : 41;
  if (gpa >> bits) {
    guest_fault(w, gpa, implicit_access);
    return false;
  }

  uint64_t table = w->g_root;
  uint64_t pte = 0;
  int level;
  for (level = levels - 1; level >= 0; level--) {
    uint64_t index = (gpa >> (12 + 9 * level)) & (level == levels - 1 ? 0x7ffull : 0x1ffull);
    if (!fetch(w, table + index * 8, &pte)) return false;
    int kind = pte_check(pte, level, true);
    if (kind < 0) {
      guest_fault(w, gpa, implicit_access);
      return false;
    }
    if (kind == 1) break;
    table = pte_ppn(pte) << 12;
  }

  bool r = pte & PTE_R, wr = pte & PTE_W, x = pte & PTE_X, d = pte & PTE_D;
  bool allowed;
  if (implicit_access) {
    allowed = r;
  } else if (req->hlvx) {
    allowed = x;
  } else if (req->access == ACC_LOAD) {
    allowed = r || (x && req->mxr);
  } else if (req->access == ACC_STORE) {
    allowed = wr && d;
  } else {
    allowed = x;
  }
  if (!allowed) {
    guest_fault(w, gpa, implicit_access);
    return false;
  }
  leaf_stage(pte, level, gpa, out);
  return true;
}

static bool vs_stage(walk_t *w, int mode, uint64_t root, stage_t *out) {
  const dkt_request *req = w->req;
  uint64_t va = req->rs1;
  if (mode == MODE_BARE) {
    out->pa = va;
    out->shift = SIZE_NONE;
    out->r = out->w = out->x = out->u = true;
    out->pbmt = 0;
    return true;
  }
  int levels = g_levels(mode);
  int bits = mode == MODE_SV48 ? 48 : 39;
  if ((uint64_t)((int64_t)(va << (64 - bits)) >> (64 - bits)) != va) {
    page_fault(w);
    return false;
  }

  uint64_t table = root;
  uint64_t pte = 0;
  int level;
  for (level = levels - 1; level >= 0; level--) {
    uint64_t pte_gpa = table + ((va >> (12 + 9 * level)) & 0x1ff) * 8;
    stage_t g;
    if (!g_stage(w, pte_gpa, true, &g)) return false;
    if (!fetch(w, g.pa, &pte)) return false;
    int kind = pte_check(pte, level, false);
    if (kind < 0) {
      page_fault(w);
      return false;
    }
    if (kind == 1) break;
    table = pte_ppn(pte) << 12;
  }

  bool r = pte & PTE_R, wr = pte & PTE_W, x = pte & PTE_X, u = pte & PTE_U, d = pte & PTE_D;
  bool mxr = req->mxr || (req->virt && req->vmxr);
  bool allowed;
  if (!req->priv_s) {
    allowed = u;
  } else {
    allowed = !u || (req->access != ACC_EXEC && req->sum);
  }
  if (req->hlvx) {
    allowed = allowed && x;
  } else if (req->access == ACC_LOAD) {
    allowed = allowed && (r || (x && mxr));
  } else if (req->access == ACC_STORE) {
    allowed = allowed && wr && d;
  } else {
    allowed = allowed && x;
  }
  if (!allowed) {
    page_fault(w);
    return false;
  }
  leaf_stage(pte, level, va, out);
  return true;
}

static int size_code(int shift) {
  if (shift >= 30) return SIZE_1G;
  if (shift >= 21) return SIZE_2M;
  if (shift >= 16) return SIZE_64K;
  return SIZE_4K;
}

static void translate(const dkt_request *req, uint32_t version, bool trace, dkt_response *resp) {
  walk_t w;
  memset(&w, 0, sizeof(w));
  memset(resp, 0, sizeof(*resp));
  w.req = req;
  w.version = version;
  w.trace = trace;

  int vs_mode = (int)(req->satp >> 60);
  uint64_t vs_root = (req->satp & PTE_PPN_MASK) << 12;
  w.g_mode = req->virt ? (int)(req->hgatp >> 60) : MODE_BARE;
  w.g_root = (req->hgatp & PTE_PPN_MASK) << 12;
  if (vs_mode != MODE_SV39 && vs_mode != MODE_SV48) vs_mode = MODE_BARE;
  if (w.g_mode != MODE_SV39 && w.g_mode != MODE_SV48) w.g_mode = MODE_BARE;

  // identity
  if (vs_mode == MODE_BARE && w.g_mode == MODE_BARE) {
    if (req->rs1 >> PA_BITS) {
      resp->status = RESP_ACCESS_FAULT;
      resp->cause = dkt_model_cause(resp->status, req->access, req->hlvx);
      return;
    }
    resp->status = RESP_OK;
    resp->ppn = req->rs1 >> 12;
    resp->size = SIZE_4K;
    resp->perm = 0xf;
    return;
  }

  stage_t vs, g;
  bool ok = vs_stage(&w, vs_mode, vs_root, &vs) && g_stage(&w, vs.pa, false, &g);
  resp->refs = w.refs;
  if (!ok) {
    resp->status = w.status;
    resp->cause = dkt_model_cause(w.status, req->access, req->hlvx);
    if (w.status == RESP_GUEST_PAGE_FAULT) {
      resp->gpa = w.gpa;
      resp->implicit_access = w.implicit_access;
    }
    return;
  }
  int shift = vs.shift < g.shift ? vs.shift : g.shift;
  resp->status = RESP_OK;
  resp->ppn = (g.pa >> 12) & PTE_PPN_MASK;
  resp->size = size_code(shift);
  resp->perm = ((vs.r && g.r) << 3) | ((vs.w && g.w) << 2) | ((vs.x && g.x) << 1) | vs.u;
  resp->pbmt = vs.pbmt ? vs.pbmt : g.pbmt;
}

void dkt_model_translate(const dkt_request *req, uint32_t version, dkt_response *resp) {
  translate(req, version, false, resp);
}

int dkt_model_walk_reads(const dkt_request *req, uint32_t version, uint64_t *addrs, int max) {
  dkt_response resp;
  model.walk_order = addrs;
  model.walk_order_max = max;
  translate(req, version, false, &resp);
  model.walk_order = NULL;
  model.walk_order_max = 0;
  return resp.refs;
}

void dkt_model_explain(const dkt_request *req, uint32_t version) {
  dkt_response resp;
  translate(req, version, true, &resp);
}

// fences
static bool fence_covers(const dkt_request *req, uint64_t addr, uint64_t old, uint64_t value) {
  record_t *r = find_record(addr);
  if (!r) return true;
  const space_t *s = &model.spaces[r->space];
  int op = req->op;
  uint32_t vmid = (uint32_t)((req->hgatp >> 44) & 0x3fff);
  if (op == OP_SFENCE_VMA && req->virt) op = OP_HFENCE_VVMA;

  uint64_t address = req->rs1;
  int kind;
  if (op == OP_SFENCE_VMA) {
    kind = SPACE_HOST;
  } else if (op == OP_HFENCE_VVMA) {
    kind = SPACE_VS;
  } else {
    kind = SPACE_G;
    address = req->rs1 << 2;
  }
  // every combined translation of the vmid dies, so a vs leaf change becomes visible as well
  if (kind == SPACE_G && s->kind == SPACE_VS) {
    bool old_leaf = !(old & PTE_V) || is_leaf(old);
    bool new_leaf = !(value & PTE_V) || is_leaf(value);
    if (!old_leaf || !new_leaf) return false;
    return req->rs2_x0 || model.spaces[s->g_space].id == (req->rs2 & 0x3fff);
  }
  if (s->kind != kind) return false;
  if (kind == SPACE_VS && model.spaces[s->g_space].id != vmid) return false;

  bool global = ((old | value) & PTE_G) && (is_leaf(old) || is_leaf(value));
  if (!req->rs2_x0) {
    if (kind == SPACE_G && s->id != (req->rs2 & 0x3fff)) return false;
    if (kind != SPACE_G && (s->id != (req->rs2 & 0xffff) || global)) return false;
  }
  if (!req->rs1_x0) {
    bool old_leaf = !(old & PTE_V) || is_leaf(old);
    bool new_leaf = !(value & PTE_V) || is_leaf(value);
    if (!old_leaf || !new_leaf) return false;
    int shift = ((old | value) & PTE_N) ? 16 : 12 + 9 * r->level;
    if ((address >> shift) != (r->va >> shift)) return false;
  }
  return true;
}

bool dkt_model_covers(const dkt_request *req, uint64_t addr, uint64_t value) {
  return fence_covers(req, addr & ~7ull, dkt_model_peek(addr & ~7ull), value);
}

int dkt_model_fence(const dkt_request *req) {
  change_t **link = &model.pending;
  int left = 0;
  while (*link) {
    change_t *c = *link;
    if (fence_covers(req, c->addr, c->old, c->value)) {
      *link = c->next;
      free(c);
    } else {
      left++;
      link = &c->next;
    }
  }
  return left;
}

// fences at the instance boundary
static bool context_fence(const dkt_request *req) { return req->rs1_x0 || req->op == OP_HFENCE_GVMA; }

int dkt_model_fence_issue(int instance, const dkt_request *req, int64_t cycle) {
  if (model.fence_count == model.fence_capacity) {
    model.fence_capacity = model.fence_capacity ? 2 * model.fence_capacity : 256;
    model.fences = (fence_t *)realloc(model.fences, (size_t)model.fence_capacity * sizeof(fence_t));
  }
  int id = model.fence_count++;
  fence_t *f = &model.fences[id];
  f->req = *req;
  f->instance = instance;
  f->context = context_fence(req);
  f->handshake = cycle;
  f->effect = f->context ? cycle + 2 : -1;
  f->answer = -1;
  for (uint32_t v = 1; v <= model.version; v++) {
    tracked_t *t = &model.tracked[v];
    if (!fence_covers(req, t->addr, t->old, t->value)) continue;
    if (t->fence_count == t->fence_capacity) {
      t->fence_capacity = t->fence_capacity ? 2 * t->fence_capacity : 4;
      t->fences = (int *)realloc(t->fences, (size_t)t->fence_capacity * sizeof(int));
    }
    t->fences[t->fence_count++] = id;
  }
  return id;
}

void dkt_model_fence_answer(int fence, int64_t cycle) {
  if (fence >= 0 && fence < model.fence_count && model.fences[fence].answer < 0) model.fences[fence].answer = cycle;
}

// A context fence that meets an epoch floor is parked and takes effect at a retry that the ports
// do not show, so it binds from its answer until the testbench reports that retry.
void dkt_model_fence_parked(int fence) {
  if (fence >= 0 && fence < model.fence_count && model.fences[fence].context) model.fences[fence].effect = -1;
}

void dkt_model_fence_effect(int fence, int64_t cycle) {
  if (fence >= 0 && fence < model.fence_count && model.fences[fence].context) model.fences[fence].effect = cycle;
}

int64_t dkt_model_fence_effect_cycle(int fence) {
  return fence >= 0 && fence < model.fence_count ? model.fences[fence].effect : -1;
}

int dkt_model_fence_count(void) { return model.fence_count; }

bool dkt_model_fence_info(int fence, int *instance, dkt_request *req, int64_t *handshake, int64_t *answer) {
  if (fence < 0 || fence >= model.fence_count) return false;
  const fence_t *f = &model.fences[fence];
  *instance = f->instance;
  *req = f->req;
  *handshake = f->handshake;
  *answer = f->answer;
  return true;
}

int dkt_model_uncovered(void) {
  int count = 0;
  for (uint32_t v = 1; v <= model.version; v++) count += model.tracked[v].fence_count == 0;
  return count;
}

int dkt_model_covering_fence(uint32_t version) {
  if (version < 1 || version > model.version || model.tracked[version].fence_count == 0) return -1;
  return model.tracked[version].fences[0];
}

// a context fence binds its own instance from the cycle it takes effect (its handshake plus two,
// or its retry plus two when it was parked), and every fence binds each instance it reaches from
// its answer on, because an old answer must be accepted before that
static bool binds_early(const fence_t *f, int instance, int64_t accept) {
  return f->context && f->instance == instance && f->effect >= 0 && accept >= f->effect;
}

static bool fence_binds(const fence_t *f, int instance, int64_t accept, int64_t answer) {
  if (!f->req.broadcast && f->instance != instance) return false;
  if (binds_early(f, instance, accept)) return true;
  return f->answer >= 0 && answer >= f->answer;
}

static bool change_bound(uint32_t version, int instance, int64_t accept, int64_t answer) {
  const tracked_t *t = &model.tracked[version];
  for (int k = 0; k < t->fence_count; k++)
    if (fence_binds(&model.fences[t->fences[k]], instance, accept, answer)) return true;
  return false;
}

static bool answered_before(uint32_t version, int instance, int64_t answer) {
  const tracked_t *t = &model.tracked[version];
  for (int k = 0; k < t->fence_count; k++) {
    const fence_t *f = &model.fences[t->fences[k]];
    if ((f->req.broadcast || f->instance == instance) && f->answer >= 0 && f->answer <= answer) return true;
  }
  return false;
}

static bool same_response(const dkt_response *a, const dkt_response *b) {
  return a->status == b->status && a->cause == b->cause && a->ppn == b->ppn && a->size == b->size &&
         a->perm == b->perm && a->pbmt == b->pbmt && a->gpa == b->gpa && a->implicit_access == b->implicit_access;
}

// marks the changes that a check must see and returns the first one it may leave out
static uint32_t bind_changes(int instance, int64_t accept, int64_t answer) {
  uint32_t first = 0;
  uint32_t settled = 0;
  if (instance >= 0 && instance < MAX_INSTANCES) {
    if (answer < model.last_answer[instance]) model.settled[instance] = 0;
    model.last_answer[instance] = answer;
    while (model.settled[instance] < model.version && answered_before(model.settled[instance] + 1, instance, answer))
      model.settled[instance]++;
    settled = model.settled[instance];
  }
  for (uint32_t v = 1; v <= model.version; v++) {
    model.required[v] = v <= settled || change_bound(v, instance, accept, answer);
    if (!model.required[v] && first == 0) first = v;
  }
  return first ? first : model.version + 1;
}

// the bound changes that the matching old view leaves out, with the fence that binds each
static void explain_binding(int instance, int64_t accept, int64_t answer, uint32_t matched) {
  int shown = 0;
  for (uint32_t v = matched + 1; v <= model.version && shown < 4; v++) {
    const tracked_t *t = &model.tracked[v];
    for (int k = 0; k < t->fence_count; k++) {
      const fence_t *f = &model.fences[t->fences[k]];
      if (!fence_binds(f, instance, accept, answer)) continue;
      bool early = binds_early(f, instance, accept);
      const char *through = !early                          ? "its answer"
                            : f->effect == f->handshake + 2 ? "its handshake plus two"
                                                            : "its retry plus two";
      printf("  model: change %u at %014llx bound by fence %d (op %d rs1_x0 %d rs2_x0 %d broadcast %d, instance %d, "
             "handshake %lld, effect %lld, answer %lld) through %s\n",
             v, (unsigned long long)t->addr, t->fences[k], f->req.op, f->req.rs1_x0, f->req.rs2_x0, f->req.broadcast,
             f->instance, (long long)f->handshake, (long long)f->effect, (long long)f->answer, through);
      shown++;
      break;
    }
  }
  fflush(stdout);
}

static bool was_read(uint64_t addr) {
  for (int k = 0; k < model.read_count; k++)
    if (model.read_words[k] == addr) return true;
  return false;
}

// Each entry may show its old or new value until a fence binds its change, so a walk can use a
// new entry together with an older one whose change came first. Every subset of the free
// changes at the words that the walk reads is tried, growing the set while new words are read.
static bool mixed_views(const dkt_request *req, const dkt_response *seen, uint32_t *version) {
  uint32_t chosen[MAX_FREE_CHANGES];
  int count = 0;
  bool found = false;
  dkt_response resp;

  model.read_count = 0;
  model.log_reads = true;
  model.view = NULL;
  translate(req, model.version, false, &resp);
  model.view = model.required;
  translate(req, 0, false, &resp);

  for (bool grown = true; grown && !found;) {
    grown = false;
    for (uint32_t v = 1; v <= model.version; v++) {
      bool known = false;
      if (model.required[v] || !was_read(model.tracked[v].addr)) continue;
      for (int k = 0; k < count; k++) known |= chosen[k] == v;
      if (known) continue;
      if (count == MAX_FREE_CHANGES) {
        printf("  model: more than %d free changes at the words read, mixed views not tried\n", MAX_FREE_CHANGES);
        fflush(stdout);
        model.log_reads = false;
        model.view = NULL;
        return false;
      }
      chosen[count++] = v;
      grown = true;
    }
    if (!grown) break;
    model.view = model.mixed;
    for (uint32_t mask = 0; mask < (1u << count) && !found; mask++) {
      memcpy(model.mixed, model.required, (size_t)(model.version + 1) * sizeof(bool));
      for (int k = 0; k < count; k++)
        if ((mask >> k) & 1) model.mixed[chosen[k]] = true;
      translate(req, 0, false, &resp);
      found = same_response(&resp, seen);
    }
  }
  model.log_reads = false;
  model.view = NULL;

  // the version reported is the newest one whose changes all show
  if (found) {
    uint32_t w = 0;
    while (w < model.version && model.mixed[w + 1]) w++;
    *version = w;
    printf("  model: mixed view");
    for (int k = 0; k < count; k++)
      printf("%s change %u at %014llx %s", k ? "," : "", chosen[k], (unsigned long long)model.tracked[chosen[k]].addr,
             model.mixed[chosen[k]] ? "shown" : "hidden");
    printf("\n");
    fflush(stdout);
  }
  return found;
}

// newest view first; 1 when an allowed view matches, 0 when none does, -1 when only a view that
// a bound fence forbids matches
int dkt_model_check(int instance, const dkt_request *req, int64_t accept, int64_t answer, const dkt_response *seen,
                    dkt_response *expected, uint32_t *version) {
  dkt_response resp;
  translate(req, model.version, false, expected);
  *version = model.version;
  if (same_response(expected, seen)) return 1;

  // views below the first free change equal the one at it
  uint32_t first = bind_changes(instance, accept, answer);
  model.view = model.required;
  for (uint32_t w = model.version; w-- > 0 && w + 1 >= first;) {
    translate(req, w, false, &resp);
    if (same_response(&resp, seen)) {
      model.view = NULL;
      *version = w;
      return 1;
    }
  }
  model.view = NULL;
  if (mixed_views(req, seen, version)) return 1;
  for (uint32_t w = model.version; w-- > 0;) {
    translate(req, w, false, &resp);
    if (same_response(&resp, seen)) {
      *version = w;
      explain_binding(instance, accept, answer, w);
      return -1;
    }
  }
  return 0;
}

// random world
static void add_target(int space, uint64_t va) {
  if (model.target_count == model.target_capacity) {
    model.target_capacity = model.target_capacity ? 2 * model.target_capacity : 1024;
    model.targets = (target_t *)realloc(model.targets, (size_t)model.target_capacity * sizeof(target_t));
  }
  model.targets[model.target_count].space = space;
  model.targets[model.target_count].va = va;
  model.target_count++;
}

static int random_size(const space_t *s) {
  static const int weight[] = {40, 20, 20, 15, 5};
  int levels = s->kind == SPACE_VS && s->mode == MODE_BARE ? model.spaces[s->g_space].levels : s->levels;
  int top = levels == 4 ? SIZE_512G : SIZE_1G;
  for (;;) {
    int pick = (int)below(100), size = 0;
    while (pick >= weight[size]) pick -= weight[size++];
    if (size <= top) return size;
  }
}

static uint64_t page_in(uint64_t base, int size) {
  uint64_t pages = size_bytes(size) >> 12;
  uint64_t offset = below(4) == 0 ? below(pages) : below(pages < 4 ? pages : 4);
  return base + (offset << 12);
}

static uint64_t corrupt(uint64_t pte, const record_t *r) {
  const space_t *s = &model.spaces[r->space];
  bool leaf = is_leaf(pte);
  bool g_active = s->kind == SPACE_VS && g_of(s);
  for (;;) {
    switch (below(12)) {
      case 0: return pte & ~PTE_V;
      case 1: return (pte & ~PTE_R) | PTE_W;
      case 2: return pte | (1ull << (54 + below(7)));
      case 3: return pte | (3ull << PTE_PBMT_SHIFT);
      case 4:
        if (leaf) break;
        {
          static const uint64_t bits[] = {1ull << PTE_PBMT_SHIFT, 2ull << PTE_PBMT_SHIFT, PTE_N, PTE_D, PTE_A, PTE_U};
          return pte | bits[below(6)];
        }
      case 5:
        if (!leaf) break;
        if (r->level > 0) return pte | PTE_N;
        {
          uint64_t low = below(15);
          low += low >= 8;
          return (pte & ~(0xfull << PTE_PPN_SHIFT)) | PTE_N | (low << PTE_PPN_SHIFT);
        }
      case 6:
        if (!leaf || r->level == 0) break;
        return pte | ((1ull << below(9 * r->level)) << PTE_PPN_SHIFT);
      case 7:
        if (!leaf) break;
        return pte & ~PTE_A;
      case 8:
        if (!leaf || s->kind != SPACE_G) break;
        return pte & ~PTE_U;
      case 9:
        if (!g_active) break;
        return pte | ((1ull << (below(4) + 40)) << PTE_PPN_SHIFT);
      case 10:
        if (!leaf || r->level != 0) break;
        return pte & ~(PTE_R | PTE_W | PTE_X | PTE_A | PTE_D | PTE_U | PTE_N | (3ull << PTE_PBMT_SHIFT));
      case 11:
        if (leaf) break;
        return (pte & ~(PTE_PPN_MASK << PTE_PPN_SHIFT)) | ((below(1ull << 30)) << PTE_PPN_SHIFT);
      default: break;
    }
  }
}

static int corrupt_tables(void) {
  int corrupted = 0;
  if (model.malformed <= 0.0) return 0;
  for (uint32_t i = 0; i < REG_BUCKETS; i++)
    for (record_t *r = model.records[i]; r; r = r->next) {
      // a napot range is corrupted as a whole, because a cached range hides its other entries
      if (r->napot && (r->addr & 0x78)) continue;
      if (!chance(model.malformed)) continue;
      uint64_t value = corrupt(dkt_model_peek(r->addr), r);
      for (int k = 0; k < (r->napot ? 16 : 1); k++) dkt_model_poke(r->addr + 8ull * k, value);
      corrupted++;
    }
  return corrupted;
}

static void populate(int space, int maps, int pages) {
  space_t *s = &model.spaces[space];
  bool translated = s->mode != MODE_BARE || (s->kind == SPACE_VS && model.spaces[s->g_space].mode != MODE_BARE);
  model.contexts[model.context_count++] = space;
  if (!translated) return;
  for (int m = 0; m < maps; m++) {
    int size = random_size(s);
    int kind = s->mode == MODE_BARE ? SPACE_G : s->kind;
    uint64_t attr = dkt_model_random_attr(kind);
    uint64_t va;
    if (s->kind == SPACE_VS && s->mode != MODE_BARE && g_of(s) && below(50) == 0) {
      const space_t *g = g_of(s);
      va = random_va(s, size);
      uint64_t gpa = ((1ull << va_bits(g)) + (below(1ull << 20) << 30)) & ~(size_bytes(size) - 1);
      if (dkt_model_map(space, va, gpa, size, attr) < 0) continue;
    } else {
      va = dkt_model_map_random(space, size, attr);
      if (va == ~0ull) continue;
    }
    for (int p = 0; p < pages; p++) {
      uint64_t page = page_in(va, size);
      dkt_model_cover(space, page, random_size(&model.spaces[s->g_space >= 0 ? s->g_space : space]),
                      dkt_model_random_attr(SPACE_G));
      add_target(space, page);
    }
  }
}

int dkt_model_build_world(int vms, int maps_per_space, int pages_per_map) {
  static const int modes[] = {MODE_BARE, MODE_SV39, MODE_SV48};
  int host_bare = dkt_model_space(SPACE_HOST, MODE_BARE, -1, 0);
  populate(host_bare, 0, 0);
  for (int i = 1; i < 3; i++) populate(dkt_model_space(SPACE_HOST, modes[i], -1, (uint32_t)(0x100 * i + below(0x100))), maps_per_space, pages_per_map);

  for (int v = 0; v < vms; v++) {
    int g_mode = modes[v % 3];
    uint32_t vmid = g_mode == MODE_BARE ? 0 : (uint32_t)(1 + v + 64 * below(200));
    if (g_mode == MODE_BARE && v >= 3) continue;
    int g = dkt_model_space(SPACE_G, g_mode, -1, vmid);
    for (int k = 0; k < 4; k++) {
      int vs_mode = modes[k < 3 ? k : 1];
      uint32_t asid = vs_mode == MODE_BARE ? 0 : (uint32_t)(k + 16 * below(4096));
      if (vs_mode == MODE_BARE && g_mode == MODE_BARE) {
        populate(dkt_model_space(SPACE_VS, MODE_BARE, g, 0), 0, 0);
        continue;
      }
      int vs = dkt_model_space(SPACE_VS, vs_mode, g, asid);
      if (vs < 0) return -1;
      dkt_model_set_pool(vs, (int)below(g_mode == MODE_SV48 ? 5 : 4));
      populate(vs, maps_per_space, pages_per_map);
    }
  }
  corrupt_tables();
  return model.target_count;
}

int dkt_model_target_count(void) { return model.target_count; }

int dkt_model_target(int index, int *space, int *g_space, uint64_t *va) {
  if (index < 0 || index >= model.target_count) return -1;
  *space = model.targets[index].space;
  *va = model.targets[index].va;
  const space_t *s = &model.spaces[*space];
  *g_space = s->kind == SPACE_VS ? s->g_space : -1;
  return s->kind;
}

// tables built by the testbench itself, corrupted at the rate given to dkt_model_init
int dkt_model_corrupt_tables(int *entries) {
  *entries = 0;
  for (uint32_t i = 0; i < REG_BUCKETS; i++)
    for (record_t *r = model.records[i]; r; r = r->next)
      if (!(r->napot && (r->addr & 0x78))) (*entries)++;
  return corrupt_tables();
}

static void fill_context(dkt_request *req, int space) {
  context_of(&model.spaces[space], &req->virt, &req->satp, &req->hgatp);
}

void dkt_model_random_request(int core, dkt_request *req) {
  memset(req, 0, sizeof(*req));
  req->op = OP_TRANSLATE;
  uint64_t pick = traffic_below(1000);
  int c = core & (NUM_CORES - 1);

  if (pick < 20 || model.target_count == 0) {
    int space = model.contexts[traffic_below(model.context_count)];
    fill_context(req, space);
    req->rs1 = next_random(model.traffic_rng) >> (traffic_below(4) == 0 ? 0 : 8);
    if (traffic_below(2)) req->rs1 &= (1ull << 40) - 1;
  } else if (pick < 60) {
    int space = model.contexts[traffic_below(model.context_count)];
    fill_context(req, space);
    req->rs1 = next_random(model.traffic_rng) & ((1ull << 38) - 1);
    if (traffic_below(3) == 0) req->rs1 |= ~((1ull << 38) - 1);
    if (traffic_below(10) == 0) req->rs1 ^= 1ull << (38 + traffic_below(26));
  } else {
    target_t t;
    if (model.recent_count[c] > 0 && traffic_below(10) < 7) {
      t = model.recent[c][traffic_below(model.recent_count[c])];
    } else {
      t = model.targets[traffic_below(model.target_count)];
      if (model.recent_count[c] < RECENT_TARGETS)
        model.recent[c][model.recent_count[c]++] = t;
      else
        model.recent[c][traffic_below(RECENT_TARGETS)] = t;
    }
    fill_context(req, t.space);
    req->rs1 = t.va | traffic_below(0x1000);
  }

  // access and status bits
  uint64_t access = traffic_below(20);
  req->access = access < 11 ? ACC_LOAD : access < 17 ? ACC_STORE : ACC_EXEC;
  req->priv_s = traffic_below(5) < 3;
  req->sum = traffic_below(2);
  req->mxr = traffic_below(5) == 0;
  req->vmxr = traffic_below(5) == 0;
  req->hlvx = req->virt && req->access == ACC_LOAD && traffic_below(20) == 0;
  if (!req->virt && model.space_count > 0 && traffic_below(2)) {
    bool virt;
    uint64_t satp, hgatp;
    context_of(&model.spaces[traffic_below(model.space_count)], &virt, &satp, &hgatp);
    req->hgatp = hgatp;
  }
}
