#include "hlsc_lbist_ref.h"

#include "hlsc_lbist_phase.h"

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

typedef uint64_t lane_t;

#define LANES      64
#define MAX_CHAINS 1024
#define MASK_WORDS (MAX_CHAINS / 32)
#define ALL_LANES  (~(lane_t)0)

enum { GATE_AND, GATE_OR, GATE_XOR, GATE_NAND, GATE_NOR, GATE_XNOR, GATE_NOT, GATE_BUF };

/* MODEL STATE */
static struct {
  int ready;
  int flops;
  int gates;
  int unknowns;
  int chains;
  int chain_len;
  int channels;
  int prpg_w;
  int misr_w;
  int cut_rst_cycles;
  int chain_words;
  unsigned char *kind;
  int *in0;
  int *in1;
  int *drive;
  int *unknown;
  unsigned valid[MASK_WORDS];
  unsigned mask[MASK_WORDS];
  unsigned xchains[MASK_WORDS];
  unsigned tapmask[MAX_CHAINS];
  int fault_kind;
  int fault_node;
  int run_unknown;
  int keyon_valid;
  unsigned keyon_sig;
  int keyon_unknown;

  /* one evaluation of the cloud */
  lane_t *node_v;
  lane_t *node_u;
  lane_t fault_last_v; /* the fault node's driven value at the latest evaluation */
  lane_t fault_last_u;

  /* LBIST run, one pattern per lane */
  lane_t *run_v;
  lane_t *run_u;

  /* ATE states: flop values replicated over every lane */
  lane_t *cut_v;
  lane_t *cut_u;
  int window_ready;
  int window_cycles;
  int *window_si;
  unsigned window_mask[MASK_WORDS];
  unsigned *window_prpg;
  int *so;
  int *so_unknown;
  int unencodable;
  int care_count;
  int *care_flop;
  unsigned char *care_value;
  lane_t *link_v;
  lane_t *link_u;
  int bypass_unknown;
} m;

/* BIT HELPERS */
static unsigned width_mask(int width) {
  return width >= 32 ? 0xFFFFFFFFu : ((1u << width) - 1u);
}

static unsigned parity32(unsigned x) {
  x ^= x >> 16;
  x ^= x >> 8;
  x ^= x >> 4;
  x ^= x >> 2;
  x ^= x >> 1;
  return x & 1u;
}

static int lowest_bit(uint64_t x) {
  int n = 0;
  while (!(x & 0xFFFFu)) {
    x >>= 16;
    n += 16;
  }
  while (!(x & 1u)) {
    x >>= 1;
    n++;
  }
  return n;
}

static uint64_t rng_next(uint64_t *state) {
  uint64_t z = (*state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static int word_bit(const unsigned *words, int i) {
  return (int)((words[i >> 5] >> (i & 31)) & 1u);
}

/* GALOIS REGISTERS */
int lbist_ref_poly(int width) {
  switch (width) {
    case 8: return 0x71;
    case 16: return 0xA011;
    case 32: return 0x00400007;
    default: return 0;
  }
}

static unsigned galois_step(int width, unsigned state, unsigned input) {
  unsigned msb = (state >> (width - 1)) & 1u;
  unsigned next = (state << 1) & width_mask(width);
  if (msb) next ^= (unsigned)lbist_ref_poly(width);
  return (next ^ input) & width_mask(width);
}

int lbist_ref_step(int width, int state, int input) {
  return (int)galois_step(width, (unsigned)state, (unsigned)input);
}

int lbist_ref_phase(int chain, int prpg_state) {
  return (int)parity32((unsigned)prpg_state & m.tapmask[chain]);
}

static unsigned inject(unsigned bits) {
  unsigned r = 0;
  for (int h = 0; h < m.channels; h++)
    if ((bits >> h) & 1u) r |= 1u << (h * (m.prpg_w / m.channels));
  return r;
}

/* COMPACTOR */
static unsigned fold_xor(unsigned acc) {
  for (int shift = 16; shift >= m.misr_w; shift >>= 1) acc ^= acc >> shift;
  return acc & width_mask(m.misr_w);
}

static unsigned fold_or(unsigned acc) {
  for (int shift = 16; shift >= m.misr_w; shift >>= 1) acc |= acc >> shift;
  return acc & width_mask(m.misr_w);
}

int lbist_ref_compact_lines(const unsigned *sample, const unsigned *mask) {
  unsigned acc = 0;
  for (int w = 0; w < m.chain_words; w++) acc ^= sample[w] & ~mask[w] & m.valid[w];
  return (int)fold_xor(acc);
}

static unsigned unknown_lines(const unsigned *unknown, const unsigned *mask) {
  unsigned acc = 0;
  for (int w = 0; w < m.chain_words; w++) acc |= unknown[w] & ~mask[w] & m.valid[w];
  return fold_or(acc);
}

int lbist_ref_lines_to_pins(int lines) {
  unsigned pins = 0;
  for (int j = 0; j < m.misr_w; j += m.channels)
    pins ^= ((unsigned)lines >> j) & width_mask(m.channels);
  return (int)pins;
}

static unsigned unknown_pins(unsigned lines) {
  unsigned pins = 0;
  for (int j = 0; j < m.misr_w; j += m.channels) pins |= (lines >> j) & width_mask(m.channels);
  return pins;
}

/* CLOUD EVALUATION */
/* Values are kept as a value and an unknown lane each, with the value 0 where unknown, and
   combine by four-state rules: a known controlling input decides a gate. */
static void and4(lane_t av, lane_t au, lane_t bv, lane_t bu, lane_t *v, lane_t *u) {
  lane_t a0 = ~av & ~au;
  lane_t b0 = ~bv & ~bu;
  *u = (au | bu) & ~a0 & ~b0;
  *v = av & bv;
}

static void or4(lane_t av, lane_t au, lane_t bv, lane_t bu, lane_t *v, lane_t *u) {
  *u = (au | bu) & ~av & ~bv;
  *v = av | bv;
}

static void fault_at(lane_t *v, lane_t *u, int delayed) {
  lane_t driven_v = *v;
  lane_t driven_u = *u;
  switch (m.fault_kind) {
    case LBIST_FAULT_SA0:
      *v = 0;
      *u = 0;
      break;
    case LBIST_FAULT_SA1:
      *v = ALL_LANES;
      *u = 0;
      break;
    case LBIST_FAULT_STR:
      if (delayed) and4(m.fault_last_v, m.fault_last_u, driven_v, driven_u, v, u);
      break;
    case LBIST_FAULT_STF:
      if (delayed) or4(m.fault_last_v, m.fault_last_u, driven_v, driven_u, v, u);
      break;
    default: break;
  }
  m.fault_last_v = driven_v;
  m.fault_last_u = driven_u;
}

/* delayed: this is a capture edge and the CUT had an edge in the cycle before */
static void evaluate(const lane_t *fv, const lane_t *fu, int delayed) {
  lane_t *nv = m.node_v;
  lane_t *nu = m.node_u;
  int fault = m.fault_kind != LBIST_FAULT_NONE ? m.fault_node : -1;

  memcpy(nv, fv, sizeof(lane_t) * (size_t)m.flops);
  memcpy(nu, fu, sizeof(lane_t) * (size_t)m.flops);
  if (fault >= 0 && fault < m.flops) fault_at(&nv[fault], &nu[fault], delayed);

  for (int g = 0; g < m.gates; g++) {
    int n = m.flops + g;
    lane_t av = nv[m.in0[g]], au = nu[m.in0[g]];
    lane_t bv = nv[m.in1[g]], bu = nu[m.in1[g]];
    lane_t v, u;
    switch (m.kind[g]) {
      case GATE_AND: and4(av, au, bv, bu, &v, &u); break;
      case GATE_OR: or4(av, au, bv, bu, &v, &u); break;
      case GATE_NAND:
        and4(av, au, bv, bu, &v, &u);
        v = ~v & ~u;
        break;
      case GATE_NOR:
        or4(av, au, bv, bu, &v, &u);
        v = ~v & ~u;
        break;
      case GATE_XOR:
        u = au | bu;
        v = (av ^ bv) & ~u;
        break;
      case GATE_XNOR:
        u = au | bu;
        v = ~(av ^ bv) & ~u;
        break;
      case GATE_NOT:
        u = au;
        v = ~av & ~au;
        break;
      default:
        u = au;
        v = av;
        break;
    }
    if (n == fault) fault_at(&v, &u, delayed);
    nv[n] = v;
    nu[n] = u;
  }
}

static void capture(lane_t *fv, lane_t *fu) {
  for (int f = 0; f < m.flops; f++) {
    fv[f] = m.node_v[m.drive[f]];
    fu[f] = m.node_u[m.drive[f]];
  }
  for (int i = 0; i < m.unknowns; i++) {
    fv[m.unknown[i]] = 0;
    fu[m.unknown[i]] = ALL_LANES;
  }
}

/* Consecutive capture edges. The first one never follows an edge in the cycle before:
   a run always has S idle cycles there, and the tester is expected to keep one too. */
static void capture_pulses(lane_t *fv, lane_t *fu, int pulses) {
  for (int k = 0; k < pulses; k++) {
    evaluate(fv, fu, k > 0);
    capture(fv, fu);
  }
}

/* TABLE */
static void release(void) {
  free(m.kind);
  free(m.in0);
  free(m.in1);
  free(m.drive);
  free(m.unknown);
  free(m.node_v);
  free(m.node_u);
  free(m.run_v);
  free(m.run_u);
  free(m.cut_v);
  free(m.cut_u);
  free(m.window_si);
  free(m.window_prpg);
  free(m.so);
  free(m.so_unknown);
  free(m.care_flop);
  free(m.care_value);
  free(m.link_v);
  free(m.link_u);
  memset(&m, 0, sizeof(m));
}

static int fail(const char *what, FILE *file) {
  fprintf(stderr, "lbist_ref: %s\n", what);
  if (file) fclose(file);
  release();
  return 1;
}

static int legal_width(int w) {
  return w == 8 || w == 16 || w == 32;
}

static unsigned phase_chains(int width) {
  switch (width) {
    case 8: return HLSC_LBIST_PS_CHAINS_W8;
    case 16: return HLSC_LBIST_PS_CHAINS_W16;
    default: return HLSC_LBIST_PS_CHAINS_W32;
  }
}

int lbist_ref_init(const char *table, int chains, int chain_len, int channels, int prpg_w,
                   int misr_w, int cut_rst_cycles) {
  FILE *file;
  char line[256];
  int flops, gates, unknowns, table_chains, table_len;

  release();

  /* PARAMETERS */
  if (!legal_width(prpg_w) || !legal_width(misr_w)) return fail("PRPG_W and MISR_W take 8, 16 or 32", NULL);
  if (channels < 1 || prpg_w % channels || misr_w % channels)
    return fail("CHANNELS must divide PRPG_W and MISR_W", NULL);
  if (chains < 1 || chains > MAX_CHAINS || chains % channels)
    return fail("CHAINS must be a multiple of CHANNELS and at most 1024", NULL);
  if (chains % misr_w && misr_w % chains)
    return fail("CHAINS must be a multiple or a divisor of MISR_W", NULL);
  if ((unsigned)chains > phase_chains(prpg_w))
    return fail("the phase-shifter table has too few chains for this PRPG_W", NULL);
  if (chain_len < 2 || chain_len > 4096) return fail("CHAIN_LEN takes 2 to 4096", NULL);
  if (cut_rst_cycles < 2 || cut_rst_cycles > 255) return fail("CUT_RST_CYCLES takes 2 to 255", NULL);

  /* HEADER */
  file = fopen(table, "r");
  if (!file) return fail("cannot open the CUT table", NULL);
  if (!fgets(line, sizeof(line), file) || line[0] != '#') return fail("table lacks its title line", file);
  if (fscanf(file, "%d %d %d %d %d", &flops, &gates, &unknowns, &table_chains, &table_len) != 5)
    return fail("table header unreadable", file);
  if (table_chains != chains || table_len != chain_len || flops != chains * chain_len)
    return fail("table geometry differs from CHAINS and CHAIN_LEN", file);
  if (gates < 0 || unknowns < 0 || unknowns > flops) return fail("table counts out of range", file);

  m.flops = flops;
  m.gates = gates;
  m.unknowns = unknowns;
  m.chains = chains;
  m.chain_len = chain_len;
  m.channels = channels;
  m.prpg_w = prpg_w;
  m.misr_w = misr_w;
  m.cut_rst_cycles = cut_rst_cycles;
  m.chain_words = (chains + 31) / 32;

  m.kind = (unsigned char *)calloc((size_t)gates + 1, 1);
  m.in0 = (int *)calloc((size_t)gates + 1, sizeof(int));
  m.in1 = (int *)calloc((size_t)gates + 1, sizeof(int));
  m.drive = (int *)calloc((size_t)flops, sizeof(int));
  m.unknown = (int *)calloc((size_t)unknowns + 1, sizeof(int));
  m.node_v = (lane_t *)calloc((size_t)(flops + gates), sizeof(lane_t));
  m.node_u = (lane_t *)calloc((size_t)(flops + gates), sizeof(lane_t));
  m.run_v = (lane_t *)calloc((size_t)flops, sizeof(lane_t));
  m.run_u = (lane_t *)calloc((size_t)flops, sizeof(lane_t));
  m.cut_v = (lane_t *)calloc((size_t)flops, sizeof(lane_t));
  m.cut_u = (lane_t *)calloc((size_t)flops, sizeof(lane_t));
  m.window_cycles = chains / channels + prpg_w / channels + chain_len;
  m.window_si = (int *)calloc((size_t)m.window_cycles, sizeof(int));
  m.window_prpg = (unsigned *)calloc((size_t)m.window_cycles, sizeof(unsigned));
  m.so = (int *)calloc((size_t)chain_len, sizeof(int));
  m.so_unknown = (int *)calloc((size_t)chain_len, sizeof(int));
  m.care_flop = (int *)calloc((size_t)flops, sizeof(int));
  m.care_value = (unsigned char *)calloc((size_t)flops, 1);
  m.link_v = (lane_t *)calloc((size_t)chains, sizeof(lane_t));
  m.link_u = (lane_t *)calloc((size_t)chains, sizeof(lane_t));
  if (!m.kind || !m.in0 || !m.in1 || !m.drive || !m.unknown || !m.node_v || !m.node_u ||
      !m.run_v || !m.run_u || !m.cut_v || !m.cut_u || !m.window_si || !m.window_prpg || !m.so ||
      !m.so_unknown || !m.care_flop || !m.care_value || !m.link_v || !m.link_u)
    return fail("out of memory", file);

  /* GATES, D INPUTS, UNKNOWN FLOPS */
  for (int g = 0; g < gates; g++) {
    int kind, a, b;
    if (fscanf(file, "%d %d %d", &kind, &a, &b) != 3) return fail("gate line unreadable", file);
    if (kind < GATE_AND || kind > GATE_BUF || a < 0 || a >= flops + g || b < 0 || b >= flops + g)
      return fail("gate out of range or out of topological order", file);
    m.kind[g] = (unsigned char)kind;
    m.in0[g] = a;
    m.in1[g] = (kind == GATE_NOT || kind == GATE_BUF) ? a : b;
  }
  for (int f = 0; f < flops; f++) {
    if (fscanf(file, "%d", &m.drive[f]) != 1) return fail("D line unreadable", file);
    if (m.drive[f] < 0 || m.drive[f] >= flops + gates) return fail("D node out of range", file);
  }
  for (int i = 0; i < unknowns; i++) {
    if (fscanf(file, "%d", &m.unknown[i]) != 1) return fail("unknown flop unreadable", file);
    if (m.unknown[i] < 0 || m.unknown[i] >= flops) return fail("unknown flop out of range", file);
    m.xchains[(m.unknown[i] / chain_len) >> 5] |= 1u << ((m.unknown[i] / chain_len) & 31);
  }
  fclose(file);

  for (int c = 0; c < chains; c++) {
    m.valid[c >> 5] |= 1u << (c & 31);
    for (unsigned k = 0; k < 3; k++)
      m.tapmask[c] |= 1u << HLSC_LBIST_PS_TAP((unsigned)prpg_w, (unsigned)c, k);
  }
  m.ready = 1;
  return 0;
}

void lbist_ref_set_fault(int kind, int node) {
  if (kind < LBIST_FAULT_NONE || kind > LBIST_FAULT_STF ||
      (kind != LBIST_FAULT_NONE && (node < 0 || node >= m.flops + m.gates))) {
    fprintf(stderr, "lbist_ref: fault %d on node %d refused\n", kind, node);
    kind = LBIST_FAULT_NONE;
  }
  m.fault_kind = kind;
  m.fault_node = kind == LBIST_FAULT_NONE ? -1 : node;
}

void lbist_ref_set_mask_word(int k, int bits) {
  if (k >= 0 && k < MASK_WORDS) m.mask[k] = (unsigned)bits;
}

int lbist_ref_flops(void) {
  return m.flops;
}

int lbist_ref_gates(void) {
  return m.gates;
}

int lbist_ref_unknown_flop(int i) {
  return (i >= 0 && i < m.unknowns) ? m.unknown[i] : -1;
}

int lbist_ref_keyon_mask_word(int k) {
  return (k >= 0 && k < MASK_WORDS) ? (int)m.xchains[k] : 0;
}

/* LBIST RUN */
/* Every load replaces the whole CUT state with PRPG bits, so the patterns are independent
   and run 64 at a time, one per lane. Only the PRPG and the MISR are sequential. */
int lbist_ref_run(int seed, int patterns, int shift_div, int se_settle, int capture_pulses_n) {
  int n = m.chain_len;
  unsigned prpg, misr = width_mask(m.misr_w);
  int unknown = 0;
  unsigned sample[MASK_WORDS], sample_u[MASK_WORDS];

  m.run_unknown = 1;
  if (!m.ready) {
    fprintf(stderr, "lbist_ref: run before init\n");
    return 0;
  }
  if (patterns < 1 || patterns > 65535 || (capture_pulses_n != 1 && capture_pulses_n != 2) ||
      (shift_div != 1 && shift_div != 2 && shift_div != 4 && shift_div != 8) || se_settle < 1 ||
      se_settle > 15) {
    fprintf(stderr, "lbist_ref: profile P %d D %d S %d C %d refused\n", patterns, shift_div,
            se_settle, capture_pulses_n);
    return 0;
  }
  prpg = (unsigned)seed & width_mask(m.prpg_w);

  for (int base = 0; base < patterns; base += LANES) {
    int lanes = patterns - base < LANES ? patterns - base : LANES;

    /* loads base to base + lanes - 1 */
    memset(m.run_v, 0, sizeof(lane_t) * (size_t)m.flops);
    memset(m.run_u, 0, sizeof(lane_t) * (size_t)m.flops);
    for (int lane = 0; lane < lanes; lane++) {
      for (int s = 0; s < n; s++) {
        for (int c = 0; c < m.chains; c++)
          if (parity32(prpg & m.tapmask[c])) m.run_v[c * n + n - 1 - s] |= (lane_t)1 << lane;
        prpg = galois_step(m.prpg_w, prpg, 0);
      }
    }

    capture_pulses(m.run_v, m.run_u, capture_pulses_n);

    /* unloads base + 1 to base + lanes, every sample tagged */
    for (int lane = 0; lane < lanes; lane++) {
      for (int s = 0; s < n; s++) {
        memset(sample, 0, sizeof(sample));
        memset(sample_u, 0, sizeof(sample_u));
        for (int c = 0; c < m.chains; c++) {
          int f = c * n + n - 1 - s;
          sample[c >> 5] |= (unsigned)((m.run_v[f] >> lane) & 1u) << (c & 31);
          sample_u[c >> 5] |= (unsigned)((m.run_u[f] >> lane) & 1u) << (c & 31);
        }
        if (unknown_lines(sample_u, m.mask)) unknown = 1;
        misr = galois_step(m.misr_w, misr, (unsigned)lbist_ref_compact_lines(sample, m.mask));
      }
    }
  }
  m.run_unknown = unknown;
  return (int)misr;
}

/* A dead CUT, whose scan-out stays at 0: the lines are 0 whatever the mask, so the MISR
   only steps from all ones, once per tagged sample. */
int lbist_ref_run_zero(int patterns) {
  unsigned misr = width_mask(m.misr_w);
  long samples = (long)patterns * m.chain_len;

  m.run_unknown = 1;
  if (!m.ready) {
    fprintf(stderr, "lbist_ref: run before init\n");
    return 0;
  }
  if (patterns < 1 || patterns > 65535) {
    fprintf(stderr, "lbist_ref: %d patterns refused\n", patterns);
    return 0;
  }
  for (long k = 0; k < samples; k++) misr = galois_step(m.misr_w, misr, 0);
  m.run_unknown = 0;
  return (int)misr;
}

int lbist_ref_run_unknown(void) {
  return m.run_unknown;
}

int lbist_ref_keyon_signature(void) {
  unsigned saved_mask[MASK_WORDS];
  int saved_kind = m.fault_kind, saved_node = m.fault_node;

  if (!m.ready) {
    fprintf(stderr, "lbist_ref: key-on signature before init\n");
    m.run_unknown = 1;
    return 0;
  }
  if (!m.keyon_valid) {
    memcpy(saved_mask, m.mask, sizeof(saved_mask));
    memcpy(m.mask, m.xchains, sizeof(m.mask));
    m.fault_kind = LBIST_FAULT_NONE;
    m.fault_node = -1;
    m.keyon_sig = (unsigned)lbist_ref_run((int)LBIST_REF_KEYON_SEED, LBIST_REF_KEYON_PATTERNS,
                                          LBIST_REF_KEYON_SHIFT_DIV, LBIST_REF_KEYON_SE_SETTLE,
                                          LBIST_REF_KEYON_CAPTURE_PULSES);
    m.keyon_unknown = m.run_unknown;
    m.keyon_valid = 1;
    memcpy(m.mask, saved_mask, sizeof(saved_mask));
    m.fault_kind = saved_kind;
    m.fault_node = saved_node;
  }
  m.run_unknown = m.keyon_unknown;
  return (int)m.keyon_sig;
}

/* TIMING FIGURES */
int lbist_ref_period(int shift_div, int se_settle, int capture_pulses_n) {
  return m.chain_len * shift_div + 2 * se_settle + capture_pulses_n;
}

int lbist_ref_result_latency(int se_settle) {
  return se_settle + m.cut_rst_cycles + 2;
}

int lbist_ref_run_cycles(int patterns, int shift_div, int se_settle, int capture_pulses_n) {
  return 2 * se_settle + patterns * lbist_ref_period(shift_div, se_settle, capture_pulses_n) +
         m.chain_len * shift_div + m.cut_rst_cycles + 1;
}

/* ATE COMPRESSED */
static int mask_cycles(void) {
  return m.chains / m.channels;
}

static int fill_cycles(void) {
  return m.prpg_w / m.channels;
}

void lbist_ref_ate_reset(void) {
  if (!m.ready) return;
  memset(m.cut_v, 0, sizeof(lane_t) * (size_t)m.flops);
  memset(m.cut_u, 0, sizeof(lane_t) * (size_t)m.flops);
  m.window_ready = 0;
  m.unencodable = 0;
  m.care_count = 0;
  memset(m.so, 0, sizeof(int) * (size_t)m.chain_len);
  memset(m.so_unknown, 0, sizeof(int) * (size_t)m.chain_len);
}

int lbist_ref_ate_window_cycles(void) {
  return m.window_cycles;
}

/* Concrete PRPG states of the prepared window: window_prpg[j] is R(j) */
static void window_states(void) {
  int first = mask_cycles();
  unsigned r = 0;
  m.window_prpg[0] = 0;
  for (int j = 0; j + 1 < fill_cycles() + m.chain_len; j++) {
    r = galois_step(m.prpg_w, r, inject((unsigned)m.window_si[first + j]));
    m.window_prpg[j + 1] = r;
  }
}

static int loaded_bit(int flop) {
  int c = flop / m.chain_len;
  int p = flop % m.chain_len;
  return (int)parity32(m.window_prpg[fill_cycles() + m.chain_len - 1 - p] & m.tapmask[c]);
}

/* Gaussian elimination over the fill and shift injection bits. Every care bit is one
   equation. A row's lowest set column is its pivot, so a new row is reduced from the low
   end and stored where it first finds a free pivot. */
int lbist_ref_ate_pattern(int rng_seed, int care_bits) {
  int first = mask_cycles();
  int fill = fill_cycles();
  int n = m.chain_len;
  int vars = m.channels * (fill + n - 1);
  int words = (vars + 63) / 64;
  uint64_t rng = (uint64_t)(unsigned)rng_seed * 0x2545F4914F6CDD1Dull + 1;
  uint64_t *state, *rows, *row, *x;
  unsigned char *rhs;
  int *pivot, *order, *by_state;
  int ok = 1, used = 0;

  if (!m.ready) return 0;
  m.window_ready = 0;
  if (care_bits < 0) care_bits = 0;
  if (care_bits > m.flops) care_bits = m.flops;

  /* MASK: unknown-flop chains and every chain the unload would carry unknown */
  memcpy(m.window_mask, m.xchains, sizeof(m.window_mask));
  for (int f = 0; f < m.flops; f++)
    if (m.cut_u[f] & 1u) m.window_mask[(f / n) >> 5] |= 1u << ((f / n) & 31);

  /* CARE BITS */
  order = (int *)malloc(sizeof(int) * (size_t)m.flops);
  state = (uint64_t *)calloc((size_t)m.prpg_w * (size_t)words, sizeof(uint64_t));
  rows = (uint64_t *)calloc((size_t)(care_bits + 1) * (size_t)words, sizeof(uint64_t));
  row = (uint64_t *)calloc((size_t)words, sizeof(uint64_t));
  x = (uint64_t *)calloc((size_t)words, sizeof(uint64_t));
  rhs = (unsigned char *)calloc((size_t)care_bits + 1, 1);
  pivot = (int *)malloc(sizeof(int) * (size_t)vars);
  by_state = (int *)malloc(sizeof(int) * (size_t)(care_bits + 1));
  if (!order || !state || !rows || !row || !x || !rhs || !pivot || !by_state) {
    fprintf(stderr, "lbist_ref: out of memory\n");
    ok = 0;
    goto done;
  }
  for (int f = 0; f < m.flops; f++) order[f] = f;
  for (int i = 0; i < care_bits; i++) {
    int j = i + (int)(rng_next(&rng) % (uint64_t)(m.flops - i));
    int t = order[i];
    order[i] = order[j];
    order[j] = t;
    m.care_flop[i] = order[i];
    m.care_value[i] = (unsigned char)(rng_next(&rng) & 1u);
  }
  m.care_count = care_bits;
  for (int v = 0; v < vars; v++) pivot[v] = -1;

  /* care bits sorted by the PRPG state R(j) that loads them: cell p takes R(fill + n - 1 - p) */
  {
    int k = 0;
    for (int p = n - 1; p >= 0; p--)
      for (int i = 0; i < care_bits; i++)
        if (m.care_flop[i] % n == p) by_state[k++] = i;
  }

  /* SYMBOLIC PRPG, R(0) = 0 */
  for (int j = 0, next = 0; j < fill + n && ok; j++) {
    if (j > 0) {
      uint64_t *top = state + (size_t)(m.prpg_w - 1) * (size_t)words;
      memcpy(row, top, sizeof(uint64_t) * (size_t)words);
      for (int i = m.prpg_w - 1; i >= 1; i--) {
        uint64_t *dst = state + (size_t)i * (size_t)words;
        memcpy(dst, state + (size_t)(i - 1) * (size_t)words, sizeof(uint64_t) * (size_t)words);
        if ((lbist_ref_poly(m.prpg_w) >> i) & 1)
          for (int w = 0; w < words; w++) dst[w] ^= row[w];
      }
      memcpy(state, row, sizeof(uint64_t) * (size_t)words);
      for (int h = 0; h < m.channels; h++) {
        int v = (j - 1) * m.channels + h;
        state[(size_t)(h * (m.prpg_w / m.channels)) * (size_t)words + (size_t)(v >> 6)] ^=
            (uint64_t)1 << (v & 63);
      }
    }
    if (j < fill) continue;

    /* EQUATIONS OF THE CELLS LOADED FROM R(j) */
    while (next < care_bits && m.care_flop[by_state[next]] % n == fill + n - 1 - j) {
      int i = by_state[next++];
      int c = m.care_flop[i] / n;
      uint64_t *eq = rows + (size_t)used * (size_t)words;
      unsigned char b = m.care_value[i];
      memset(eq, 0, sizeof(uint64_t) * (size_t)words);
      for (int t = 0; t < m.prpg_w; t++)
        if ((m.tapmask[c] >> t) & 1u)
          for (int w = 0; w < words; w++) eq[w] ^= state[(size_t)t * (size_t)words + (size_t)w];
      for (int w = 0; w < words && ok; w++) {
        while (eq[w]) {
          int col = w * 64 + lowest_bit(eq[w]);
          if (pivot[col] < 0) {
            pivot[col] = used;
            rhs[used++] = b;
            goto placed;
          }
          {
            const uint64_t *p = rows + (size_t)pivot[col] * (size_t)words;
            for (int z = w; z < words; z++) eq[z] ^= p[z];
            b ^= rhs[pivot[col]];
          }
        }
      }
      if (b) ok = 0;
    placed:;
    }
  }
  if (!ok) {
    m.unencodable++;
    goto done;
  }

  /* SOLUTION: free variables random, pivots from the highest column down */
  for (int w = 0; w < words; w++) x[w] = rng_next(&rng);
  if (vars & 63) x[words - 1] &= ((uint64_t)1 << (vars & 63)) - 1;
  for (int col = vars - 1; col >= 0; col--) {
    const uint64_t *p;
    uint64_t acc = 0;
    if (pivot[col] < 0) continue;
    p = rows + (size_t)pivot[col] * (size_t)words;
    x[col >> 6] &= ~((uint64_t)1 << (col & 63));
    for (int w = 0; w < words; w++) acc ^= p[w] & x[w];
    acc ^= acc >> 32;
    if ((parity32((unsigned)acc) ^ rhs[pivot[col]]) & 1u) x[col >> 6] |= (uint64_t)1 << (col & 63);
  }

  /* CHANNEL BITS OF THE WINDOW */
  for (int k = 0; k < first; k++) {
    int bits = 0;
    for (int h = 0; h < m.channels; h++)
      bits |= word_bit(m.window_mask, k * m.channels + h) << h;
    m.window_si[k] = bits;
  }
  for (int j = 0; j + 1 < fill + n; j++) {
    int bits = 0;
    for (int h = 0; h < m.channels; h++) {
      int v = j * m.channels + h;
      bits |= (int)((x[v >> 6] >> (v & 63)) & 1u) << h;
    }
    m.window_si[first + j] = bits;
  }
  m.window_si[m.window_cycles - 1] = (int)(rng_next(&rng) & width_mask(m.channels));
  window_states();
  m.window_ready = 1;

done:
  free(order);
  free(state);
  free(rows);
  free(row);
  free(x);
  free(rhs);
  free(pivot);
  free(by_state);
  return m.window_ready;
}

int lbist_ref_ate_unencodable(void) {
  return m.unencodable;
}

int lbist_ref_ate_si(int k) {
  if (!m.window_ready || k < 0 || k >= m.window_cycles) return 0;
  return m.window_si[k];
}

int lbist_ref_ate_mask_word(int k) {
  return (k >= 0 && k < MASK_WORDS) ? (int)m.window_mask[k] : 0;
}

int lbist_ref_ate_care_count(void) {
  return m.care_count;
}

int lbist_ref_ate_care_flop(int i) {
  return (i >= 0 && i < m.care_count) ? m.care_flop[i] : -1;
}

int lbist_ref_ate_care_value(int i) {
  return (i >= 0 && i < m.care_count) ? m.care_value[i] : -1;
}

int lbist_ref_ate_care_ok(void) {
  if (!m.window_ready) return 0;
  window_states();
  for (int i = 0; i < m.care_count; i++)
    if (loaded_bit(m.care_flop[i]) != m.care_value[i]) return 0;
  return 1;
}

void lbist_ref_ate_apply_window(void) {
  int n = m.chain_len;
  unsigned sample[MASK_WORDS], sample_u[MASK_WORDS];

  if (!m.window_ready) {
    fprintf(stderr, "lbist_ref: no window prepared\n");
    return;
  }
  window_states();
  for (int s = 0; s < n; s++) {
    unsigned r = m.window_prpg[fill_cycles() + s];

    /* UNLOAD OF SHIFT EDGE s */
    memset(sample, 0, sizeof(sample));
    memset(sample_u, 0, sizeof(sample_u));
    for (int c = 0; c < m.chains; c++) {
      sample[c >> 5] |= (unsigned)(m.cut_v[c * n + n - 1] & 1u) << (c & 31);
      sample_u[c >> 5] |= (unsigned)(m.cut_u[c * n + n - 1] & 1u) << (c & 31);
    }
    m.so_unknown[s] = (int)unknown_pins(unknown_lines(sample_u, m.window_mask));
    m.so[s] = lbist_ref_lines_to_pins(lbist_ref_compact_lines(sample, m.window_mask)) &
              ~m.so_unknown[s];

    /* SHIFT */
    for (int c = 0; c < m.chains; c++) {
      lane_t *cv = m.cut_v + c * n;
      lane_t *cu = m.cut_u + c * n;
      memmove(cv + 1, cv, sizeof(lane_t) * (size_t)(n - 1));
      memmove(cu + 1, cu, sizeof(lane_t) * (size_t)(n - 1));
      cv[0] = parity32(r & m.tapmask[c]) ? ALL_LANES : 0;
      cu[0] = 0;
    }
  }
  m.window_ready = 0;
}

int lbist_ref_ate_so(int s) {
  return (s >= 0 && s < m.chain_len) ? m.so[s] : 0;
}

int lbist_ref_ate_so_unknown(int s) {
  return (s >= 0 && s < m.chain_len) ? m.so_unknown[s] : 0;
}

void lbist_ref_ate_capture(int pulses) {
  if (m.ready) capture_pulses(m.cut_v, m.cut_u, pulses);
}

/* ATE BYPASS */
/* link_v[h * G + i], i < G - 1, sits between chains hG + i and hG + i + 1, and
   link_v[h * G + G - 1] is the scan-out flop of long chain h. */
void lbist_ref_bypass_reset(void) {
  if (!m.ready) return;
  memset(m.cut_v, 0, sizeof(lane_t) * (size_t)m.flops);
  memset(m.cut_u, 0, sizeof(lane_t) * (size_t)m.flops);
  memset(m.link_v, 0, sizeof(lane_t) * (size_t)m.chains);
  memset(m.link_u, 0, sizeof(lane_t) * (size_t)m.chains);
  m.bypass_unknown = 0;
}

int lbist_ref_bypass_shift(int in_bits) {
  int n = m.chain_len;
  int group = m.chains / m.channels;
  int out = 0, out_u = 0;

  if (!m.ready) return 0;
  for (int h = 0; h < m.channels; h++) {
    lane_t carry_v = ((in_bits >> h) & 1) ? ALL_LANES : 0;
    lane_t carry_u = 0;
    for (int i = 0; i < group; i++) {
      int c = h * group + i;
      lane_t *cv = m.cut_v + c * n;
      lane_t *cu = m.cut_u + c * n;
      lane_t last_v = cv[n - 1], last_u = cu[n - 1];
      lane_t link_v = m.link_v[c], link_u = m.link_u[c];
      memmove(cv + 1, cv, sizeof(lane_t) * (size_t)(n - 1));
      memmove(cu + 1, cu, sizeof(lane_t) * (size_t)(n - 1));
      cv[0] = carry_v;
      cu[0] = carry_u;
      m.link_v[c] = last_v;
      m.link_u[c] = last_u;
      carry_v = link_v;
      carry_u = link_u;
    }
    out |= (int)(m.link_v[h * group + group - 1] & 1u) << h;
    out_u |= (int)(m.link_u[h * group + group - 1] & 1u) << h;
  }
  m.bypass_unknown = out_u;
  return out;
}

int lbist_ref_bypass_unknown(void) {
  return m.bypass_unknown;
}

void lbist_ref_bypass_capture(int pulses) {
  if (m.ready) capture_pulses(m.cut_v, m.cut_u, pulses);
}
