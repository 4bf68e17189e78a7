#ifndef HLSC_LBIST_REF_H
#define HLSC_LBIST_REF_H

#ifdef __cplusplus
extern "C" {
#endif

/* FAULT KINDS */
enum lbist_ref_fault {
  LBIST_FAULT_NONE,
  LBIST_FAULT_SA0,
  LBIST_FAULT_SA1,
  LBIST_FAULT_STR, /* slow to rise */
  LBIST_FAULT_STF  /* slow to fall */
};

/* KEY-ON PROFILE, the block's defaults with the unknown chains masked */
#define LBIST_REF_KEYON_SEED           0x2545F491u
#define LBIST_REF_KEYON_PATTERNS       4096
#define LBIST_REF_KEYON_SHIFT_DIV      2
#define LBIST_REF_KEYON_SE_SETTLE      2
#define LBIST_REF_KEYON_CAPTURE_PULSES 2

/* SETUP */
int lbist_ref_init(const char *table, int chains, int chain_len, int channels, int prpg_w,
                   int misr_w, int cut_rst_cycles);
void lbist_ref_set_fault(int kind, int node);
void lbist_ref_set_mask_word(int k, int bits);

/* LBIST RUN */
int lbist_ref_run(int seed, int patterns, int shift_div, int se_settle, int capture_pulses);
int lbist_ref_run_zero(int patterns); /* scan-out held at 0 */
int lbist_ref_run_unknown(void);
int lbist_ref_keyon_signature(void);
int lbist_ref_keyon_mask_word(int k); /* chains holding unknown flops */

/* TIMING FIGURES */
int lbist_ref_period(int shift_div, int se_settle, int capture_pulses);
int lbist_ref_result_latency(int se_settle);
int lbist_ref_run_cycles(int patterns, int shift_div, int se_settle, int capture_pulses);

/* ATE COMPRESSED */
void lbist_ref_ate_reset(void);
int lbist_ref_ate_pattern(int rng_seed, int care_bits);
int lbist_ref_ate_unencodable(void);
int lbist_ref_ate_window_cycles(void);
int lbist_ref_ate_si(int k);
void lbist_ref_ate_apply_window(void);
int lbist_ref_ate_so(int s);
int lbist_ref_ate_so_unknown(int s);
int lbist_ref_ate_care_ok(void);
void lbist_ref_ate_capture(int pulses);
int lbist_ref_ate_mask_word(int k);     /* per-pattern mask of the prepared window */
int lbist_ref_ate_care_count(void);
int lbist_ref_ate_care_flop(int i);
int lbist_ref_ate_care_value(int i);

/* ATE BYPASS */
void lbist_ref_bypass_reset(void);
int lbist_ref_bypass_shift(int in_bits);
int lbist_ref_bypass_unknown(void); /* unknown bits of the last bypass_shift result */
void lbist_ref_bypass_capture(int pulses);

/* NETLIST AND BUILDING BLOCKS */
int lbist_ref_flops(void);
int lbist_ref_gates(void);
int lbist_ref_unknown_flop(int i); /* -1 past the last */
int lbist_ref_poly(int width);
int lbist_ref_step(int width, int state, int input);
int lbist_ref_phase(int chain, int prpg_state);
int lbist_ref_compact_lines(const unsigned *sample, const unsigned *mask);
int lbist_ref_lines_to_pins(int lines);

#ifdef __cplusplus
}
#endif

#endif
