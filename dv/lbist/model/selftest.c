#include "hlsc_lbist_phase.h"
#include "hlsc_lbist_ref.h"

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#define X 2 /* unknown in the slow model */

static int failures;
static int checks;
static uint64_t rng_state = 0x4C42010000000001ull;

static void expect(int ok, const char *what) {
  checks++;
  if (!ok) {
    failures++;
    printf("FAIL %s\n", what);
  }
}

static unsigned rnd(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (unsigned)(rng_state >> 11);
}

static int popcount(unsigned x) {
  int n = 0;
  for (; x; x &= x - 1) n++;
  return n;
}

/* SLOW MODEL: own table reader, bit arrays and three-valued gates */
typedef struct {
  int flops, gates, unknowns, chains, len;
  int *kind, *in0, *in1, *drive;
  unsigned char *unknown;
} net_t;

typedef struct {
  int chains, len, channels, prpg_w, misr_w;
  int fault_kind, fault_node;
  int dead; /* scan-out held at 0 */
  unsigned char mask[1024];
} cfg_t;

static int read_net(const char *path, net_t *net) {
  FILE *file = fopen(path, "r");
  int c;
  if (!file) return 1;
  while ((c = fgetc(file)) != '\n' && c != EOF) {
  }
  if (fscanf(file, "%d %d %d %d %d", &net->flops, &net->gates, &net->unknowns, &net->chains,
             &net->len) != 5) {
    fclose(file);
    return 1;
  }
  net->kind = malloc(sizeof(int) * (size_t)net->gates);
  net->in0 = malloc(sizeof(int) * (size_t)net->gates);
  net->in1 = malloc(sizeof(int) * (size_t)net->gates);
  net->drive = malloc(sizeof(int) * (size_t)net->flops);
  net->unknown = calloc((size_t)net->flops, 1);
  for (int g = 0; g < net->gates; g++)
    if (fscanf(file, "%d %d %d", &net->kind[g], &net->in0[g], &net->in1[g]) != 3) return 1;
  for (int f = 0; f < net->flops; f++)
    if (fscanf(file, "%d", &net->drive[f]) != 1) return 1;
  for (int i = 0; i < net->unknowns; i++) {
    int f;
    if (fscanf(file, "%d", &f) != 1) return 1;
    net->unknown[f] = 1;
  }
  fclose(file);
  return 0;
}

static int t_not(int a) {
  return a == X ? X : !a;
}

static int t_gate(int kind, int a, int b) {
  switch (kind) {
    case 0: return (a == 0 || b == 0) ? 0 : (a == 1 && b == 1) ? 1 : X;
    case 1: return (a == 1 || b == 1) ? 1 : (a == 0 && b == 0) ? 0 : X;
    case 2: return (a == X || b == X) ? X : a ^ b;
    case 3: return t_not(t_gate(0, a, b));
    case 4: return t_not(t_gate(1, a, b));
    case 5: return t_not(t_gate(2, a, b));
    case 6: return t_not(a);
    default: return a;
  }
}

/* The slow CUT: one edge at a time, the cloud evaluated at every edge */
typedef struct {
  const net_t *net;
  const cfg_t *cfg;
  unsigned char *flop;
  unsigned char *node;
  int last;         /* fault node's driven value at the previous edge */
  int edge_before;  /* an edge in the previous cycle */
} cut_t;

static void cut_new(cut_t *cut, const net_t *net, const cfg_t *cfg, int fill) {
  cut->net = net;
  cut->cfg = cfg;
  cut->flop = malloc((size_t)net->flops);
  cut->node = malloc((size_t)(net->flops + net->gates));
  memset(cut->flop, fill, (size_t)net->flops);
  cut->last = X;
  cut->edge_before = 0;
}

static void cut_free(cut_t *cut) {
  free(cut->flop);
  free(cut->node);
}

static int shown(cut_t *cut, int n, int driven, int delayed) {
  int kind = cut->cfg->fault_kind;
  int out = driven;
  if (n != cut->cfg->fault_node || kind == 0) return driven;
  if (kind == 1) out = 0;
  if (kind == 2) out = 1;
  if (kind == 3 && delayed) out = t_gate(0, cut->last, driven);
  if (kind == 4 && delayed) out = t_gate(1, cut->last, driven);
  cut->last = driven;
  return out;
}

static void cut_eval(cut_t *cut, int delayed) {
  const net_t *net = cut->net;
  for (int f = 0; f < net->flops; f++) cut->node[f] = (unsigned char)shown(cut, f, cut->flop[f], delayed);
  for (int g = 0; g < net->gates; g++) {
    int n = net->flops + g;
    int v = t_gate(net->kind[g], cut->node[net->in0[g]], cut->node[net->in1[g]]);
    cut->node[n] = (unsigned char)shown(cut, n, v, delayed);
  }
}

/* kind 0 no edge, 1 shift, 2 capture. si holds the scan-in bit of every chain. */
static void cut_cycle(cut_t *cut, int kind, const unsigned char *si, unsigned char *so) {
  const net_t *net = cut->net;
  int len = net->len;
  if (kind) {
    cut_eval(cut, kind == 2 && cut->edge_before);
    if (kind == 1) {
      for (int c = 0; c < net->chains; c++) {
        unsigned char *cell = cut->flop + c * len;
        if (so) so[c] = cell[len - 1];
        for (int k = len - 1; k > 0; k--) cell[k] = cell[k - 1];
        cell[0] = si[c];
      }
    } else {
      for (int f = 0; f < net->flops; f++)
        cut->flop[f] = net->unknown[f] ? X : cut->node[net->drive[f]];
    }
  }
  cut->edge_before = kind != 0;
}

/* Bit-by-bit Galois step as the specification writes it */
static void slow_step(int width, unsigned char *s, const unsigned char *u) {
  unsigned char next[32];
  unsigned poly = (unsigned)lbist_ref_poly(width);
  next[0] = (unsigned char)(s[width - 1] ^ u[0]);
  for (int i = 1; i < width; i++)
    next[i] = (unsigned char)(s[i - 1] ^ (((poly >> i) & 1u) & s[width - 1]) ^ u[i]);
  memcpy(s, next, (size_t)width);
}

static int slow_phase(int width, int chain, const unsigned char *s) {
  return s[HLSC_LBIST_PS_TAP((unsigned)width, (unsigned)chain, 0u)] ^
         s[HLSC_LBIST_PS_TAP((unsigned)width, (unsigned)chain, 1u)] ^
         s[HLSC_LBIST_PS_TAP((unsigned)width, (unsigned)chain, 2u)];
}

/* A whole run, cycle by cycle from the init cycle a - 1 to the last MISR sample, with the
   sample pipeline of scan-out flops, compactor lines and MISR. */
static unsigned slow_run(const net_t *net, const cfg_t *cfg, unsigned seed, int patterns, int d,
                         int s, int c, int *unknown) {
  int n = net->len, w = cfg->prpg_w, mw = cfg->misr_w;
  int t = n * d + 2 * s + c;
  long a = 1, load0 = a + s, e0 = load0 + (long)patterns * t + n * d;
  unsigned char prpg[32], misr[32], zero[32] = {0};
  unsigned char si[1024], sample[1024], so_flop[1024], lines[32] = {0}, lines_x[32] = {0};
  int so_tag = 0, lines_tag = 0;
  unsigned signature = 0;
  cut_t cut;

  *unknown = 0;
  cut_new(&cut, net, cfg, X);
  for (int i = 0; i < w; i++) prpg[i] = (unsigned char)((seed >> i) & 1u);
  for (int j = 0; j < mw; j++) misr[j] = 1;
  for (int k = 0; k < net->chains; k++) si[k] = (unsigned char)slow_phase(w, k, prpg);
  memset(so_flop, 0, sizeof(so_flop));

  for (long cyc = a; cyc <= e0 + 3; cyc++) {
    int edge = 0, tag = 0;
    long rel = cyc - load0;
    if (rel >= 0) {
      long l = rel / t, off = rel % t;
      if (l <= patterns && off < (long)n * d && off % d == d - 1) {
        edge = 1;
        tag = l >= 1;
      }
      if (l < patterns && off >= (long)n * d + s && off < (long)n * d + s + c) edge = 2;
    }

    /* MISR takes the lines, the lines take the scan-out flops */
    if (lines_tag) {
      for (int j = 0; j < mw; j++) *unknown |= lines_x[j];
      slow_step(mw, misr, lines);
    }
    for (int j = 0; j < mw; j++) {
      lines[j] = 0;
      lines_x[j] = 0;
    }
    for (int k = 0; k < net->chains; k++) {
      int v = cfg->mask[k] ? 0 : so_flop[k];
      if (v == X)
        lines_x[k % mw] = 1;
      else
        lines[k % mw] ^= (unsigned char)v;
    }
    lines_tag = so_tag;

    /* CUT edge, then the PRPG and scan-in flops after a shift */
    cut_cycle(&cut, edge, si, sample);
    so_tag = 0;
    if (edge == 1) {
      if (cfg->dead)
        memset(so_flop, 0, (size_t)net->chains);
      else
        memcpy(so_flop, sample, (size_t)net->chains);
      so_tag = tag;
      slow_step(w, prpg, zero);
      for (int k = 0; k < net->chains; k++) si[k] = (unsigned char)slow_phase(w, k, prpg);
    }
  }
  cut_free(&cut);
  for (int j = 0; j < mw; j++) signature |= (unsigned)misr[j] << j;
  return signature;
}

static unsigned mask_word(const cfg_t *cfg, int k) {
  unsigned word = 0;
  for (int b = 0; b < 32 && 32 * k + b < cfg->chains; b++) word |= (unsigned)cfg->mask[32 * k + b] << b;
  return word;
}

static void model_setup(const cfg_t *cfg) {
  for (int k = 0; k < 32; k++) lbist_ref_set_mask_word(k, (int)mask_word(cfg, k));
  lbist_ref_set_fault(cfg->fault_kind, cfg->fault_node);
}

/* PRPG */
static uint64_t mulmod(uint64_t a, uint64_t b, int width, uint64_t poly) {
  uint64_t r = 0, top = (uint64_t)1 << width;
  for (int i = 0; i < width; i++) {
    if ((b >> i) & 1u) r ^= a;
    a <<= 1;
    if (a & top) a ^= top | poly;
  }
  return r;
}

static uint64_t powmod_x(uint64_t e, int width, uint64_t poly) {
  uint64_t r = 1, base = 2;
  for (; e; e >>= 1) {
    if (e & 1u) r = mulmod(r, base, width, poly);
    base = mulmod(base, base, width, poly);
  }
  return r;
}

static void test_prpg(void) {
  static const int widths[3] = {8, 16, 32};
  char what[128];

  for (int i = 0; i < 2; i++) {
    int w = widths[i];
    unsigned s = 1, period = 0;
    do {
      s = (unsigned)lbist_ref_step(w, (int)s, 0);
      period++;
    } while (s != 1 && period <= (1u << w));
    snprintf(what, sizeof(what), "PRPG W %d period %u", w, period);
    expect(period == (1u << w) - 1, what);
  }

  /* one step multiplies by x modulo p(x), so p is primitive when x has order 2^W - 1 */
  for (int i = 0; i < 3; i++) {
    int w = widths[i];
    uint64_t order = ((uint64_t)1 << w) - 1, poly = (uint64_t)(unsigned)lbist_ref_poly(w);
    static const uint64_t primes[] = {3, 5, 17, 257, 65537};
    int primitive = powmod_x(order, w, poly) == 1;
    for (int q = 0; q < 5; q++)
      if (order % primes[q] == 0 && powmod_x(order / primes[q], w, poly) == 1) primitive = 0;
    snprintf(what, sizeof(what), "polynomial of W %d primitive", w);
    expect(primitive, what);
    for (int k = 0; k < 1000; k++) {
      unsigned st = rnd() & (unsigned)order;
      if ((unsigned)lbist_ref_step(w, (int)st, 0) != (unsigned)mulmod(st, 2, w, poly)) {
        snprintf(what, sizeof(what), "step of W %d is multiplication by x", w);
        expect(0, what);
        break;
      }
    }
  }
}

/* MISR */
static void test_misr(void) {
  static const int widths[3] = {8, 16, 32};
  char what[128];
  for (int i = 0; i < 3; i++) {
    int w = widths[i];
    unsigned wm = w == 32 ? 0xFFFFFFFFu : (1u << w) - 1;
    int linear = 1, spec = 1;
    for (int trial = 0; trial < 200; trial++) {
      unsigned s1 = rnd() & wm, s2 = rnd() & wm, sx = s1 ^ s2;
      for (int k = 0; k < 50; k++) {
        unsigned u1 = rnd() & wm, u2 = rnd() & wm;
        unsigned char bits[32], in[32];
        unsigned next = (unsigned)lbist_ref_step(w, (int)s1, (int)u1), slow = 0;
        for (int b = 0; b < w; b++) {
          bits[b] = (unsigned char)((s1 >> b) & 1u);
          in[b] = (unsigned char)((u1 >> b) & 1u);
        }
        slow_step(w, bits, in);
        for (int b = 0; b < w; b++) slow |= (unsigned)bits[b] << b;
        if (slow != next) spec = 0;
        s1 = next;
        s2 = (unsigned)lbist_ref_step(w, (int)s2, (int)u2);
        sx = (unsigned)lbist_ref_step(w, (int)sx, (int)(u1 ^ u2));
      }
      if (sx != (s1 ^ s2)) linear = 0;
    }
    snprintf(what, sizeof(what), "MISR W %d linear", w);
    expect(linear, what);
    snprintf(what, sizeof(what), "MISR W %d step matches the bit formula", w);
    expect(spec, what);
  }
}

/* COMPACTOR */
static void test_compactor(const char *table, int chains, int len, int channels, int misr_w) {
  unsigned sample[32], mask[32];
  int ok = 1, masked_ok = 1;
  char what[160];

  if (lbist_ref_init(table, chains, len, channels, 32, misr_w, 16)) {
    expect(0, "init for the compactor test");
    return;
  }
  for (int c = 0; c < chains; c++) {
    for (int trial = 0; trial < 20; trial++) {
      unsigned lines, flipped, pins, flipped_pins;
      for (int k = 0; k < 32; k++) {
        sample[k] = rnd();
        mask[k] = rnd() & rnd();
      }
      mask[c >> 5] &= ~(1u << (c & 31));
      lines = (unsigned)lbist_ref_compact_lines(sample, mask);
      pins = (unsigned)lbist_ref_lines_to_pins((int)lines);
      sample[c >> 5] ^= 1u << (c & 31);
      flipped = (unsigned)lbist_ref_compact_lines(sample, mask);
      flipped_pins = (unsigned)lbist_ref_lines_to_pins((int)flipped);
      if (popcount(lines ^ flipped) != 1 || (lines ^ flipped) != 1u << (c % misr_w) ||
          popcount(pins ^ flipped_pins) != 1 || (pins ^ flipped_pins) != 1u << (c % channels))
        ok = 0;
      mask[c >> 5] |= 1u << (c & 31);
      flipped = (unsigned)lbist_ref_compact_lines(sample, mask);
      sample[c >> 5] ^= 1u << (c & 31);
      if ((unsigned)lbist_ref_compact_lines(sample, mask) != flipped) masked_ok = 0;
    }
  }
  snprintf(what, sizeof(what), "compactor %d chains, MISR_W %d, %d channels: one line, one pin",
           chains, misr_w, channels);
  expect(ok, what);
  snprintf(what, sizeof(what), "compactor %d chains: a masked chain changes nothing", chains);
  expect(masked_ok, what);
}

/* SLOW AGAINST FAST RUNS */
static int compare_run(const net_t *net, const cfg_t *cfg, unsigned seed, int p, int d, int s,
                       int c) {
  int slow_unknown, fast_unknown;
  unsigned slow, fast;
  model_setup(cfg);
  slow = slow_run(net, cfg, seed, p, d, s, c, &slow_unknown);
  fast = (unsigned)lbist_ref_run((int)seed, p, d, s, c);
  fast_unknown = lbist_ref_run_unknown();
  if (slow != fast || slow_unknown != fast_unknown) {
    printf("  W %d/%d CH %d P %d D %d S %d C %d fault %d@%d: slow %08X%s fast %08X%s\n",
           cfg->prpg_w, cfg->misr_w, cfg->channels, p, d, s, c, cfg->fault_kind,
           cfg->fault_node, slow, slow_unknown ? " unknown" : "", fast,
           fast_unknown ? " unknown" : "");
    return 0;
  }
  return 1;
}

static void test_runs_small(const char *table, const net_t *net) {
  static const int widths[][3] = {{8, 8, 4}, {16, 8, 2}, {32, 32, 4}, {8, 16, 8}, {16, 32, 1}};
  static const int counts[] = {1, 2, 3, 7, 64, 65, 130};
  int agree = 0, runs = 0, unknown_runs = 0, faulty_differs = 0;
  char what[128];

  for (int i = 0; i < (int)(sizeof(widths) / sizeof(widths[0])); i++) {
    cfg_t cfg;
    memset(&cfg, 0, sizeof(cfg));
    cfg.chains = net->chains;
    cfg.len = net->len;
    cfg.prpg_w = widths[i][0];
    cfg.misr_w = widths[i][1];
    cfg.channels = widths[i][2];
    if (lbist_ref_init(table, cfg.chains, cfg.len, cfg.channels, cfg.prpg_w, cfg.misr_w, 16)) {
      expect(0, "init of the small table");
      return;
    }
    for (int trial = 0; trial < 60; trial++) {
      int p = counts[rnd() % 7], d = 1 << (rnd() % 4), s = 1 + (int)(rnd() % 3);
      int c = 1 + (int)(rnd() % 2);
      unsigned seed = rnd() & (cfg.prpg_w == 32 ? 0xFFFFFFFFu : (1u << cfg.prpg_w) - 1);
      unsigned good;
      int good_unknown;
      if (!seed) seed = 1;
      for (int k = 0; k < cfg.chains; k++) cfg.mask[k] = 0;
      switch (trial % 3) {
        case 0:
          for (int k = 0; k < cfg.chains; k++)
            cfg.mask[k] = (unsigned char)((lbist_ref_keyon_mask_word(0) >> k) & 1);
          break;
        case 1:
          for (int k = 0; k < cfg.chains; k++) cfg.mask[k] = (unsigned char)((rnd() % 4) == 0);
          break;
        default: break;
      }
      cfg.fault_kind = 0;
      cfg.fault_node = -1;
      runs++;
      agree += compare_run(net, &cfg, seed, p, d, s, c);
      model_setup(&cfg);
      good = (unsigned)lbist_ref_run((int)seed, p, d, s, c);
      good_unknown = lbist_ref_run_unknown();
      unknown_runs += good_unknown;
      cfg.fault_kind = 1 + (int)(rnd() % 4);
      cfg.fault_node = (int)(rnd() % (unsigned)(net->flops + net->gates));
      runs++;
      agree += compare_run(net, &cfg, seed, p, d, s, c);
      if (!good_unknown && !lbist_ref_run_unknown() &&
          (unsigned)lbist_ref_run((int)seed, p, d, s, c) != good)
        faulty_differs++;
    }
  }
  snprintf(what, sizeof(what), "small table: slow and fast runs agree (%d of %d)", agree, runs);
  expect(agree == runs, what);
  expect(unknown_runs > 0, "small table: some unmasked runs are unknown");
  expect(faulty_differs > 0, "small table: some faults change the signature");
  printf("small table: %d runs agree, %d unknown, %d faults detected\n", agree, unknown_runs,
         faulty_differs);
}

static void test_runs_large(const char *table, const net_t *net) {
  cfg_t cfg;
  int agree = 0, runs = 0, transition_found = 0, stuck_found = 0;
  unsigned good1, good2;
  char what[128];

  memset(&cfg, 0, sizeof(cfg));
  cfg.chains = 64;
  cfg.len = 128;
  cfg.channels = 4;
  cfg.prpg_w = 32;
  cfg.misr_w = 32;
  if (lbist_ref_init(table, 64, 128, 4, 32, 32, 16)) {
    expect(0, "init of the large table");
    return;
  }
  for (int k = 0; k < 64; k++) cfg.mask[k] = (unsigned char)((lbist_ref_keyon_mask_word(k >> 5) >> (k & 31)) & 1);

  cfg.fault_kind = 0;
  cfg.fault_node = -1;
  runs++;
  agree += compare_run(net, &cfg, 0x2545F491u, 3, 2, 2, 2);
  runs++;
  agree += compare_run(net, &cfg, 0x13579BDFu, 2, 1, 1, 1);

  model_setup(&cfg);
  good1 = (unsigned)lbist_ref_run(0x2545F491, 16, 1, 1, 1);
  good2 = (unsigned)lbist_ref_run(0x2545F491, 16, 1, 1, 2);

  /* transition faults: invisible with one pulse, and the first found with two */
  for (int trial = 0; trial < 400 && transition_found < 3; trial++) {
    int node = net->flops + (int)(rnd() % (unsigned)net->gates);
    int kind = 3 + (int)(trial & 1);
    unsigned one, two;
    lbist_ref_set_fault(kind, node);
    one = (unsigned)lbist_ref_run(0x2545F491, 16, 1, 1, 1);
    two = (unsigned)lbist_ref_run(0x2545F491, 16, 1, 1, 2);
    expect(one == good1, "a transition fault never shows with one capture pulse");
    if (two != good2) {
      transition_found++;
      printf("transition fault %s on node %d: P 16 C 2 signature %08X, good %08X\n",
             kind == 3 ? "slow-to-rise" : "slow-to-fall", node, two, good2);
      cfg.fault_kind = kind;
      cfg.fault_node = node;
      runs++;
      agree += compare_run(net, &cfg, 0x2545F491u, 3, 1, 1, 2);
    }
  }
  for (int trial = 0; trial < 100 && stuck_found < 2; trial++) {
    int node = (int)(rnd() % (unsigned)(net->flops + net->gates));
    int kind = 1 + (int)(trial & 1);
    lbist_ref_set_fault(kind, node);
    if ((unsigned)lbist_ref_run(0x2545F491, 16, 1, 1, 2) != good2) {
      stuck_found++;
      cfg.fault_kind = kind;
      cfg.fault_node = node;
      runs++;
      agree += compare_run(net, &cfg, 0x2545F491u, 2, 2, 3, 2);
    }
  }
  lbist_ref_set_fault(0, 0);
  expect(transition_found > 0, "large table: a transition fault detected with two pulses");
  expect(stuck_found > 0, "large table: a stuck-at fault detected");
  snprintf(what, sizeof(what), "large table: slow and fast runs agree (%d of %d)", agree, runs);
  expect(agree == runs, what);
}

/* DEAD CUT */
/* With the scan-out at 0 the MISR only multiplies its all-ones start by x once per sample,
   so the signature is x^(P x N) (x^(W-1) + ... + 1) modulo p(x). */
static void test_dead_cut(const char *small, const net_t *small_net, const char *large,
                          const net_t *large_net) {
  static const int widths[][3] = {{8, 8, 4}, {16, 16, 2}, {32, 32, 4}, {8, 32, 8}, {32, 8, 1}};
  static const int counts[] = {1, 2, 5, 64, 65, 300};
  int slow_ok = 1, formula_ok = 1, masked_ok = 1, nonzero = 1, known = 1, distinct = 1;
  int runs = 0;
  char what[160];

  for (int i = 0; i < (int)(sizeof(widths) / sizeof(widths[0])); i++) {
    cfg_t cfg;
    int mw = widths[i][1];
    uint64_t ones = mw == 32 ? 0xFFFFFFFFull : ((uint64_t)1 << mw) - 1;
    uint64_t poly = (uint64_t)(unsigned)lbist_ref_poly(mw);
    unsigned previous = 0;
    memset(&cfg, 0, sizeof(cfg));
    cfg.chains = small_net->chains;
    cfg.len = small_net->len;
    cfg.prpg_w = widths[i][0];
    cfg.misr_w = mw;
    cfg.channels = widths[i][2];
    if (lbist_ref_init(small, cfg.chains, cfg.len, cfg.channels, cfg.prpg_w, mw, 16)) {
      expect(0, "init of the small table for the dead CUT");
      return;
    }
    for (int j = 0; j < (int)(sizeof(counts) / sizeof(counts[0])); j++) {
      int p = counts[j], unknown;
      unsigned seed = (rnd() & (cfg.prpg_w == 32 ? 0xFFFFFFFFu : (1u << cfg.prpg_w) - 1)) | 1u;
      unsigned zero = (unsigned)lbist_ref_run_zero(p);
      unsigned formula = (unsigned)mulmod(ones, powmod_x((uint64_t)p * (uint64_t)cfg.len, mw, poly),
                                          mw, poly);
      unsigned slow, masked;

      known &= !lbist_ref_run_unknown();
      cfg.dead = 1;
      for (int k = 0; k < cfg.chains; k++) cfg.mask[k] = (unsigned char)(rnd() & 1u);
      model_setup(&cfg);
      slow = slow_run(small_net, &cfg, seed, p, 1 << (rnd() % 4), 1 + (int)(rnd() % 3),
                      1 + (int)(rnd() % 2), &unknown);
      if (slow != zero || unknown) slow_ok = 0;

      /* every chain masked gives the same lines as a dead CUT */
      cfg.dead = 0;
      for (int k = 0; k < cfg.chains; k++) cfg.mask[k] = 1;
      model_setup(&cfg);
      masked = (unsigned)lbist_ref_run((int)seed, p, 2, 2, 2);
      if (masked != zero || lbist_ref_run_unknown()) masked_ok = 0;

      if (formula != zero) formula_ok = 0;
      if (zero == 0) nonzero = 0;
      if (j > 0 && zero == previous) distinct = 0;
      previous = zero;
      runs++;
    }
  }

  /* default geometry and the key-on pattern count */
  if (lbist_ref_init(large, 64, 128, 4, 32, 32, 16)) {
    expect(0, "init of the large table for the dead CUT");
    return;
  }
  {
    cfg_t cfg;
    int unknown;
    unsigned zero = (unsigned)lbist_ref_run_zero(3);
    memset(&cfg, 0, sizeof(cfg));
    cfg.chains = 64;
    cfg.len = 128;
    cfg.channels = 4;
    cfg.prpg_w = 32;
    cfg.misr_w = 32;
    cfg.dead = 1;
    model_setup(&cfg);
    if ((unsigned)slow_run(large_net, &cfg, 0x2545F491u, 3, 2, 2, 2, &unknown) != zero || unknown)
      slow_ok = 0;
    zero = (unsigned)lbist_ref_run_zero(LBIST_REF_KEYON_PATTERNS);
    if (zero != (unsigned)mulmod(0xFFFFFFFFull, powmod_x(4096ull * 128ull, 32, 0x00400007ull), 32,
                                 0x00400007ull))
      formula_ok = 0;
    if (zero == 0) nonzero = 0;
    printf("dead CUT, key-on pattern count: signature %08X\n", zero);
  }
  lbist_ref_set_fault(0, 0);

  snprintf(what, sizeof(what), "dead CUT: model equals the slow run with cut_so at 0 (%d runs)",
           runs);
  expect(slow_ok, what);
  expect(formula_ok, "dead CUT: signature is x^(P x N) times all ones modulo p(x)");
  expect(masked_ok, "dead CUT: equals a run with every chain masked");
  expect(nonzero, "dead CUT: signature never 0");
  expect(distinct, "dead CUT: signature changes with P");
  expect(known, "dead CUT: signature known");
}

/* ATE COMPRESSED */
/* Loaded bit of every flop from the channel bits, PRPG cleared, bit by bit. si gives the
   channel bits of the fill and shift cycles. */
static void slow_window(const cfg_t *cfg, const int *si, unsigned char *loaded) {
  int fill = cfg->prpg_w / cfg->channels;
  int n = cfg->len, w = cfg->prpg_w;
  unsigned char r[32] = {0};
  for (int j = 0; j < fill + n - 1; j++) {
    unsigned char u[32] = {0};
    for (int h = 0; h < cfg->channels; h++) u[h * (w / cfg->channels)] = (unsigned char)((si[j] >> h) & 1);
    slow_step(w, r, u);
    if (j + 1 >= fill) {
      int s = j + 1 - fill;
      for (int c = 0; c < cfg->chains; c++) loaded[c * n + n - 1 - s] = (unsigned char)slow_phase(w, c, r);
    }
  }
}

static void model_window(const cfg_t *cfg, unsigned char *loaded) {
  int si[8192];
  int first = cfg->chains / cfg->channels;
  for (int j = 0; j < cfg->prpg_w / cfg->channels + cfg->len; j++) si[j] = lbist_ref_ate_si(first + j);
  slow_window(cfg, si, loaded);
}

/* Solvability by a dense elimination over the impulse responses of the channel bits */
static int dense_solvable(uint64_t **response, int vars, int flops) {
  int words = (vars + 64) / 64, rank = 0, count = lbist_ref_ate_care_count(), ok = 1;
  uint64_t *rows = calloc((size_t)count * (size_t)words, sizeof(uint64_t));
  (void)flops;
  for (int i = 0; i < count; i++) {
    uint64_t *row = rows + (size_t)i * (size_t)words;
    int f = lbist_ref_ate_care_flop(i);
    for (int v = 0; v < vars; v++)
      if ((response[v][f >> 6] >> (f & 63)) & 1u) row[v >> 6] |= (uint64_t)1 << (v & 63);
    if (lbist_ref_ate_care_value(i)) row[vars >> 6] |= (uint64_t)1 << (vars & 63);
  }
  for (int col = 0; col < vars && rank < count; col++) {
    int found = -1;
    for (int r = rank; r < count && found < 0; r++)
      if ((rows[(size_t)r * (size_t)words + (size_t)(col >> 6)] >> (col & 63)) & 1u) found = r;
    if (found < 0) continue;
    for (int k = 0; k < words; k++) {
      uint64_t t = rows[(size_t)found * (size_t)words + (size_t)k];
      rows[(size_t)found * (size_t)words + (size_t)k] = rows[(size_t)rank * (size_t)words + (size_t)k];
      rows[(size_t)rank * (size_t)words + (size_t)k] = t;
    }
    for (int r = 0; r < count; r++)
      if (r != rank && ((rows[(size_t)r * (size_t)words + (size_t)(col >> 6)] >> (col & 63)) & 1u))
        for (int k = 0; k < words; k++)
          rows[(size_t)r * (size_t)words + (size_t)k] ^= rows[(size_t)rank * (size_t)words + (size_t)k];
    rank++;
  }
  for (int r = rank; r < count; r++)
    if ((rows[(size_t)r * (size_t)words + (size_t)(vars >> 6)] >> (vars & 63)) & 1u) ok = 0;
  free(rows);
  return ok;
}

static void test_ate(const char *table, const net_t *net) {
  static const int cares[] = {20, 100, 200, 300, 400, 450, 500, 540, 600, 1000, 2000};
  cfg_t cfg;
  cut_t cut;
  unsigned char *loaded = malloc((size_t)net->flops);
  int vars = 4 * (8 + 128 - 1), windows = 0;
  int encoded[11] = {0}, returned_zero = 0, solved_ok = 1, agree = 1, mask_ok = 1, so_ok = 1;
  int mask_cover = 1;
  uint64_t *response[4 * (8 + 128 - 1)];
  char what[160];

  memset(&cfg, 0, sizeof(cfg));
  cfg.chains = 64;
  cfg.len = 128;
  cfg.channels = 4;
  cfg.prpg_w = 32;
  cfg.misr_w = 32;
  lbist_ref_init(table, 64, 128, 4, 32, 32, 16);
  expect(lbist_ref_ate_window_cycles() == 16 + 8 + 128, "ATE window is 152 cycles");

  /* IMPULSE RESPONSE OF EVERY FREE CHANNEL BIT */
  for (int v = 0; v < vars; v++) {
    int si[136] = {0};
    si[v / 4] = 1 << (v % 4);
    slow_window(&cfg, si, loaded);
    response[v] = calloc((size_t)net->flops / 64, sizeof(uint64_t));
    for (int f = 0; f < net->flops; f++) response[v][f >> 6] |= (uint64_t)loaded[f] << (f & 63);
  }

  /* GF(2) SOLUTIONS */
  lbist_ref_ate_reset();
  for (int i = 0; i < (int)(sizeof(cares) / sizeof(cares[0])); i++) {
    for (int seed = 1; seed <= 6; seed++) {
      int ok = lbist_ref_ate_pattern(seed * 977 + i, cares[i]);
      if (ok != dense_solvable(response, vars, net->flops)) agree = 0;
      if (!ok) {
        returned_zero++;
        continue;
      }
      encoded[i]++;
      expect(lbist_ref_ate_care_ok(), "model's own care-bit check");
      model_window(&cfg, loaded);
      for (int k = 0; k < lbist_ref_ate_care_count(); k++)
        if (loaded[lbist_ref_ate_care_flop(k)] != lbist_ref_ate_care_value(k)) solved_ok = 0;
    }
    printf("care bits %4d: %d of 6 encoded\n", cares[i], encoded[i]);
  }
  for (int v = 0; v < vars; v++) free(response[v]);
  expect(solved_ok, "solved channel bits reproduce every care bit, slow decompressor");
  expect(agree, "encodable exactly when an independent dense elimination finds a solution");
  expect(lbist_ref_ate_unencodable() == returned_zero, "unencodable count");
  expect(encoded[0] == 6 && encoded[1] == 6 && encoded[3] >= 4, "patterns of few care bits encode");
  expect(encoded[9] == 0 && encoded[10] == 0, "patterns of 1000 and 2000 care bits do not encode");

  /* WINDOWS AND CAPTURES AGAINST THE SLOW CUT, fault-free and with faults */
  for (int round = 0; round < 3; round++) {
    cfg.fault_kind = round == 0 ? 0 : round == 1 ? 2 : 3;
    cfg.fault_node = net->flops + (int)(rnd() % (unsigned)net->gates);
    lbist_ref_set_fault(cfg.fault_kind, cfg.fault_node);
    lbist_ref_ate_reset();
    cut_new(&cut, net, &cfg, 0);
    for (int pattern = 0; pattern < 4; pattern++) {
      unsigned char so[1024];
      if (!lbist_ref_ate_pattern(100 + pattern + 10 * round, 200)) {
        expect(0, "200 care bits encode");
        break;
      }
      windows++;
      for (int c = 0; c < 64; c++) {
        int masked = (lbist_ref_ate_mask_word(c >> 5) >> (c & 31)) & 1;
        int bit = (lbist_ref_ate_si(c / 4) >> (c % 4)) & 1;
        int holds_unknown = 0;
        for (int k = 0; k < 128; k++) holds_unknown |= cut.flop[c * 128 + k] == X;
        if (bit != masked) mask_ok = 0;
        if ((holds_unknown || ((lbist_ref_keyon_mask_word(c >> 5) >> (c & 31)) & 1)) && !masked)
          mask_cover = 0;
        cfg.mask[c] = (unsigned char)masked;
      }
      model_window(&cfg, loaded);
      lbist_ref_ate_apply_window();

      /* slow unload, compacted per pin */
      for (int s = 0; s < 128; s++) {
        int pins = 0, unknown = 0;
        for (int c = 0; c < 64; c++) {
          int v = cfg.mask[c] ? 0 : cut.flop[c * 128 + 127 - s];
          if (v == X)
            unknown |= 1 << (c % 4);
          else
            pins ^= v << (c % 4);
        }
        so[s] = (unsigned char)(pins & ~unknown);
        if (so[s] != lbist_ref_ate_so(s) || unknown != lbist_ref_ate_so_unknown(s)) so_ok = 0;
      }
      memcpy(cut.flop, loaded, (size_t)net->flops);
      cut.edge_before = 0;
      cut_cycle(&cut, 2, NULL, NULL);
      cut_cycle(&cut, 2, NULL, NULL);
      lbist_ref_ate_capture(2);
    }
    cut_free(&cut);
  }
  lbist_ref_set_fault(0, 0);
  snprintf(what, sizeof(what), "ATE windows: ate_so and don't-care bits match the slow CUT (%d windows)",
           windows);
  expect(so_ok, what);
  expect(mask_ok, "ATE mask cycles carry the chosen mask");
  expect(mask_cover, "ATE mask covers unknown-flop chains and chains holding unknowns");
  free(loaded);
}

/* UNKNOWN VALUES THAT LEAVE THEIR CHAIN */
/* A hand-made CUT in which the unknown flop of chain 0 feeds chain 1 through a buffer */
static void test_escape(const char *scratch) {
  static const char *text =
      "# escape test\n8 3 1 4 2\n7 0 0\n6 1 0\n0 9 1\n9\n9\n8\n10\n10\n9\n10\n9\n0\n";
  FILE *file = fopen(scratch, "w");
  if (!file || fputs(text, file) < 0 || fclose(file) || lbist_ref_init(scratch, 4, 2, 4, 8, 8, 16)) {
    expect(0, "escape table written and read");
    return;
  }
  lbist_ref_set_mask_word(0, 1);
  lbist_ref_run(0x5A, 3, 1, 1, 1);
  expect(!lbist_ref_run_unknown(), "escape: one pulse keeps the unknown in its chain");
  lbist_ref_run(0x5A, 3, 1, 1, 2);
  expect(lbist_ref_run_unknown(), "escape: the second pulse carries it to chain 1");
  lbist_ref_set_mask_word(0, 3);
  lbist_ref_run(0x5A, 3, 1, 1, 2);
  expect(!lbist_ref_run_unknown(), "escape: masking chain 1 too hides it");

  lbist_ref_ate_reset();
  expect(lbist_ref_ate_pattern(1, 4) && lbist_ref_ate_mask_word(0) == 1,
         "escape: first window masks the unknown-flop chain only");
  lbist_ref_ate_apply_window();
  lbist_ref_ate_capture(2);
  expect(lbist_ref_ate_pattern(2, 4) && lbist_ref_ate_mask_word(0) == 3,
         "escape: next window also masks the chain that now holds an unknown");
  lbist_ref_ate_apply_window();
  expect(!lbist_ref_ate_so_unknown(0) && !lbist_ref_ate_so_unknown(1),
         "escape: no unknown reaches a pin");
}

/* ATE BYPASS */
static void test_bypass(const char *table, const net_t *net) {
  cfg_t cfg;
  cut_t cut;
  int group = 64 / 4, n = 128, ok = 1, delay_ok = 1;
  int stages = group * n + group; /* cells, links and the scan-out flop */
  unsigned char *chain[4];
  int *history = malloc(sizeof(int) * 20000);

  memset(&cfg, 0, sizeof(cfg));
  cfg.chains = 64;
  cfg.len = n;
  cfg.channels = 4;
  cfg.prpg_w = 32;
  cfg.misr_w = 32;
  lbist_ref_init(table, 64, n, 4, 32, 32, 16);
  lbist_ref_bypass_reset();
  cut_new(&cut, net, &cfg, 0);
  for (int h = 0; h < 4; h++) chain[h] = calloc((size_t)stages, 1);

  /* long chain h as one array: chain hG cells 0..N-1, link, chain hG+1, ..., scan-out flop */
  for (int step = 0; step < 3 * stages; step++) {
    int in = (int)(rnd() & 15u), out = 0;
    history[step] = in;
    if (step == stages + 100 || step == 2 * stages + 7) {
      int pulses = step == stages + 100 ? 2 : 1;
      for (int h = 0; h < 4; h++)
        for (int i = 0; i < group; i++)
          for (int k = 0; k < n; k++) cut.flop[(h * group + i) * n + k] = chain[h][i * (n + 1) + k];
      cut.edge_before = 0;
      for (int p = 0; p < pulses; p++) cut_cycle(&cut, 2, NULL, NULL);
      for (int h = 0; h < 4; h++)
        for (int i = 0; i < group; i++)
          for (int k = 0; k < n; k++) chain[h][i * (n + 1) + k] = cut.flop[(h * group + i) * n + k];
      lbist_ref_bypass_capture(pulses);
    }
    for (int h = 0; h < 4; h++) {
      memmove(chain[h] + 1, chain[h], (size_t)(stages - 1));
      chain[h][0] = (unsigned char)((in >> h) & 1);
      if (chain[h][stages - 1] == 1) out |= 1 << h;
    }
    {
      int got = lbist_ref_bypass_shift(in), unknown = lbist_ref_bypass_unknown();
      int slow_unknown = 0;
      for (int h = 0; h < 4; h++) slow_unknown |= (chain[h][stages - 1] == X) << h;
      if ((got & ~unknown) != out || unknown != slow_unknown) ok = 0;
      if (step >= stages - 1 && step < stages + 50 && got != history[step - (stages - 1)])
        delay_ok = 0;
    }
  }
  expect(ok, "bypass: long chains match the slow chain, with captures between");
  expect(delay_ok, "bypass: a bit reaches the scan-out flop G x N + G - 1 edges after it enters");
  for (int h = 0; h < 4; h++) free(chain[h]);
  cut_free(&cut);
  free(history);
}

/* TIMING AND KEY-ON */
static void test_timing_keyon(const char *table) {
  clock_t start;
  double seconds;
  unsigned signature;
  char what[128];

  lbist_ref_init(table, 64, 128, 4, 32, 32, 16);
  expect(lbist_ref_period(2, 2, 2) == 262, "pattern period 262 at the defaults");
  expect(lbist_ref_result_latency(2) == 20, "result latency 20 at the defaults");
  expect(lbist_ref_run_cycles(4096, 2, 2, 2) == 1073429, "run 1,073,429 cycles at the defaults");
  expect(lbist_ref_period(8, 15, 1) == 128 * 8 + 30 + 1, "pattern period at D 8, S 15, C 1");

  start = clock();
  signature = (unsigned)lbist_ref_keyon_signature();
  seconds = (double)(clock() - start) / CLOCKS_PER_SEC;
  expect(!lbist_ref_run_unknown(), "key-on signature known with the unknown chains masked");
  printf("key-on signature %08X in %.2f s, chains masked %08X%08X\n", signature, seconds,
         (unsigned)lbist_ref_keyon_mask_word(1), (unsigned)lbist_ref_keyon_mask_word(0));
  expect((unsigned)lbist_ref_keyon_signature() == signature, "key-on signature cached");

  for (int k = 0; k < 32; k++) lbist_ref_set_mask_word(k, lbist_ref_keyon_mask_word(k));
  expect((unsigned)lbist_ref_run((int)LBIST_REF_KEYON_SEED, 4096, 1, 1, 2) == signature,
         "key-on signature independent of D and S");
  lbist_ref_set_mask_word(0, 0);
  lbist_ref_set_mask_word(1, 0);
  lbist_ref_run((int)LBIST_REF_KEYON_SEED, 64, 2, 2, 1);
  snprintf(what, sizeof(what), "unmasked unknown chains make the signature unknown");
  expect(lbist_ref_run_unknown(), what);
}

int main(int argc, char **argv) {
  const char *large = argc > 1 ? argv[1] : "dv/tests/cases/hlsc_lbist_cut_64x128.tbl";
  const char *small = argc > 2 ? argv[2] : "dv/tests/cases/hlsc_lbist_cut_8x6.tbl";
  const char *scratch = argc > 3 ? argv[3] : "selftest_escape.tbl";
  net_t large_net, small_net;

  if (read_net(large, &large_net) || read_net(small, &small_net)) {
    printf("FAIL cannot read the CUT tables\n");
    return 1;
  }
  test_prpg();
  test_misr();
  test_compactor(large, 64, 128, 4, 32);
  test_compactor(large, 64, 128, 4, 16);
  test_compactor(small, 8, 6, 4, 32);
  test_compactor(small, 8, 6, 8, 8);
  test_runs_small(small, &small_net);
  test_runs_large(large, &large_net);
  test_dead_cut(small, &small_net, large, &large_net);
  test_ate(large, &large_net);
  test_escape(scratch);
  test_bypass(large, &large_net);
  test_timing_keyon(large);

  printf("%d checks, %d failed\n", checks, failures);
  if (failures) return 1;
  printf("SELFTEST PASSED\n");
  return 0;
}
