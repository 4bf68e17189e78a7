#include "hlsc_ref.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* SIZES FROM THE PACKAGE */
#define SEQ_MOD        65536
#define LAT_RESET      64
#define SB_ENTRIES     176
#define LQ_ENTRIES     256
#define SE_ENTRIES     16
#define RD_OPEN_MAX    8
#define RD_ORPHAN_MAX  16    /* open lead reads and orphans together */
#define EVT_ENTRIES    8
#define EVT_MASK_AT    6
#define NUM_SRC        7
#define NUM_REGIONS    4
#define HALT_TIMEOUT   64
#define WR_TIMEOUT_MAX 6
#define SL_LAST        41
#define IRQ_LINES      5

/* Rings are indexed by absolute counters modulo their size */
#define LEAD_RING      8192
#define SB_RING        1024
#define RD_RING        1024
#define LQ_RING        1024
#define MSG_RING       256
#define HIST           8

enum { KIND_OTHER, KIND_LOAD, KIND_STORE, KIND_CSR, KIND_WFI, KIND_MRET, KIND_TRAP };
enum { TRAP_NONE, TRAP_EXC, TRAP_IRQ, TRAP_NMI };
enum { MODE_SPLIT, MODE_DETECT, MODE_ROLLBACK };
enum { SRC_COMPARE, SRC_TIMING, SRC_LOADADDR, SRC_LEADBUS, SRC_REPLAY, SRC_WRERR, SRC_HALTTO };
enum { EVT_IRQ, EVT_NMI, EVT_WAKE };
enum { HALT_NONE, HALT_ROLLBACK, HALT_RESYNC, HALT_SAFE };
enum { ACT_NONE, ACT_ROLLBACK, ACT_SAFE };

static const uint32_t IRQ_CAUSE[IRQ_LINES] = {3, 7, 11, 16, 17};

static const char *const SRC_NAME[NUM_SRC] = {"compare",      "timing", "load address",
                                              "lead bus",     "replay", "write error",
                                              "halt timeout"};

/* RECORDS */
typedef struct {
  uint16_t seq;
  int slot;
  int64_t cycle;
  int kind;
  int trap_kind;
  int cnt_rd;
  int laf;
  uint32_t pc;
  uint32_t insn;
  uint32_t npc;
  uint32_t rd;
  uint32_t val;
  uint32_t strb;
  uint32_t csr_we;
  uint32_t csr_addr;
  uint32_t csr_val;
} rec_t;

typedef struct {
  rec_t rec;
  int64_t deadline;
  int latency;
  int64_t store_no;   /* store-buffer entry of a STORE record, else -1 */
  int64_t load_no;    /* load-queue entry of a load-class record, else -1 */
  int64_t pace;       /* trailing cycle by the certain schedule, PACE_NONE outside lockstep */
  int64_t hold_start; /* evaluation cycle at which its write was first missing */
  int64_t room;       /* evaluations with room since the hold started */
  int64_t room_at;    /* report cycle of the last one counted */
} lead_t;

typedef struct {
  rec_t rec;
  int valid;
} trail_t;

/* STORE BUFFER */
typedef struct {
  uint32_t addr;
  int size;
  int len;
  int id;
  uint32_t data;  /* word lanes */
  uint32_t strb;  /* lanes within the word */
  uint64_t wdata;
  uint32_t wstrb;
  int bad;
  int se;
  int64_t entered;
  int verified;
  int64_t verified_at; /* earliest cycle the outcome takes effect */
  int aw_done;
  int w_done;
  int answered;
  int64_t answered_at;
  int discarded;
  uint16_t seq;
} store_t;

/* LEAD READS */
typedef struct {
  int id;
  uint32_t addr;
  int len;
  int size;
  int legal;
  int se;
  int64_t accepted;
  int local;          /* answered locally in a halt */
  int from_retained;  /* answered from a retained entry in a replay */
  int64_t retained_no;
  int64_t retained_read;  /* read whose response fills that entry */
  int retained_known;     /* the entry's answer, kept for a later rollback */
  uint64_t retained_data;
  int retained_resp;
  int to_send;        /* must still go to the interconnect */
  int sent;
  int64_t sent_at;    /* AR handshake on the interconnect */
  int64_t first_valid;
  int known;          /* expected answer known */
  int64_t known_at;
  uint64_t data;
  int resp;
  int beats;
  int done;
  int64_t lq_no;      /* load-queue entry, -1 in split mode or a halt */
  int split_alt_known; /* split mode: merged with the stores unanswered at acceptance */
  uint64_t split_alt_data;
  int real_known;     /* interconnect answer, unmerged */
  uint64_t real_data;
  int real_resp;
  int alt_known;      /* answer expected before the halt rose */
  uint64_t alt_data;
  int alt_resp;
  int64_t merge_after; /* lead writes that must complete before its answer is known */
  int merge_pending;   /* answered by the interconnect, older writes still missing their AW */
} lread_t;

/* LOAD QUEUE */
typedef struct {
  uint32_t addr;
  int size;
  int len;
  int se;
  int filled;
  int64_t filled_at;
  uint64_t data;
  int resp;
  int64_t lead_read; /* lead read number that fills it */
} lq_t;

/* RETAINED SIDE-EFFECTING READS KEPT FOR A REPLAY */
typedef struct {
  uint32_t addr;
  int size;
  int len;
  int sent;
  int filled;
  uint64_t data;
  int resp;
  int64_t lead_read;
} retained_t;

/* Split-mode transfer of the trailing core */
#define SP_MAX 256
typedef struct {
  int id;
  uint32_t addr;
  int len;
  int size;
  uint64_t data;
  uint32_t strb;
  int resp;
  int last;
  int trail;
  int legal;
  int answered;
} sp_t;

/* TRAILING READS */
typedef struct {
  int id;
  uint32_t addr;
  int len;
  int size;
  int64_t accepted;
  int64_t lq_no;
  int local;
  int passed;         /* sent to the interconnect in split mode */
  int beats;
  int checked_addr;
  int halt_local;     /* split mode: accepted in a halt, answered OKAY and 0 */
} tread_t;

/* INTERRUPT EVENTS */
typedef struct {
  uint16_t seq;       /* S */
  int kind;
  uint32_t lines;
  int nmi;            /* wake event with lead_nmi high from the WFI to S + 1 */
  int64_t created;    /* e */
  int trail_done;
  int64_t trail_u;    /* -1 until known */
  int64_t trail_step1;
  int64_t trail_r;    /* cycle trailing record S + 1 appeared, -1 until then */
  int64_t trail_e;    /* e for the trailing core, -1 until the lead retired S + 1 */
  int trail_e_add;    /* 2, or 3 when a replay ran in cycle e + 1 */
  int at_flush;       /* wake event logged at a rollback flush */
  int lead_replay;    /* still to be delivered to the lead in a replay */
  int64_t lead_u;
  int64_t lead_step1;
  int64_t lead_r;
  int lead_done;
} event_t;

/* PACE SCHEDULE OF THE FASTEST TRAILING CORE */
#define PACE_NONE (INT64_MIN / 4)
enum { PACE_OPEN, PACE_ONE, PACE_CLOSED };

typedef struct {
  int64_t last;       /* trailing cycle of the last record */
  int64_t before;     /* and of the record before it */
  int64_t read;       /* read cycle of the last load-class record */
  int64_t write;      /* write cycle of the last store */
  int64_t floor;      /* admission floor of the last event record */
  int after_wfi;      /* the last record is a WFI */
  int fresh;          /* no record since the schedule started */
} pace_t;

/* EXPECTED PORT EFFECT OF A FAULT */
typedef struct {
  int active;
  int action;         /* ACT_ROLLBACK or ACT_SAFE */
  int64_t lo;
  int64_t hi;
  int64_t reference;  /* deadline or report cycle for the figures */
  int src;
} expect_t;

/* HALT EPISODE */
typedef struct {
  int kind;
  int64_t rise;
  uint16_t lead_close;
  uint16_t trail_close;
  int64_t both_halted;
  int64_t load_start;
  int load_cycles;
  int64_t fault_at;   /* report cycle of the rollback's fault */
  int loaded_ok;
  uint32_t load_data[SL_LAST + 1];
  int werr_seen;
  int sb_full;
  int64_t last_answer; /* last read answered locally before both cores halted */
  int new_mode;
  int new_latency;
  int fence_reported;
  int64_t safe_by;
} halt_t;

/* PHASES OF THE LAST ROLLBACK AND WHAT THE FAULT MET */
typedef struct {
  int64_t fault;
  int64_t rise;
  int64_t halted;
  int64_t answered;
  int64_t load;
  int64_t fall;
  int64_t resumed;    /* both halted inputs low again, -1 until then */
  int sb_used;
  int room_short;     /* lead fence closed because the free entries miss the retired stores */
  int events;
  int lead_reads;
  int trail_reads;
} rollback_t;

typedef struct {
  uint32_t x[32];
  uint32_t csr[7];    /* mstatus, mie, mtvec, mscratch, mepc, mcause, mtval */
  uint32_t pc;
  uint16_t next_seq;
  int nmi;
  int any_verified;
} shadow_t;

typedef struct {
  uint32_t base;
  uint32_t mask;
  int en;
} region_t;

/* MODEL STATE */
static struct {
  int64_t cycle;
  int in_reset;
  int started;
  int expect_no_faults;

  /* Configuration in force */
  int mode;
  int latency;
  uint32_t wr_timeout;
  region_t region[NUM_REGIONS];
  uint32_t thresh[NUM_SRC];
  uint32_t leak[NUM_SRC];

  /* Register file as software sees it */
  uint32_t ctrl_mode;
  int resync_req;
  int64_t resync_req_at;
  uint32_t latency_reg;
  uint32_t irq_status;
  uint32_t irq_status_unsure; /* bits that may still be changing */
  uint32_t irq_status_either; /* bits a write cleared near their set, either value until set */
  int64_t irq_status_unsure_until[5];
  uint32_t irq_enable;
  uint32_t bucket[NUM_SRC];
  uint32_t bucket_maybe[NUM_SRC]; /* faults in the bucket that the design may not have counted */
  int64_t la_at[16];              /* references of the last load-address faults */
  int la_count;
  uint32_t leak_count[NUM_SRC];
  int ff_valid;
  int ff_src;
  uint16_t ff_seq;
  int ff_slot;
  uint32_t ff_diff;
  uint32_t ff_pc;
  int64_t ff_at;
  int werr_valid;
  uint32_t werr_addr;
  uint32_t werr_resp;
  int64_t werr_at;
  uint32_t last_event;
  int64_t last_event_at;
  uint64_t stat_rollback;
  uint64_t stat_verify;
  uint64_t stat_replay;
  uint64_t stat_rbtime;
  int64_t stat_rollback_at;
  uint16_t last_vseq;
  int last_vseq_valid;
  uint16_t vseq_hist[HIST];
  int vseq_valid_hist[HIST];
  uint64_t verify_hist[HIST];

  /* Pending configuration writes, applied from the next cycle */
  int cfg_pending;
  uint32_t pend_addr[16];
  uint32_t pend_data[16];
  int pend_count;

  /* Sequence numbering */
  uint16_t lead_next;
  uint16_t trail_next;
  uint16_t lead_last_now;   /* lead_last of the current cycle */
  uint16_t trail_last_now;
  int64_t lead_count;
  int64_t trail_count;
  int64_t wraps;

  /* Lead records waiting for their outcome */
  lead_t lead[LEAD_RING];
  int64_t lead_head;
  int64_t lead_tail;
  int64_t prev1_tmin, prev2_tmin, prev1_tmax, prev2_tmax;
  int stopped;               /* verification stopped at a fault */
  trail_t trail[SEQ_MOD];
  int64_t trail_cycle[SEQ_MOD];
  int64_t lead_deadline[SEQ_MOD];

  /* Store buffer */
  store_t sb[SB_RING];
  int64_t sb_head;           /* oldest entry not answered or discarded */
  int64_t sb_tail;
  int64_t sb_release;        /* next entry to release */
  int64_t sb_aw_next;
  int64_t sb_w_next;
  int64_t sb_answer_next;
  int64_t store_records;     /* STORE records numbered so far */
  int64_t released;
  int64_t answered;

  /* Lead write channel assembly */
  struct { int id; uint32_t addr; int len; int size; int64_t cycle; } s_aw[16];
  int s_aw_count;
  struct { uint64_t data; uint32_t strb; int last; int64_t cycle; } s_w[64];
  int s_w_count;
  int64_t lead_writes;       /* lead writes completed */
  int64_t lead_b_due[64];    /* completion cycles of writes waiting for BVALID */
  int lead_b_id[64];
  int lead_b_count;
  int t_aw_id[64];
  int t_aw_len[64];
  int t_aw_count;
  int t_w_beats;
  int t_b_id[64];
  int t_b_count;

  /* Lead reads */
  lread_t rd[RD_RING];
  int64_t rd_head;           /* oldest read not fully answered */
  int64_t rd_tail;
  int64_t rd_send;           /* next read to go to the interconnect */
  int64_t msent[RD_RING];
  int64_t msent_head;
  int64_t msent_tail;
  int lead_reads;

  /* Load queue */
  lq_t lq[LQ_RING];
  int64_t lq_head;           /* oldest entry whose record is not verified */
  int64_t lq_tail;
  int64_t load_records;      /* load-class records numbered so far */

  /* Retained reads for the replay */
  retained_t retained[SE_ENTRIES * 4];
  int retained_count;
  int retained_next;
  int se_held;               /* retained side-effecting entries in use */

  /* Trailing reads */
  tread_t trd[RD_RING];
  int64_t trd_head;
  int64_t trd_tail;
  int64_t trail_lq_next;
  int trail_reads;

  /* Events */
  event_t evt[64];
  int evt_count;
  int evt_trail_next;        /* oldest event not yet delivered to the trailing core */
  int lead_wfi_valid;
  uint16_t lead_wfi_seq;
  int64_t lead_wfi_cycle;
  uint32_t lead_irq_or;
  int lead_nmi_or;
  uint32_t wake_irq_or;      /* lines of its wake event, up to its first read */
  int wake_nmi_or;
  int wake_read_seen;        /* the lead presented a read from the cycle of its WFI record on */
  int lead_kept;             /* woken lead keeps its lines and NMI until its next boundary */
  uint32_t lead_kept_irq;
  int lead_kept_nmi;
  int dropped_hold;          /* an event dropped at a replay end that can still hold */
  uint16_t dropped_hold_seq; /* the trailing fence, at this number */
  int lead_nmi_active;       /* the lead is in its NMI handler, from its records */
  int lead_wfi_nmi_active;   /* and was at its last WFI */
  int64_t events_logged;
  int64_t event_pairs;       /* lead cycles that logged two events */
  int64_t flush_wakes;       /* wake events logged at a rollback flush */
  int64_t flush_wakes_lead;  /* taken by the replaying lead */
  int64_t flush_wakes_trail; /* taken by the trailing core */
  int64_t events_delivered;

  /* Interrupt inputs and presentation */
  uint32_t irq_in_hist[HIST];
  int nmi_in_hist[HIST];
  uint32_t lead_irq_hist[HIST];
  int evt_count_hist[HIST];
  int64_t nmi_edges;
  int64_t nmi_edge_last;
  int nmi_latch;             /* NMIs pending for the lead, up to three */
  int replay_nmi_repeat;     /* the lead's NMI trap repeats a logged one */
  int64_t replay_idle;       /* replay cycles held by an event with nothing retired */
  int64_t nmi_latch_at;
  int prev_lead_nmi;
  int prev_trail_nmi;
  int64_t replay_end_at;
  int64_t idle_end_at;       /* 64th cycle of an end by the idle count */
  uint16_t idle_end_fence;   /* where the event it dropped held the lead fence */
  int prev_fault_irq_expected;
  int64_t nmi_taken_last;
  int64_t lead_nmi_traps;
  uint32_t werr_hist[HIST];

  /* Fault expectations and halts */
  expect_t expect_halt;
  expect_t expect_safe;
  int safe;
  int64_t safe_at;
  int64_t safe_halt_by;
  halt_t halt;
  int halted_lead;
  int halted_trail;
  int prev_halt_req;
  int prev_safe;
  int rollback_pending_fault;
  int64_t rollback_fault_at;
  int rollback_rising;       /* a rollback is under way until its halt falls */
  uint16_t replay_end_seq;   /* E */
  int replay;
  int replay_e_retired;
  shadow_t shadow;
  uint32_t first_lead_pc;
  int first_lead_pc_valid;

  /* Interconnect channel queues */
  struct { int id; uint32_t addr; int len; int size; int64_t cycle; } m_aw[16];
  int m_aw_count;
  struct { uint64_t data; uint32_t strb; int last; int64_t cycle; } m_w[16];
  int m_w_count;
  int m_arvalid;              /* a lead read offered on the master */
  int m_ar_waiting;          /* ARVALID high without a handshake in the cycle before */
  int m_awvalid;
  int m_wvalid;
  int m_rready;
  int m_bready;

  /* Per-cycle levels of the lead slave */
  int l_arvalid, l_arready, l_awvalid, l_awready, l_wvalid, l_wready, l_rvalid, l_bvalid;
  int t_rvalid;
  int t_arvalid, t_arready;  /* trailing AR levels */
  int t_write_shown;         /* trailing AWVALID or WVALID high */
  int t_write_shown_prev;
  int64_t r_run_from[2];     /* first cycle of the R beat each core sees now, -1 when none */
  int r_waiting[2];          /* RVALID high without a handshake in the cycle before */
  int64_t lead_r_last_at;    /* cycle of the last lead R beat taken */
  int64_t lead_ar_sent_at;   /* cycle of the last lead AR handshake on the master */

  /* Control outputs sampled this cycle */
  int fence_en[2];
  uint16_t fence_seq[2];
  int halt_req[2];
  int halted_in[2];
  int sl_valid[2];
  int sl_idx[2][2];
  uint32_t sl_data[2][2];
  uint32_t core_irq[2];
  int core_nmi[2];
  int safe_state;
  int fault_irq;
  uint32_t irq_in;
  int nmi_in;
  int rec_this_cycle[2];

  /* Pace limit. Index 0 keeps the schedule from the inputs that certainly hold and
     index 1 from every input that may hold, so the design's fence lies between them. */
  pace_t pace[2];
  int pace_need[2];          /* lead fence of the next cycle by each schedule */
  int pace_traps[2];         /* a trap could reach the lead in this cycle */
  int pace_replay[2];        /* STATUS.REPLAY in this cycle */
  int pace_records;          /* lead records of this cycle taken into the schedule */
  int pace_outside;          /* one of them lies outside the choices of the certain schedule */
  int pace_first;            /* choice that stands for the first of them */
  int pace_first_store;
  int pace_nmi[2];           /* NMIs pending behind the synchronizer, fewest and most */
  int pace_nmi_takes;        /* lead NMI traps of this cycle that take a pending NMI */
  int64_t halt_fall_at;
  int64_t replay_reads_base; /* lead reads and load-class records at the last flush */
  int64_t replay_loads_base;
  int64_t loads_hist[2];     /* load-class records at the end of the last two cycles */

  /* Hold tracking for the lead fence and the write timeout */
  int64_t last_hold_cycle;
  int room_free_hist[HIST];  /* a free store-buffer entry in the next cycle */

  /* Statistics */
  int64_t verified;
  int64_t faults;
  int64_t rollbacks;
  int64_t discarded;  /* lead records retired and dropped unverified by rollbacks */
  int64_t resyncs;
  int64_t loads;
  int64_t detect_max;
  int64_t rollback_max;
  int64_t se_reads;
  int64_t replayed_reads;
  int64_t werr_count;
  int64_t replay_faults;
  int64_t stall;
  int64_t stall_maybe;       /* cycles at lead_last + 1 that the design may count or not */
  int64_t mismatch_irq;
  int64_t halt_sb_full;
  int64_t evt_record_cycle;  /* port cycle of the last lead record that logged an event */
  int64_t evt_hold_until;    /* last cycle of the lead fence's hold after that record */
  int evt_hold_optional;     /* logged while STATUS.REPLAY may still be high */
  int64_t replay_hold_from;  /* a replaying lead retired S + 1 on the logged path */
  int64_t halt_werr;
  int64_t slot1_only;
  int64_t wfi_nmi;
  int64_t wfi_nmi_lead_asleep;  /* trailing NMI trap while the lead sleeps in WFI */
  int64_t wfi_nmi_trail_asleep; /* lead NMI trap while the trailing core sleeps in WFI */
  int trail_wfi_valid;
  int room_short;            /* store-buffer room rule of the lead fence, this cycle */
  int room_short_prev;
  int64_t last_werr_cycle;
  int64_t safe_cycle;
  rollback_t rb_fault;       /* filled at the fault that starts a rollback */
  rollback_t rb_last;        /* last completed rollback */
  int64_t verified_this_cycle_slot0;
  int last_fault_src;
  int last_fault_mode;
  int64_t last_fault_at;
  int64_t last_ctrl_at;
  int stop_pending;
  uint16_t vseq_at_stop;
  int vseq_valid_at_stop;
  uint64_t verify_at_stop;
  int64_t max_lag;
  int64_t halt_masked_lines;
  int64_t halt_reads[2][3];  /* reads accepted two, one and no cycles before a rollback halt */

  /* Trailing-core traffic through the master in split mode */
  struct {
    sp_t port_aw[SP_MAX], port_w[SP_MAX], wr[SP_MAX], rd[SP_MAX];
    sp_t m_wr[SP_MAX], m_wbeat[SP_MAX], m_r[SP_MAX], port_r[SP_MAX], m_b[SP_MAX], port_b[SP_MAX];
    int port_aw_n, port_w_n, wr_n, rd_n, m_wr_n, m_wr_wnext, m_wbeat_n, m_r_n, port_r_n, m_b_n,
        port_b_n;
    int local_b;          /* trailing writes answered by the subsystem */
    int64_t local_after_safe; /* legal ones among them, completed after the safe state rose */
    struct { uint32_t addr; uint32_t strb; uint32_t data; int64_t answered_at; } recent[16];
    int64_t recent_n;     /* lead stores answered, newest last */
    int64_t reads, read_answers, writes, write_answers, irq_cycles;
    int64_t read_errors[2], write_errors[2];  /* error responses, lead and trailing */
  } sp;

  /* Messages */
  char msg[MSG_RING][256];
  int64_t msg_head;
  int64_t msg_tail;
  int errors[REF_CAT_COUNT];
  int total_errors;
} m;

static uint8_t ram[0x10000];

/* Window in which a fault other than a record fault stops verification */
static int64_t stop_lo = -1, stop_hi = -1;
static const uint32_t RAM_BASE = 0x80000000u;

/* HELPERS */
static int seq_before(uint16_t a, uint16_t b) {
  uint16_t diff = (uint16_t)(b - a);
  return diff != 0 && !(diff & 0x8000u);
}

static int seq_at_or_before(uint16_t a, uint16_t b) {
  uint16_t diff = (uint16_t)(b - a);
  return !(diff & 0x8000u);
}

static uint16_t seq_earlier(uint16_t a, uint16_t b) { return seq_at_or_before(a, b) ? a : b; }

static int64_t max64(int64_t a, int64_t b) { return a > b ? a : b; }

/* Event trace for debugging, on when HLSC_REF_TRACE names a cycle to start from */
static int64_t trace_from = -1;

static void trace(const char *format, ...) {
  va_list args;
  if (trace_from < 0 || m.cycle < trace_from) return;
  printf("ref %lld: ", (long long)m.cycle);
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
}

static void error(int category, const char *format, ...) {
  char text[224];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof text, format, args);
  va_end(args);
  m.errors[category]++;
  m.total_errors++;
  if (m.msg_tail - m.msg_head < MSG_RING) {
    snprintf(m.msg[m.msg_tail % MSG_RING], sizeof m.msg[0], "cycle %lld: %s",
             (long long)m.cycle, text);
    m.msg_tail++;
  }
}

static uint8_t pattern_byte(uint32_t addr) {
  uint32_t mixed = (addr ^ 0x5A5AA5A5u) * 0x9E3779B1u;
  return (uint8_t)(mixed >> 24);
}

static int in_ram(uint32_t addr) { return addr - RAM_BASE < 0x10000u; }

static int is_counter_csr(uint32_t addr) {
  switch (addr) {
  case 0xC00: case 0xC01: case 0xC02: case 0xC80: case 0xC81: case 0xC82:
  case 0xB00: case 0xB02: case 0xB80: case 0xB82:
    return 1;
  default:
    return 0;
  }
}

static int key_csr_index(uint32_t addr) {
  switch (addr) {
  case 0x300: return 0;
  case 0x304: return 1;
  case 0x305: return 2;
  case 0x340: return 3;
  case 0x341: return 4;
  case 0x342: return 5;
  case 0x343: return 6;
  default: return -1;
  }
}

static uint32_t size_lanes(uint32_t addr, int size) {
  uint32_t mask = size == 0 ? 0x1u : size == 1 ? 0x3u : 0xFu;
  return (mask << (addr & 7u)) & 0xFFu;
}

static int aligned(uint32_t addr, int size) {
  return size <= 2 && (addr & ((1u << size) - 1u)) == 0;
}

static int region_hit(uint32_t addr) {
  for (int i = 0; i < NUM_REGIONS; i++)
    if (m.region[i].en && (addr & m.region[i].mask) == (m.region[i].base & m.region[i].mask))
      return 1;
  return 0;
}

static int lockstep(void) { return m.mode == MODE_DETECT || m.mode == MODE_ROLLBACK; }

static int in_halt(void) { return m.halt.kind != HALT_NONE; }

static void sp_push(sp_t *queue, int *count, sp_t entry) {
  if (*count >= SP_MAX) {
    error(REF_CAT_PORT, "split-mode transfer queue of the model overflowed");
    return;
  }
  queue[(*count)++] = entry;
}

static sp_t sp_pop(sp_t *queue, int *count) {
  sp_t head = queue[0];
  memmove(&queue[0], &queue[1], (size_t)(*count - 1) * sizeof(sp_t));
  (*count)--;
  return head;
}

static int halt_drops(void) { return m.halt.kind == HALT_ROLLBACK || m.halt.kind == HALT_SAFE; }

static int lead_open_reads(void) {
  int open = 0;
  for (int64_t r = m.rd_head; r < m.rd_tail; r++)
    if (!m.rd[r % RD_RING].done) open++;
  return open;
}

/* Reads answered locally in a halt whose interconnect answer is still to come */
static int lead_orphans(void) {
  int orphans = 0;
  for (int64_t n = m.msent_head; n < m.msent_tail; n++)
    if (m.rd[m.msent[n % RD_RING] % RD_RING].local) orphans++;
  return orphans;
}

static int sb_occupancy(void) {
  int used = 0;
  for (int64_t s = m.sb_head; s < m.sb_tail; s++) {
    store_t *st = &m.sb[s % SB_RING];
    if (!st->answered && !st->discarded) used++;
  }
  return used;
}

/* CLASSIFICATION */
static rec_t classify(int slot, uint32_t pc, uint32_t npc, uint32_t insn, int rd_we, uint32_t rd,
                      uint32_t rd_val, uint32_t st_addr, uint32_t st_data, uint32_t st_strb,
                      int csr_we, uint32_t csr_addr, uint32_t csr_val, int trap, uint32_t cause,
                      uint32_t mtval, uint32_t mstatus) {
  rec_t r;
  uint32_t opcode = insn & 0x7Fu;
  memset(&r, 0, sizeof r);
  r.slot = slot;
  r.pc = pc;
  if (trap) {
    r.kind = KIND_TRAP;
    r.trap_kind = !(cause & 0x80000000u) ? TRAP_EXC : cause == 0x80000000u ? TRAP_NMI : TRAP_IRQ;
    r.laf = r.trap_kind == TRAP_EXC && cause == 5;
    r.insn = mstatus;
    r.npc = npc;
    r.val = cause;
    r.csr_val = mtval;
    return r;
  }
  r.insn = insn;
  if (csr_we) {
    r.csr_we = 1;
    r.csr_addr = csr_addr & 0xFFFu;
    r.csr_val = csr_val;
  }
  if (opcode == 0x23u) {
    uint32_t mask = 0;
    for (int lane = 0; lane < 4; lane++)
      if (st_strb & (1u << lane)) mask |= 0xFFu << (8 * lane);
    r.kind = KIND_STORE;
    r.npc = st_data & mask;
    r.val = st_addr;
    r.strb = st_strb & 0xFu;
    return r;
  }
  r.npc = npc;
  if (rd_we && (rd & 31u) != 0) {
    r.rd = rd & 31u;
    r.val = rd_val;
  }
  if (opcode == 0x03u) r.kind = KIND_LOAD;
  else if (opcode == 0x73u && ((insn >> 12) & 7u) != 0) {
    r.kind = KIND_CSR;
    r.cnt_rd = is_counter_csr(insn >> 20) && r.rd != 0;
  } else if (insn == 0x10500073u) r.kind = KIND_WFI;
  else if (insn == 0x30200073u) r.kind = KIND_MRET;
  else r.kind = KIND_OTHER;
  return r;
}

static int load_class(const rec_t *r) { return r->kind == KIND_LOAD || (r->kind == KIND_TRAP && r->laf); }

static uint32_t compare(const rec_t *lead, const rec_t *trail) {
  uint32_t diff = 0;
  if (lead->kind != trail->kind || lead->trap_kind != trail->trap_kind || lead->laf != trail->laf)
    diff |= 1u << 0;
  if (lead->pc != trail->pc) diff |= 1u << 1;
  if (lead->insn != trail->insn) diff |= 1u << 2;
  if (lead->npc != trail->npc) diff |= 1u << 3;
  if (lead->rd != trail->rd) diff |= 1u << 4;
  if (!lead->cnt_rd && lead->val != trail->val) diff |= 1u << 5;
  if (lead->strb != trail->strb) diff |= 1u << 6;
  if (lead->csr_we != trail->csr_we || lead->csr_addr != trail->csr_addr ||
      lead->csr_val != trail->csr_val)
    diff |= 1u << 7;
  return diff;
}

/* SHADOW */
static void shadow_reset(void) {
  memset(&m.shadow, 0, sizeof m.shadow);
}

static void shadow_apply(const rec_t *r) {
  shadow_t *s = &m.shadow;
  if (r->kind == KIND_TRAP) {
    s->csr[4] = r->pc;
    s->csr[5] = r->val;
    s->csr[6] = r->csr_val;
    s->csr[0] = r->insn;
    if (r->trap_kind == TRAP_NMI) s->nmi = 1;
  } else {
    int index;
    if (r->rd != 0) s->x[r->rd] = r->val;
    index = r->csr_we ? key_csr_index(r->csr_addr) : -1;
    if (index >= 0) s->csr[index] = r->csr_val;
    if (r->kind == KIND_MRET) s->nmi = 0;
  }
  s->pc = r->kind == KIND_STORE ? r->pc + 4u : r->npc;
  s->next_seq = (uint16_t)(r->seq + 1u);
  s->any_verified = 1;
}

static uint32_t shadow_get(int index) {
  if (index >= 1 && index <= 31) return m.shadow.x[index];
  if (index >= 32 && index <= 38) return m.shadow.csr[index - 32];
  if (index == 39) {
    if (!m.shadow.any_verified) return m.first_lead_pc_valid ? m.first_lead_pc : 0;
    return m.shadow.pc;
  }
  if (index == 40) return m.shadow.next_seq;
  if (index == 41) return (uint32_t)m.shadow.nmi;
  return 0;
}

/* REGISTERS */
#define REG_WORDS      80
#define REG_HIST       12

enum {
  R_ID = 0x000, R_CTRL = 0x004, R_LATENCY = 0x008, R_STATUS = 0x00C, R_IRQ_STATUS = 0x010,
  R_IRQ_ENABLE = 0x014, R_WR_TIMEOUT = 0x018, R_LAST_VSEQ = 0x01C, R_FF_INFO = 0x020,
  R_FF_DIFF = 0x024, R_FF_PC = 0x028, R_LAST_EVENT = 0x02C, R_WERR_ADDR = 0x030,
  R_WERR_RESP = 0x034, R_STAT_ROLLBACK = 0x040, R_STAT_STALL = 0x044, R_STAT_VERIFY = 0x048,
  R_STAT_REPLAY = 0x04C, R_STAT_RBTIME = 0x050, R_BUCKET = 0x080, R_THRESH = 0x0A0,
  R_LEAK = 0x0C0, R_REGION = 0x100
};

static uint32_t reg_hist[REG_HIST][REG_WORDS];
static int64_t reg_hist_cycle[REG_HIST];

/* Access class of an offset: 0 unmapped, 1 read-only, 2 read-write, 3 W1C */
static int reg_access(uint32_t addr) {
  if (addr & 3u) return 0;
  if (addr >= 0x100 && addr < 0x140) return (addr & 0xFu) == 0xCu ? 0 : 2;
  if (addr >= R_BUCKET && addr < R_BUCKET + 4 * NUM_SRC) return 1;
  if (addr >= R_THRESH && addr < R_THRESH + 4 * NUM_SRC) return 2;
  if (addr >= R_LEAK && addr < R_LEAK + 4 * NUM_SRC) return 2;
  switch (addr) {
  case R_ID: case R_STATUS: case R_LAST_VSEQ: case R_FF_INFO: case R_FF_DIFF: case R_FF_PC:
  case R_LAST_EVENT: case R_WERR_ADDR: case R_WERR_RESP: case R_STAT_ROLLBACK:
  case R_STAT_STALL: case R_STAT_VERIFY: case R_STAT_REPLAY: case R_STAT_RBTIME:
    return 1;
  case R_CTRL: case R_LATENCY: case R_IRQ_ENABLE: case R_WR_TIMEOUT:
    return 2;
  case R_IRQ_STATUS:
    return 3;
  default:
    return 0;
  }
}

static uint32_t sat32(uint64_t value) { return value > 0xFFFFFFFFull ? 0xFFFFFFFFu : (uint32_t)value; }

static int status_pending(void) {
  int mode_differs = (int)m.ctrl_mode != m.mode;
  int lockstep_pair = (m.ctrl_mode == MODE_DETECT || m.ctrl_mode == MODE_ROLLBACK) && lockstep();
  return (mode_differs && !lockstep_pair) || (int)m.latency_reg != m.latency;
}

static void reg_image(uint32_t *img) {
  memset(img, 0, REG_WORDS * sizeof img[0]);
  img[R_ID / 4] = 0x484C0100u;
  img[R_CTRL / 4] = m.ctrl_mode | (m.resync_req ? 0x10u : 0u);
  img[R_LATENCY / 4] = m.latency_reg;
  img[R_STATUS / 4] = (uint32_t)m.mode | (m.safe ? 0x4u : 0u) |
                      (m.halt.kind == HALT_ROLLBACK ? 0x8u : 0u) |
                      (m.resync_req && m.halt.kind != HALT_ROLLBACK && !m.replay ? 0x10u : 0u) |
                      (m.replay ? 0x20u : 0u) | (status_pending() ? 0x40u : 0u) |
                      ((uint32_t)m.latency << 16);
  img[R_IRQ_STATUS / 4] = m.irq_status;
  img[R_IRQ_ENABLE / 4] = m.irq_enable;
  img[R_WR_TIMEOUT / 4] = m.wr_timeout;
  img[R_LAST_VSEQ / 4] = m.last_vseq | (m.last_vseq_valid ? 0x80000000u : 0u);
  if (m.ff_valid) {
    img[R_FF_INFO / 4] = m.ff_seq | ((uint32_t)m.ff_slot << 20) | ((uint32_t)m.ff_src << 24) |
                         0x80000000u;
    img[R_FF_DIFF / 4] = m.ff_diff;
    img[R_FF_PC / 4] = m.ff_pc;
  }
  img[R_LAST_EVENT / 4] = m.last_event;
  if (m.werr_valid) {
    img[R_WERR_ADDR / 4] = m.werr_addr;
    img[R_WERR_RESP / 4] = 0x80000000u | m.werr_resp;
  }
  img[R_STAT_ROLLBACK / 4] = sat32(m.stat_rollback);
  img[R_STAT_STALL / 4] = sat32((uint64_t)m.stall);
  img[R_STAT_VERIFY / 4] = sat32(m.stat_verify);
  img[R_STAT_REPLAY / 4] = sat32(m.stat_replay);
  img[R_STAT_RBTIME / 4] = sat32(m.stat_rbtime);
  for (int s = 0; s < NUM_SRC; s++) {
    img[(R_BUCKET + 4 * s) / 4] = m.bucket[s];
    img[(R_THRESH + 4 * s) / 4] = m.thresh[s];
    img[(R_LEAK + 4 * s) / 4] = m.leak[s];
  }
}

/* Registers whose value must match exactly, and how many cycles a read may lag */
static int reg_window(uint32_t addr) {
  switch (addr) {
  case R_ID: case R_LATENCY: case R_IRQ_ENABLE: case R_WR_TIMEOUT:
    return 0;
  case R_CTRL: case R_STAT_STALL: case R_STATUS: case R_STAT_ROLLBACK: case R_STAT_RBTIME:
    return 3;
  default:
    if (addr >= R_THRESH && addr < R_LEAK + 4 * NUM_SRC) return 0;
    if (addr >= R_REGION) return 0;
    return REG_HIST - 1;
  }
}

static uint32_t reg_region(uint32_t addr) {
  int index = (int)((addr - R_REGION) >> 4);
  switch (addr & 0xFu) {
  case 0x0: return m.region[index].base;
  case 0x4: return m.region[index].mask;
  default: return (uint32_t)m.region[index].en;
  }
}

static void reg_push_history(void) {
  int slot = (int)(m.cycle % REG_HIST);
  reg_image(reg_hist[slot]);
  reg_hist_cycle[slot] = m.cycle;
}

static void reg_check_read(uint32_t addr, uint32_t rdata) {
  uint32_t expected;
  int window;
  uint32_t ok_bits = 0;
  if (addr >= R_REGION) {
    expected = reg_region(addr);
    if (rdata != expected)
      error(REF_CAT_REG, "read of 0x%03x gave %08x, expected %08x", addr, rdata, expected);
    return;
  }
  if (stop_lo >= 0 && (addr == R_LAST_VSEQ || addr == R_STAT_VERIFY)) {
    int ok;
    if (addr == R_STAT_VERIFY)
      ok = rdata >= m.verify_at_stop && rdata <= m.stat_verify;
    else if (!(rdata >> 31))
      ok = !m.vseq_valid_at_stop && (rdata & 0xFFFFu) == 0xFFFFu;
    else
      ok = (!m.vseq_valid_at_stop || seq_at_or_before(m.vseq_at_stop, (uint16_t)rdata)) &&
           seq_at_or_before((uint16_t)rdata, m.last_vseq);
    if (!ok)
      error(REF_CAT_REG, "read of 0x%03x gave %08x, outside what was verified around the fault",
            addr, rdata);
    return;
  }
  if (addr >= R_BUCKET && addr < R_BUCKET + 4 * NUM_SRC &&
      m.bucket_maybe[(addr - R_BUCKET) / 4] > 0) {
    int src = (int)(addr - R_BUCKET) / 4;
    uint32_t high = m.bucket[src];
    uint32_t low = high > m.bucket_maybe[src] ? high - m.bucket_maybe[src] : 0;
    if (rdata < low || rdata > high)
      error(REF_CAT_REG, "read of 0x%03x gave %08x, expected %u to %u", addr, rdata, low, high);
    return;
  }
  window = reg_window(addr);
  if (addr == R_STAT_STALL && m.stall_maybe > 0) {
    int64_t low = m.stall, high = m.stall + m.stall_maybe;
    for (int back = 0; back <= window; back++) {
      int slot = (int)((m.cycle - back + REG_HIST * 4) % REG_HIST);
      if (reg_hist_cycle[slot] == m.cycle - back && reg_hist[slot][addr / 4] < low)
        low = reg_hist[slot][addr / 4];
    }
    if (rdata < sat32((uint64_t)low) || rdata > sat32((uint64_t)high))
      error(REF_CAT_REG, "read of 0x%03x gave %08x, expected %lld to %lld", addr, rdata,
            (long long)low, (long long)high);
    return;
  }
  if (window == 0) {
    uint32_t img[REG_WORDS];
    reg_image(img);
    expected = img[addr / 4];
    if (rdata != expected)
      error(REF_CAT_REG, "read of 0x%03x gave %08x, expected %08x", addr, rdata, expected);
    return;
  }
  /* Each bit must match the model at some cycle of the window, ending with the
     image before this cycle's own updates. */
  for (int back = 0; back <= window; back++) {
    int slot = (int)((m.cycle - back + REG_HIST * 4) % REG_HIST);
    if (reg_hist_cycle[slot] != m.cycle - back) continue;
    ok_bits |= ~(rdata ^ reg_hist[slot][addr / 4]);
  }
  /* STATUS.REPLAY falls up to four cycles after the event that ends the replay */
  if (addr == R_STATUS && m.replay_end_at >= m.cycle - 4) ok_bits |= 0x20u;
  if (addr == R_IRQ_STATUS) {
    for (int bit = 0; bit < 5; bit++)
      if (m.irq_status_unsure_until[bit] >= m.cycle) ok_bits |= 1u << bit;
    ok_bits |= m.irq_status_either;
  }
  if (ok_bits != 0xFFFFFFFFu) {
    int slot = (int)(m.cycle % REG_HIST);
    error(REF_CAT_REG, "read of 0x%03x gave %08x, model %08x (bits %08x never seen)", addr, rdata,
          reg_hist[slot][addr / 4], ~ok_bits);
  }
}

static void start_resync_request(void);
static void fault(int src, uint16_t seq, int slot, uint32_t diff, uint32_t pc, int64_t tmin,
                  int64_t tmax, int64_t reference);

/* Writes that change the configuration take effect in the next cycle */
static void queue_config(uint32_t addr, uint32_t data) {
  if (m.pend_count < 16) {
    m.pend_addr[m.pend_count] = addr;
    m.pend_data[m.pend_count] = data;
    m.pend_count++;
  }
}

static void apply_config(void) {
  for (int i = 0; i < m.pend_count; i++) {
    uint32_t addr = m.pend_addr[i];
    uint32_t data = m.pend_data[i];
    if (addr == R_WR_TIMEOUT) m.wr_timeout = data & 0xFFFFu;
    else if (addr == R_CTRL) {
      uint32_t mode = data & 3u;
      if (lockstep() && (mode == MODE_DETECT || mode == MODE_ROLLBACK)) m.mode = (int)mode;
    } else if (addr >= R_THRESH && addr < R_THRESH + 4 * NUM_SRC) {
      m.thresh[(addr - R_THRESH) / 4] = data & 0xFFu;
    } else if (addr >= R_LEAK && addr < R_LEAK + 4 * NUM_SRC) {
      m.leak[(addr - R_LEAK) / 4] = data & 0xFFFFu;
      m.leak_count[(addr - R_LEAK) / 4] = 0;
    } else if (addr >= R_REGION && addr < R_REGION + 16 * NUM_REGIONS) {
      int index = (int)((addr - R_REGION) >> 4);
      switch (addr & 0xFu) {
      case 0x0: m.region[index].base = data; break;
      case 0x4: m.region[index].mask = data; break;
      default: m.region[index].en = (int)(data & 1u); break;
      }
    }
  }
  m.pend_count = 0;
}

static void reg_write(uint32_t addr, uint32_t wdata, int slverr) {
  switch (addr) {
  case R_CTRL:
    m.ctrl_mode = wdata & 3u;
    m.last_ctrl_at = m.cycle;
    if ((wdata & 0x10u) && !m.safe) start_resync_request();
    queue_config(addr, wdata);
    break;
  case R_LATENCY:
    m.latency_reg = wdata & 0x1FFu;
    break;
  case R_IRQ_STATUS: {
    uint32_t clear = wdata & 0x1Fu;
    /* A bit that hardware sets in this cycle stays set. The model knows the set cycle only
       within a window, so a clear inside it leaves either value until the next set. */
    for (int bit = 0; bit < 5; bit++)
      if ((clear & (1u << bit)) && m.irq_status_unsure_until[bit] >= m.cycle) {
        clear &= ~(1u << bit);
        m.irq_status_either |= 1u << bit;
      }
    m.irq_status &= ~clear;
    m.irq_status_either &= ~clear;
    if (clear & 0x1u) m.ff_valid = 0;
    if (clear & 0x4u) m.werr_valid = 0;
    break;
  }
  case R_IRQ_ENABLE:
    m.irq_enable = wdata & 0x1Fu;
    break;
  case R_WR_TIMEOUT:
    queue_config(addr, wdata);
    break;
  default:
    if (addr >= R_THRESH && addr < R_LEAK + 4 * NUM_SRC) queue_config(addr, wdata);
    else if (addr >= R_REGION) queue_config(addr, wdata);
    break;
  }
  (void)slverr;
}

/* 1 for a PSLVERR, 0 for none, -1 when the specification leaves it open */
static int reg_write_error(uint32_t addr, uint32_t wdata, uint32_t strb) {
  int access = reg_access(addr);
  if (access == 0 || access == 1) return 1;
  if (strb != 0xFu) return 1;
  if (addr == R_CTRL) {
    if ((wdata & 3u) == 3u) return 1;
    return (wdata & ~0x13u) ? -1 : 0;
  }
  if (addr == R_LATENCY) {
    uint32_t value = wdata & 0x1FFu;
    if (wdata & ~0x1FFu) return -1;
    return value < 8 || value > 256;
  }
  if (addr == R_WR_TIMEOUT) return wdata < 1 || wdata > WR_TIMEOUT_MAX;
  return 0;
}

static void apb_access(int write, int addr_in, int wdata_in, int strb, int rdata_in, int slverr) {
  uint32_t addr = (uint32_t)addr_in & 0xFFFu;
  uint32_t wdata = (uint32_t)wdata_in;
  uint32_t rdata = (uint32_t)rdata_in;
  trace("APB %s %03x wdata %08x strb %x rdata %08x slverr %d", write ? "write" : "read", addr,
        wdata, strb, rdata, slverr);
  if (write) {
    int expected = reg_write_error(addr, wdata, (uint32_t)strb & 0xFu);
    if (expected >= 0 && expected != slverr)
      error(REF_CAT_REG, "write of %08x to 0x%03x gave PSLVERR %d, expected %d", wdata, addr,
            slverr, expected);
    if (rdata != 0) error(REF_CAT_REG, "write to 0x%03x returned PRDATA %08x", addr, rdata);
    if (!slverr && expected != 1) reg_write(addr, wdata, slverr);
    return;
  }
  if (reg_access(addr) == 0) {
    if (!slverr) error(REF_CAT_REG, "read of unmapped 0x%03x gave no PSLVERR", addr);
    if (rdata != 0) error(REF_CAT_REG, "read of unmapped 0x%03x gave data %08x", addr, rdata);
    return;
  }
  if (slverr) {
    error(REF_CAT_REG, "read of 0x%03x gave PSLVERR", addr);
    return;
  }
  reg_check_read(addr, rdata);
}

static struct {
  int valid, write, addr, wdata, strb, rdata, slverr;
} apb_now;

void hlsc_ref_apb(int write, int addr, int wdata, int strb, int rdata, int slverr) {
  apb_now.valid = 1;
  apb_now.write = write;
  apb_now.addr = addr;
  apb_now.wdata = wdata;
  apb_now.strb = strb;
  apb_now.rdata = rdata;
  apb_now.slverr = slverr;
}

/* SHADOW SNAPSHOTS
   A load-address fault stops verification within a window of a few cycles, so the
   state loaded afterwards may be that of any record verified in the window. */
#define SNAPSHOTS 16
static shadow_t snap[SNAPSHOTS];
static int64_t snap_at[SNAPSHOTS];
static int64_t snap_count;

static void snapshot_push(int64_t at) {
  snap[snap_count % SNAPSHOTS] = m.shadow;
  snap_at[snap_count % SNAPSHOTS] = at;
  snap_count++;
}

/* Index of a snapshot acceptable for the state load, tried from the newest */
static int load_value_ok(int index, uint32_t value) {
  shadow_t keep;
  int ok = 0;
  if (shadow_get(index) == value) return 1;
  if (stop_lo < 0) return 0;
  keep = m.shadow;
  for (int64_t n = snap_count - 1; n >= 0 && n >= snap_count - SNAPSHOTS; n--) {
    if (snap_at[n % SNAPSHOTS] < stop_lo - 1) {
      m.shadow = snap[n % SNAPSHOTS];
      ok = shadow_get(index) == value;
      break;
    }
    m.shadow = snap[n % SNAPSHOTS];
    if (shadow_get(index) == value) {
      ok = 1;
      break;
    }
  }
  m.shadow = keep;
  return ok;
}

/* FAULTS */
static void fault(int src, uint16_t seq, int slot, uint32_t diff, uint32_t pc, int64_t tmin,
                  int64_t tmax, int64_t reference) {
  int permanent;
  int action = ACT_NONE;

  m.faults++;
  m.last_fault_src = src;
  m.last_fault_mode = m.mode;
  m.last_fault_at = m.cycle;
  if (m.expect_no_faults && src != SRC_WRERR)
    error(REF_CAT_OUTCOME, "%s fault predicted at record %04x slot %d (diff %02x) in a run "
                           "without injected faults",
          SRC_NAME[src], seq, slot, diff);
  if (m.bucket[src] < 255) m.bucket[src]++;
  permanent = src == SRC_HALTTO || m.bucket[src] >= m.thresh[src];

  if (src == SRC_HALTTO) action = ACT_SAFE;
  else if (src == SRC_WRERR) action = ACT_NONE;
  else if (m.mode == MODE_DETECT) action = ACT_SAFE;
  else if (m.mode == MODE_ROLLBACK) {
    if (permanent) action = ACT_SAFE;
    else if (src == SRC_REPLAY || m.rollback_rising || in_halt()) action = ACT_NONE;
    else action = ACT_ROLLBACK;
  }

  /* First-fault record, lowest source code among faults of one cycle */
  if (!m.ff_valid || (m.ff_at == m.cycle && src < m.ff_src)) {
    int record_fault = src == SRC_COMPARE || src == SRC_TIMING || src == SRC_LEADBUS;
    m.ff_valid = 1;
    m.ff_src = src;
    m.ff_seq = record_fault ? seq : 0;
    m.ff_slot = record_fault ? slot : 0;
    m.ff_diff = src == SRC_COMPARE ? diff : 0;
    m.ff_pc = (record_fault || src == SRC_LOADADDR) ? pc : 0;
    m.ff_at = m.cycle;
  }
  m.irq_status |= 0x1u;
  m.irq_status_either &= ~0x1u;
  if (m.irq_status_unsure_until[0] < tmax + 3) m.irq_status_unsure_until[0] = tmax + 3;

  if (m.safe) return;
  if (action == ACT_SAFE && !m.expect_safe.active) {
    m.expect_safe.active = 1;
    m.expect_safe.action = ACT_SAFE;
    m.expect_safe.lo = tmin;
    m.expect_safe.hi = tmax + 3;
    m.expect_safe.reference = reference;
    m.expect_safe.src = src;
  }
  if (action == ACT_ROLLBACK) {
    m.expect_halt.active = 1;
    m.expect_halt.action = ACT_ROLLBACK;
    m.expect_halt.lo = tmin;
    m.expect_halt.hi = tmax + 2;
    m.expect_halt.reference = reference;
    m.expect_halt.src = src;
    m.rollback_rising = 1;
    m.rollback_fault_at = reference;
    /* The fence of this cycle reflects the room rule of the cycle before */
    memset(&m.rb_fault, 0, sizeof m.rb_fault);
    m.rb_fault.fault = reference;
    m.rb_fault.sb_used = sb_occupancy();
    m.rb_fault.room_short = m.fence_en[0] && m.fence_seq[0] == m.lead_last_now &&
                            (m.room_short_prev || m.room_short);
    m.rb_fault.events = m.evt_count;
    m.rb_fault.lead_reads = lead_open_reads();
    m.rb_fault.trail_reads = (int)(m.trd_tail - m.trd_head);
  }
  /* A record fault stops verification at its record. Any other fault stops it
     somewhere between its report and its port-visible effect. */
  if (action != ACT_NONE) {
    int record = src == SRC_COMPARE || src == SRC_TIMING || src == SRC_LEADBUS;
    if (record || in_halt()) m.stopped = 1;
    else if (!m.stopped && !m.stop_pending) {
      m.stop_pending = 1;
      stop_lo = tmin;
      stop_hi = -1;
      m.vseq_at_stop = m.last_vseq;
      m.vseq_valid_at_stop = m.last_vseq_valid;
      m.verify_at_stop = m.stat_verify;
    }
  }
}

static void evaluate(void);

/* Records whose outcome takes effect in the cycle of the port effect may still
   be verified, so they are evaluated first. */
static void stop_now(void) {
  if (m.stop_pending) {
    evaluate();
    stop_hi = m.cycle;
  }
  m.stop_pending = 0;
  m.stopped = 1;
}

static void leak_tick(void) {
  for (int s = 0; s < NUM_SRC; s++) {
    if (m.bucket[s] == 0 || m.leak[s] == 0) {
      m.leak_count[s] = 0;
      continue;
    }
    m.leak_count[s]++;
    if (m.leak_count[s] >= m.leak[s]) {
      m.bucket[s]--;
      m.leak_count[s] = 0;
      if (m.bucket_maybe[s] > m.bucket[s]) m.bucket_maybe[s] = m.bucket[s];
    }
  }
}

/* EVENTS */
static void event_remove(int index) {
  for (int i = index; i + 1 < m.evt_count; i++) m.evt[i] = m.evt[i + 1];
  m.evt_count--;
  if (m.evt_trail_next > index) m.evt_trail_next--;
}

static int event_at(uint16_t seq) {
  for (int i = 0; i < m.evt_count; i++)
    if (m.evt[i].seq == seq) return i;
  return -1;
}

static void event_log(uint16_t seq, int kind, uint32_t lines, int nmi) {
  event_t *ev;
  if (m.evt_count >= EVT_ENTRIES) {
    error(REF_CAT_IRQ, "lead took an interrupt after record %04x with %d events logged", seq,
          m.evt_count);
    return;
  }
  if (m.events_logged > 0 && m.evt_record_cycle == m.cycle) m.event_pairs++;
  ev = &m.evt[m.evt_count++];
  memset(ev, 0, sizeof *ev);
  ev->seq = seq;
  ev->kind = kind;
  ev->lines = lines;
  ev->nmi = nmi;
  ev->created = m.cycle;
  m.evt_record_cycle = m.cycle;
  m.evt_hold_until = m.cycle + 5;
  /* An event logged after the lead left the logged path holds nothing while STATUS.REPLAY
     is still high, and it falls two to four cycles after the end */
  m.evt_hold_optional = m.cycle <= m.replay_end_at + 3;
  ev->trail_u = -1;
  ev->trail_step1 = -1;
  ev->trail_r = -1;
  ev->trail_e = m.cycle;
  ev->trail_e_add = 2;
  ev->lead_u = -1;
  ev->lead_step1 = -1;
  ev->lead_r = -1;
  ev->lead_done = 1;
  /* The trailing core may already have retired S */
  if (m.trail_count > 0 && m.trail_last_now == seq) ev->trail_u = m.trail_cycle[seq];
  m.last_event = seq | ((uint32_t)kind << 16) | (lines << 24) | 0x80000000u;
  m.last_event_at = m.cycle;
  m.events_logged++;
}

static void events_on_verify(uint16_t seq) {
  for (int i = 0; i < m.evt_count; i++) {
    if ((uint16_t)(m.evt[i].seq + 1u) == seq) {
      event_remove(i);
      return;
    }
  }
}

/* LEAD RECORD OUTCOMES */
static void verify(lead_t *l, int64_t tmin, int64_t tmax) {
  rec_t *r = &l->rec;
  trace("verified %04x window %lld..%lld", r->seq, (long long)tmin, (long long)tmax);
  m.verified++;
  m.stat_verify++;
  m.last_vseq = r->seq;
  m.last_vseq_valid = 1;
  shadow_apply(r);
  snapshot_push(tmin);
  if (l->store_no >= 0) {
    store_t *st = &m.sb[l->store_no % SB_RING];
    st->verified = 1;
    st->verified_at = tmin;
    st->seq = r->seq;
  }
  if (l->load_no >= 0 && l->load_no >= m.lq_head) m.lq_head = l->load_no + 1;
  events_on_verify(r->seq);
  m.trail[r->seq].valid = 0;
  m.prev2_tmin = m.prev1_tmin;
  m.prev2_tmax = m.prev1_tmax;
  m.prev1_tmin = tmin;
  m.prev1_tmax = tmax;
  if (r->slot == 0) m.verified_this_cycle_slot0 = tmin;
  m.lead_head++;
  (void)tmax;
}

static void record_fault(lead_t *l, int src, uint32_t diff, int64_t tmin, int64_t tmax) {
  rec_t *r = &l->rec;
  if (r->slot == 1 && m.verified_this_cycle_slot0 == tmin) m.slot1_only++;
  if (src == SRC_COMPARE && (m.core_irq[0] || m.core_nmi[0] || m.irq_in || m.nmi_latch))
    m.mismatch_irq++;
  fault(src, r->seq, r->slot, diff, r->pc, tmin, tmax, tmin);
  m.stopped = 1;
}

static uint32_t write_lane_data(const store_t *st) { return st->data; }

static void evaluate(void) {
  while (!m.stopped && lockstep() && m.lead_head < m.lead_tail) {
    lead_t *l = &m.lead[m.lead_head % LEAD_RING];
    trail_t *t = &m.trail[l->rec.seq];
    int64_t tmin = max64(l->deadline, max64(m.prev1_tmin, m.prev2_tmin + 1));
    int64_t tmax = max64(l->deadline, max64(m.prev1_tmax, m.prev2_tmax + 1));
    uint32_t diff;

    if (m.cycle < tmin) break;
    if (!t->valid || t->rec.cycle > l->rec.cycle + l->latency - 1) {
      if (t->valid && t->rec.cycle <= l->pace)
        error(REF_CAT_PORT, "timing fault at %04x although the trailing core kept the pace "
                            "schedule (trailing cycle %lld, schedule %lld, cut-off %lld)",
              l->rec.seq, (long long)t->rec.cycle, (long long)l->pace,
              (long long)(l->rec.cycle + l->latency - 1));
      record_fault(l, SRC_TIMING, 0, tmin, tmax);
      break;
    }
    if (t->rec.cycle - l->rec.cycle > m.max_lag) m.max_lag = t->rec.cycle - l->rec.cycle;
    diff = compare(&l->rec, &t->rec);
    if (diff) {
      record_fault(l, SRC_COMPARE, diff, tmin, tmax);
      break;
    }
    if (l->rec.kind == KIND_STORE) {
      store_t *st;
      uint32_t mask = 0;
      /* The pair reported in this cycle was evaluated in the cycle before, which sees a
         write from the second cycle after it completes (capture, then check window) */
      if (l->store_no >= m.sb_tail || m.sb[l->store_no % SB_RING].entered >= m.cycle - 2) {
        m.last_hold_cycle = m.cycle;
        /* The count runs from the deadline. Every cycle from D - 1 up to the first
           evaluation counts, and from there every evaluation with room, the first one
           included. The fault is reported in the cycle after the count reaches WR_TIMEOUT. */
        if (l->hold_start < 0) {
          l->hold_start = m.cycle;
          l->room = m.cycle - l->deadline;
        }
        if (l->room_at != m.cycle && m.room_free_hist[(m.cycle - 2 + HIST) % HIST]) {
          l->room++;
          l->room_at = m.cycle;
        }
        if (l->room >= (int64_t)m.wr_timeout) {
          trace("write timeout at %04x, held from %lld", l->rec.seq, (long long)l->hold_start);
          record_fault(l, SRC_LEADBUS, 0, m.cycle, m.cycle);
          break;
        }
        break;
      }
      st = &m.sb[l->store_no % SB_RING];
      if (st->entered >= l->deadline - 1) {
        tmin = max64(tmin, st->entered + 1);
        tmax = max64(tmax, st->entered + 3);
        m.last_hold_cycle = m.cycle;
        if (m.cycle < tmin) break;
      }
      for (int lane = 0; lane < 4; lane++)
        if (l->rec.strb & (1u << lane)) mask |= 0xFFu << (8 * lane);
      if (st->bad || st->addr != l->rec.val || st->strb != l->rec.strb ||
          (write_lane_data(st) & mask) != (l->rec.npc & mask)) {
        record_fault(l, SRC_LEADBUS, 0, tmin, tmax);
        break;
      }
    }
    verify(l, tmin, tmax);
  }
}

/* STORE BUFFER */
static int64_t next_live_store(int64_t from) {
  while (from < m.sb_tail) {
    store_t *st = &m.sb[from % SB_RING];
    if (!st->bad && !st->discarded) break;
    from++;
  }
  return from;
}

static void sb_advance_head(void) {
  while (m.sb_head < m.sb_tail) {
    store_t *st = &m.sb[m.sb_head % SB_RING];
    if (!(st->answered || st->discarded || (st->bad && (st->verified || !lockstep()))))
      break;
    m.sb_head++;
  }
}

static void sb_discard_unverified(void) {
  for (int64_t s = m.sb_head; s < m.sb_tail; s++) {
    store_t *st = &m.sb[s % SB_RING];
    if (!st->verified && !st->answered) st->discarded = 1;
  }
}

static uint32_t merge_word(uint32_t addr, uint32_t word) {
  for (int64_t s = m.sb_head; s < m.sb_tail; s++) {
    store_t *st = &m.sb[s % SB_RING];
    if (st->discarded || st->bad || st->answered) continue;
    if ((st->addr & ~3u) != (addr & ~3u)) continue;
    for (int lane = 0; lane < 4; lane++)
      if (st->strb & (1u << lane))
        word = (word & ~(0xFFu << (8 * lane))) | (st->data & (0xFFu << (8 * lane)));
  }
  return word;
}

/* In split mode a trailing write can change memory under an answered lead store, so the
   store's bytes still count if the merge snapshot, taken up to three cycles after the
   acceptance, found it in the buffer. A store answered in the cycle before the acceptance
   is counted as still there, because the entry leaves on the edge after its response. */
static uint32_t merge_word_at(uint32_t addr, uint32_t word, int64_t accepted) {
  int64_t first = m.sp.recent_n > 16 ? m.sp.recent_n - 16 : 0;
  for (int64_t n = first; n < m.sp.recent_n; n++) {
    int at = (int)(n % 16);
    if (m.sp.recent[at].answered_at + 1 < accepted) continue;
    if ((m.sp.recent[at].addr & ~3u) != (addr & ~3u)) continue;
    for (int lane = 0; lane < 4; lane++)
      if (m.sp.recent[at].strb & (1u << lane))
        word = (word & ~(0xFFu << (8 * lane))) | (m.sp.recent[at].data & (0xFFu << (8 * lane)));
  }
  for (int64_t s = m.sb_head; s < m.sb_tail; s++) {
    store_t *st = &m.sb[s % SB_RING];
    if (st->discarded || st->bad || st->entered > accepted + 3) continue;
    if (st->answered && st->answered_at + 1 < accepted) continue;
    if ((st->addr & ~3u) != (addr & ~3u)) continue;
    for (int lane = 0; lane < 4; lane++)
      if (st->strb & (1u << lane))
        word = (word & ~(0xFFu << (8 * lane))) | (st->data & (0xFFu << (8 * lane)));
  }
  return word;
}

static int se_store_waiting(void) {
  for (int64_t s = m.sb_head; s < m.sb_tail; s++) {
    store_t *st = &m.sb[s % SB_RING];
    if (st->se && !st->discarded && !st->bad && !st->answered) return 1;
  }
  return 0;
}

static void lq_fill(int64_t q, uint64_t data, int resp);

/* A read answered while an older write still waited for its AW takes that write's
   bytes on top when it completes, and its answer is known once the last of them has. */
static void merge_late_write(int legal, uint32_t addr, uint32_t data, uint32_t strb) {
  for (int64_t n = m.rd_head; n < m.rd_tail; n++) {
    lread_t *r = &m.rd[n % RD_RING];
    uint32_t word;
    if (!r->merge_pending) continue;
    word = (r->addr & 4u) ? (uint32_t)(r->data >> 32) : (uint32_t)r->data;
    if (legal && !r->se && (addr & ~3u) == (r->addr & ~3u))
      for (int lane = 0; lane < 4; lane++)
        if (strb & (1u << lane)) word = (word & ~(0xFFu << (8 * lane))) | (data & (0xFFu << (8 * lane)));
    r->data = (r->addr & 4u) ? (uint64_t)word << 32 : (uint64_t)word;
    if (m.lead_writes < r->merge_after) continue;
    r->merge_pending = 0;
    if (r->local || r->known) continue;
    r->known = 1;
    r->known_at = m.cycle;
    lq_fill(r->lq_no, r->data, r->resp);
  }
}

static void lead_write_complete(int id, uint32_t addr, int len, int size, uint64_t wdata,
                                uint32_t wstrb, int last) {
  store_t *st;
  int legal = len == 0 && aligned(addr, size) && wstrb == size_lanes(addr, size) && last;

  if (m.lead_b_count < 64) {
    m.lead_b_id[m.lead_b_count] = id;
    m.lead_b_due[m.lead_b_count] = m.cycle;
    m.lead_b_count++;
  }
  m.lead_writes++;
  if (halt_drops()) {
    merge_late_write(0, addr, 0, 0);
    return;
  }
  if (m.sb_tail - m.sb_head >= SB_RING) {
    error(REF_CAT_PORT, "store buffer model overflow");
    return;
  }
  st = &m.sb[m.sb_tail % SB_RING];
  memset(st, 0, sizeof *st);
  st->addr = addr;
  st->size = size;
  st->len = len;
  st->id = id;
  st->wdata = wdata;
  st->wstrb = wstrb;
  st->data = (addr & 4u) ? (uint32_t)(wdata >> 32) : (uint32_t)wdata;
  st->strb = (addr & 4u) ? (wstrb >> 4) & 0xFu : wstrb & 0xFu;
  st->bad = !legal;
  st->se = region_hit(addr);
  st->entered = m.cycle;
  trace("lead write %08x data %08x strb %x se %d bad %d", addr, st->data, st->strb, st->se, st->bad);
  if (!lockstep()) {
    st->verified = 1;
    st->verified_at = m.cycle - 1;
  }
  m.sb_tail++;
  merge_late_write(legal, addr, st->data, st->strb);
}

static void release_check_valid(void) {
  /* Split mode releases without verification and shares AW and W with the trailing core */
  if (!lockstep()) return;
  if (m.m_awvalid) {
    int64_t s = next_live_store(m.sb_aw_next);
    if (s >= m.sb_tail) error(REF_CAT_GATE, "AW presented on the interconnect with no store to release");
    else {
      store_t *st = &m.sb[s % SB_RING];
      if (!st->verified || st->verified_at + 1 > m.cycle)
        error(REF_CAT_GATE, "store to %08x presented on AW before its record %s", st->addr,
              st->verified ? "was verified a cycle earlier" : "was verified");
    }
  }
  if (m.m_wvalid) {
    int64_t s = next_live_store(m.sb_w_next);
    if (s >= m.sb_tail) error(REF_CAT_GATE, "W presented on the interconnect with no store to release");
    else {
      store_t *st = &m.sb[s % SB_RING];
      if (!st->verified || st->verified_at + 1 > m.cycle)
        error(REF_CAT_GATE, "store data for %08x presented on W before its record %s", st->addr,
              st->verified ? "was verified a cycle earlier" : "was verified");
    }
  }
}

static void release_aw(int id, uint32_t addr, int len, int size, int burst, int lock, int cache,
                       int prot, int qos) {
  int64_t s = next_live_store(m.sb_aw_next);
  store_t *st;
  if (s >= m.sb_tail) {
    error(REF_CAT_STREAM, "AW %08x on the interconnect with no store left to release", addr);
    return;
  }
  st = &m.sb[s % SB_RING];
  m.sb_aw_next = s + 1;
  trace("release AW %08x", addr);
  if (addr != st->addr || len != 0 || size != st->size)
    error(REF_CAT_STREAM, "released AW %08x len %d size %d, next store is %08x size %d", addr, len,
          size, st->addr, st->size);
  if (id != 0 || burst != 1 || lock != 0 || cache != 0 || prot != 1 || qos != 0)
    error(REF_CAT_PORT, "released AW fields id %d burst %d lock %d cache %d prot %d qos %d", id,
          burst, lock, cache, prot, qos);
  st->aw_done = 1;
}

static void release_w(uint64_t data, uint32_t strb, int last) {
  int64_t s = next_live_store(m.sb_w_next);
  store_t *st;
  uint64_t mask = 0;
  if (s >= m.sb_tail) {
    error(REF_CAT_STREAM, "W beat on the interconnect with no store left to release");
    return;
  }
  st = &m.sb[s % SB_RING];
  m.sb_w_next = s + 1;
  for (int lane = 0; lane < 8; lane++)
    if (st->wstrb & (1u << lane)) mask |= 0xFFull << (8 * lane);
  if (strb != st->wstrb || (data & mask) != (st->wdata & mask) || !last)
    error(REF_CAT_STREAM, "released W %016llx/%02x for store %08x, expected %016llx/%02x",
          (unsigned long long)data, strb, st->addr, (unsigned long long)(st->wdata & mask),
          st->wstrb);
  st->w_done = 1;
  m.released++;
}

static void release_b(int id, int resp) {
  int64_t s = m.sb_answer_next;
  store_t *st;
  while (s < m.sb_tail && (m.sb[s % SB_RING].bad || m.sb[s % SB_RING].discarded)) s++;
  if (s >= m.sb_tail || !m.sb[s % SB_RING].aw_done || !m.sb[s % SB_RING].w_done) {
    error(REF_CAT_STREAM, "write response from the interconnect with no released store");
    return;
  }
  st = &m.sb[s % SB_RING];
  m.sb_answer_next = s + 1;
  if (id != 0) error(REF_CAT_PORT, "write response ID %d for a lead store", id);
  st->answered = 1;
  st->answered_at = m.cycle;
  if (!lockstep()) {
    int at = (int)(m.sp.recent_n++ % 16);
    m.sp.recent[at].addr = st->addr;
    m.sp.recent[at].strb = st->strb;
    m.sp.recent[at].data = st->data;
    m.sp.recent[at].answered_at = m.cycle;
  }
  trace("store %08x answered resp %d", st->addr, resp);
  m.answered++;
  if ((resp & 2) == 0 && in_ram(st->addr)) {
    for (int lane = 0; lane < 4; lane++)
      if (st->strb & (1u << lane))
        ram[(st->addr & ~3u) - RAM_BASE + lane] = (uint8_t)(st->data >> (8 * lane));
  }
  if (resp & 2) {
    m.werr_count++;
    m.last_werr_cycle = m.cycle;
    if (in_halt()) m.halt.werr_seen = 1;
    m.irq_status |= 0x4u;
    m.irq_status_either &= ~0x4u;
    m.irq_status_unsure_until[2] = m.cycle + 2;
    if (!m.werr_valid) {
      m.werr_valid = 1;
      m.werr_addr = st->addr;
      m.werr_resp = (uint32_t)resp & 3u;
      m.werr_at = m.cycle;
    }
    fault(SRC_WRERR, 0, 0, 0, 0, m.cycle, m.cycle + 1, m.cycle);
  }
}

/* LEAD READS */
static int lq_se_used(void) {
  int used = 0;
  for (int64_t q = m.lq_head; q < m.lq_tail; q++)
    if (m.lq[q % LQ_RING].se) used++;
  return used;
}

static void lq_fill(int64_t q, uint64_t data, int resp) {
  lq_t *e;
  if (q < 0 || q < m.lq_head || q >= m.lq_tail) return;
  e = &m.lq[q % LQ_RING];
  e->filled = 1;
  e->filled_at = m.cycle;
  e->data = data;
  e->resp = resp;
}

static void replay_end(int early, const char *why);
static int replay_pending_retained(void);
static event_t *lead_replay_event(void);

static void lead_read_accept(int id, uint32_t addr, int len, int size) {
  lread_t *r;
  int64_t number = m.rd_tail;
  if (m.rd_tail - m.rd_head >= RD_RING) {
    error(REF_CAT_PORT, "lead read model overflow");
    return;
  }
  r = &m.rd[number % RD_RING];
  memset(r, 0, sizeof *r);
  r->id = id;
  r->addr = addr;
  r->len = len;
  r->size = size;
  r->legal = len == 0 && aligned(addr, size);
  r->se = r->legal && region_hit(addr);
  r->accepted = m.cycle;
  trace("lead AR %08x size %d se %d", addr, size, r->se);
  /* Writes whose W beats went in at earlier edges are older than the read. A W beat
     accepted in this cycle belongs to a younger store. */
  r->merge_after = m.lead_writes + (m.s_aw_count == 0 ? m.s_w_count : 0);
  if (m.s_aw_count == 0 && m.s_w_count > 0 && !in_halt())
    error(REF_CAT_PORT, "lead read of %08x accepted while a W beat accepted in cycle %lld waits "
                        "for its AW",
          addr, (long long)m.s_w[0].cycle);
  r->lq_no = -1;
  r->retained_no = -1;
  r->first_valid = -1;
  m.rd_tail++;
  m.lead_reads++;

  if (in_halt()) {
    if (m.halt.kind == HALT_ROLLBACK && m.cycle == m.halt.rise && r->legal)
      m.halt_reads[!r->se][2]++;
    r->local = 1;
    r->known = 1;
    r->known_at = m.cycle;
    return;
  }
  if (lockstep()) {
    lq_t *e;
    if (m.lq_tail - m.lq_head >= LQ_RING) {
      error(REF_CAT_PORT, "load queue model overflow");
    } else {
      r->lq_no = m.lq_tail;
      e = &m.lq[m.lq_tail % LQ_RING];
      memset(e, 0, sizeof *e);
      e->addr = addr;
      e->size = size;
      e->len = len;
      e->se = r->se;
      e->lead_read = number;
      m.lq_tail++;
    }
  }
  if (!r->legal) {
    r->known = 1;
    r->known_at = m.cycle;
    r->resp = 2;
    lq_fill(r->lq_no, 0, 2);
    return;
  }
  if (m.replay && r->se && m.retained_next < m.retained_count) {
    retained_t *k = &m.retained[m.retained_next];
    if (k->addr == addr && k->size == size && k->len == len) {
      r->from_retained = 1;
      r->retained_no = m.retained_next;
      r->retained_read = k->lead_read;
      m.retained_next++;
      m.replayed_reads++;
      if (k->filled) {
        r->known = 1;
        r->known_at = m.cycle;
        r->data = k->data;
        r->resp = k->resp;
        r->retained_known = 1;
        r->retained_data = k->data;
        r->retained_resp = k->resp;
        lq_fill(r->lq_no, r->data, r->resp);
      }
      /* A read that takes the last retained entry after record E ends the replay */
      if (m.replay_e_retired && !replay_pending_retained() && lead_replay_event() == NULL)
        replay_end(0, "");
      return;
    }
    replay_end(1, "side-effecting read does not match its retained entry");
  }
  r->to_send = 1;
}

static lread_t *next_to_send(void) {
  while (m.rd_send < m.rd_tail && !m.rd[m.rd_send % RD_RING].to_send) m.rd_send++;
  if (m.rd_send >= m.rd_tail) return NULL;
  return &m.rd[m.rd_send % RD_RING];
}

static void lead_read_sent(int id, uint32_t addr, int len, int size, int burst, int lock,
                           int cache, int prot, int qos) {
  lread_t *r;
  r = next_to_send();
  if (!r) {
    error(REF_CAT_PORT, "read of %08x sent to the interconnect with no lead read waiting", addr);
    return;
  }
  if (r->addr != addr || len != 0 || r->size != size)
    error(REF_CAT_PORT, "read sent as %08x size %d len %d, lead read is %08x size %d", addr,
          size, len, r->addr, r->size);
  if (id != 0 || burst != 1 || lock != 0 || cache != 0 || prot != 1 || qos != 0)
    error(REF_CAT_PORT, "lead read sent with id %d burst %d lock %d cache %d prot %d qos %d", id,
          burst, lock, cache, prot, qos);
  if (r->accepted >= m.halt.rise && in_halt())
    error(REF_CAT_PORT, "read of %08x presented during a halt was sent", addr);
  if (in_halt() && (r->first_valid < 0 || r->first_valid >= m.halt.rise))
    error(REF_CAT_PORT, "read of %08x first offered on the interconnect during a halt", addr);
  if (r->local && r->first_valid >= 0 && r->first_valid < m.halt.rise)
    trace("lead read %08x sent as an orphan", addr);
  r->to_send = 0;
  r->sent = 1;
  r->sent_at = m.cycle;
  m.lead_ar_sent_at = m.cycle;
  trace("lead read %08x sent", addr);
  if (r->se) m.se_reads++;
  m.msent[m.msent_tail % RD_RING] = m.rd_send;
  m.msent_tail++;
  m.rd_send++;
}

static void retained_fill_from(int64_t number, uint64_t data, int resp) {
  for (int i = 0; i < m.retained_count; i++) {
    retained_t *k = &m.retained[i];
    if (k->lead_read != number || k->filled) continue;
    k->filled = 1;
    k->data = data;
    k->resp = resp;
    /* A replayed read that waited for this fill is answered now */
    for (int64_t n = m.rd_head; n < m.rd_tail; n++) {
      lread_t *r = &m.rd[n % RD_RING];
      if (r->from_retained && r->retained_no == i && !r->retained_known) {
        r->retained_known = 1;
        r->retained_data = data;
        r->retained_resp = resp;
      }
      if (r->from_retained && r->retained_no == i && !r->known) {
        r->known = 1;
        r->known_at = m.cycle;
        r->data = data;
        r->resp = resp;
        lq_fill(r->lq_no, data, resp);
      }
    }
  }
}

static void lead_read_response(int id, uint64_t data, int resp, int last) {
  int64_t number;
  lread_t *r;
  uint32_t word;
  uint64_t answer;
  if (m.msent_head >= m.msent_tail) {
    error(REF_CAT_PORT, "read response from the interconnect with no lead read sent");
    return;
  }
  number = m.msent[m.msent_head % RD_RING];
  m.msent_head++;
  r = &m.rd[number % RD_RING];
  trace("interconnect R %016llx resp %d", (unsigned long long)data, resp);
  if (id != 0 || !last) error(REF_CAT_PORT, "interconnect read response id %d last %d", id, last);
  word = (r->addr & 4u) ? (uint32_t)(data >> 32) : (uint32_t)data;
  r->split_alt_known = 0;
  if (!lockstep() && !(resp & 2) && !r->se) {
    uint32_t alt = merge_word_at(r->addr, word, r->accepted);
    r->split_alt_known = 1;
    r->split_alt_data = (r->addr & 4u) ? (uint64_t)alt << 32 : (uint64_t)alt;
  }
  if (resp & 2) word = 0;
  else if (!r->se) word = merge_word(r->addr, word);
  answer = (r->addr & 4u) ? (uint64_t)word << 32 : (uint64_t)word;
  r->real_known = 1;
  r->real_data = answer;
  r->real_resp = resp;
  if (r->se) retained_fill_from(number, answer, resp);
  if (r->local || r->known) return;
  if (!(resp & 2) && m.lead_writes < r->merge_after) {
    r->data = answer;
    r->resp = resp;
    r->merge_pending = 1;
    return;
  }
  r->known = 1;
  r->known_at = m.cycle;
  r->data = answer;
  r->resp = resp;
  lq_fill(r->lq_no, answer, resp);
}

static void lead_read_beat(int id, uint64_t data, int resp, int last) {
  lread_t *r;
  while (m.rd_head < m.rd_tail && m.rd[m.rd_head % RD_RING].done) m.rd_head++;
  if (m.rd_head >= m.rd_tail) {
    error(REF_CAT_READ, "read data to the lead core with no read open");
    return;
  }
  r = &m.rd[m.rd_head % RD_RING];
  trace("lead R %016llx resp %d", (unsigned long long)data, resp);
  if (id != r->id) error(REF_CAT_READ, "lead read of %08x answered with RID %d, ARID %d", r->addr, id, r->id);
  if (!r->known) {
    error(REF_CAT_READ, "lead read of %08x answered before its data was known", r->addr);
  } else if (data != r->data || resp != r->resp) {
    /* Local answers start by h + 2, so the two cycles before may still carry
       the real one */
    int halt_edge = in_halt() && (m.cycle <= m.halt.rise + 1 || m.r_run_from[0] < m.halt.rise) &&
                    r->alt_known && data == r->alt_data && resp == r->alt_resp;
    int split_snapshot = r->split_alt_known && data == r->split_alt_data && resp == r->resp;
    if (!halt_edge && !split_snapshot)
      error(REF_CAT_READ, "lead read of %08x got %016llx resp %d, expected %016llx resp %d",
            r->addr, (unsigned long long)data, resp, (unsigned long long)r->data, r->resp);
  }
  if (last != (r->beats == r->len))
    error(REF_CAT_READ, "lead read of %08x beat %d RLAST %d, ARLEN %d", r->addr, r->beats, last,
          r->len);
  r->beats++;
  if (r->beats > r->len) r->done = 1;
  m.lead_r_last_at = m.cycle;
}

/* Answers that a halt gives locally */
static void halt_answer_reads(void) {
  for (int64_t n = m.rd_head; n < m.rd_tail; n++) {
    lread_t *r = &m.rd[n % RD_RING];
    if (r->done) continue;
    r->alt_known = r->known;
    r->alt_data = r->data;
    r->alt_resp = r->resp;
    r->local = 1;
    r->known = 1;
    r->known_at = m.cycle;
    r->data = 0;
    r->resp = 0;
    /* Only a read offered on the master before the halt rose still goes out */
    if (r->to_send && (r->first_valid < 0 || r->first_valid >= m.halt.rise)) r->to_send = 0;
  }
  for (int64_t n = m.trd_head; n < m.trd_tail; n++) m.trd[n % RD_RING].local = 1;
}

/* TRAILING READS */
/* A trailing read accepted in step 2 is the read of S + 1, so step 3 starts in the next cycle */
static int64_t delivery_cycle(const event_t *ev, int lead_side);

static void trail_read_step3(void) {
  if (!lockstep() || in_halt()) return;
  for (int i = 0; i < m.evt_count; i++) {
    event_t *ev = &m.evt[i];
    int64_t d;
    if (ev->trail_done) continue;
    d = delivery_cycle(ev, 0);
    if (d < 0 || m.cycle < d) return;
    trace("trailing read in step 2 of the event at %04x", ev->seq);
    ev->trail_done = 1;
    m.events_delivered++;
    if (ev->at_flush) m.flush_wakes_trail++;
    return;
  }
}

static void trail_read_accept(int id, uint32_t addr, int len, int size) {
  tread_t *t;
  int open = (int)(m.trd_tail - m.trd_head);
  if (open >= RD_OPEN_MAX) error(REF_CAT_PORT, "trailing read accepted with %d open", open);
  if (m.trd_tail - m.trd_head >= RD_RING) return;
  t = &m.trd[m.trd_tail % RD_RING];
  memset(t, 0, sizeof *t);
  t->id = id;
  t->addr = addr;
  t->len = len;
  t->size = size;
  t->accepted = m.cycle;
  trace("trail AR %08x size %d", addr, size);
  trail_read_step3();
  t->lq_no = -1;
  m.trd_tail++;
  m.trail_reads++;
  if (in_halt() || !lockstep()) {
    t->local = 1;
    /* In split mode a read accepted while halt_req is high is answered locally, and
       only after every forwarded trailing read has had its last beat. */
    if (!lockstep() && in_halt()) {
      t->halt_local = 1;
      for (int64_t n = m.trd_head; n + 1 < m.trd_tail; n++)
        if (m.trd[n % RD_RING].passed)
          error(REF_CAT_PORT, "trailing read of %08x accepted in a halt while a forwarded read of %08x is open",
                addr, m.trd[n % RD_RING].addr);
    }
    if (!in_halt() && len == 0 && size <= 2 && (addr & ((1u << size) - 1u)) == 0) {
      sp_t entry;
      memset(&entry, 0, sizeof entry);
      entry.id = id;
      entry.addr = addr;
      entry.size = size;
      t->passed = 1;
      sp_push(m.sp.rd, &m.sp.rd_n, entry);
    }
    return;
  }
  t->lq_no = m.trail_lq_next++;
  if (t->lq_no >= m.lq_tail) {
    error(REF_CAT_READ, "trailing read of %08x has no lead entry", addr);
    return;
  }
}

/* The trailing AR waits only for the limit of 8 open reads, and in split mode also for
   reads that wait for the master or for forwarded answers. It never waits with no read
   open. Called before the cycle's handshakes are counted. */
static void trail_port_rules(void) {
  int open = (int)(m.trd_tail - m.trd_head);
  if (!m.t_arvalid || m.t_arready) return;
  if (open == 0 || (lockstep() && open < RD_OPEN_MAX))
    error(REF_CAT_PORT, "trailing read held with %d open", open);
}

static void trail_check_address(tread_t *t) {
  lq_t *e;
  int64_t at;
  if (t->checked_addr || t->local || t->lq_no < m.lq_head || t->lq_no >= m.lq_tail) return;
  e = &m.lq[t->lq_no % LQ_RING];
  if (!e->filled) return;
  t->checked_addr = 1;
  if (e->addr == t->addr && e->size == t->size && e->len == t->len) return;
  at = max64(t->accepted, e->filled_at);
  fault(SRC_LOADADDR, 0, 0, 0, t->addr, at, at + 2, at);
  m.la_at[m.la_count++ % 16] = at;
}

static void trail_read_beat(int id, uint64_t data, int resp, int last) {
  tread_t *t;
  if (m.trd_head >= m.trd_tail) {
    error(REF_CAT_READ, "read data to the trailing core with no read open");
    return;
  }
  t = &m.trd[m.trd_head % RD_RING];
  trace("trail R %016llx resp %d", (unsigned long long)data, resp);
  if (id != t->id) error(REF_CAT_READ, "trailing read answered with RID %d, ARID %d", id, t->id);
  if (last != (t->beats == t->len))
    error(REF_CAT_READ, "trailing read beat %d RLAST %d, ARLEN %d", t->beats, last, t->len);
  if (t->passed) {
    sp_t beat;
    memset(&beat, 0, sizeof beat);
    beat.id = id;
    beat.data = data;
    beat.resp = resp;
    beat.last = last;
    sp_push(m.sp.port_r, &m.sp.port_r_n, beat);
  } else if (t->halt_local) {
    if (data != 0 || resp != 0)
      error(REF_CAT_READ, "trailing read of %08x accepted in a split-mode halt answered %016llx resp %d, expected OKAY and 0",
            t->addr, (unsigned long long)data, resp);
  } else if (t->local) {
    if (!(in_halt() && (m.cycle <= m.halt.rise + 1 || m.r_run_from[1] < m.halt.rise)) &&
        (data != 0 || resp != 0) && lockstep())
      error(REF_CAT_READ, "trailing read answered %016llx resp %d in a halt, expected OKAY and 0",
            (unsigned long long)data, resp);
  } else if (t->lq_no >= m.lq_head && t->lq_no < m.lq_tail) {
    lq_t *e = &m.lq[t->lq_no % LQ_RING];
    if (t->beats == 0 && m.cycle < t->accepted + 3)
      error(REF_CAT_READ, "trailing read of %08x answered %lld cycles after its handshake, 3 at "
                          "the earliest", t->addr, (long long)(m.cycle - t->accepted));
    if (!e->filled) {
      error(REF_CAT_READ, "trailing read of %08x answered before the lead's data was known",
            t->addr);
    } else {
      uint32_t word = (e->addr & 4u) ? (uint32_t)(e->data >> 32) : (uint32_t)e->data;
      int same = e->addr == t->addr && e->size == t->size && e->len == t->len;
      int ok = resp == e->resp;
      if (same) ok = ok && data == e->data;
      else ok = ok && ((uint32_t)data == word || (uint32_t)(data >> 32) == word);
      if (!ok)
        error(REF_CAT_READ, "trailing read of %08x got %016llx resp %d, the lead got %016llx resp %d",
              t->addr, (unsigned long long)data, resp, (unsigned long long)e->data, e->resp);
    }
  }
  t->beats++;
  if (t->beats > t->len) m.trd_head++;
}

/* PER-CYCLE OBSERVATIONS, processed in a fixed order at the end of the cycle */
typedef struct {
  int valid;
  int a, b, c, d, e, f, g, h, i;
  uint64_t data;
} obs_t;

static struct {
  int commit_valid[2][2];
  rec_t commit[2][2];
  obs_t s_ar[2], s_r[2], s_aw[2], s_w[2], s_b[2];
  obs_t s_ar_shown[2];
  obs_t m_ar, m_r, m_aw, m_w, m_b;
  obs_t apb;
} now_obs;

/* HALTS */
static void build_retained(void) {
  /* Entries that a replay still running at the halt had not reached were sent before an
     earlier halt, and they follow the ones it matched */
  retained_t pending[SE_ENTRIES * 4];
  int pending_count = 0;
  int cut = 0;
  if (m.replay)
    for (int i = m.retained_next; i < m.retained_count; i++) pending[pending_count++] = m.retained[i];
  m.retained_count = 0;
  m.retained_next = 0;
  for (int64_t q = m.lq_head; q < m.lq_tail; q++) {
    lq_t *e = &m.lq[q % LQ_RING];
    lread_t *r;
    retained_t *k;
    if (!e->se) continue;
    r = &m.rd[e->lead_read % RD_RING];
    /* A read the replay answered from its entry went out once before; any other counts
       as sent only when it was offered on the master before the halt rose */
    if ((!r->from_retained && (r->first_valid < 0 || r->first_valid >= m.halt.rise)) ||
        m.retained_count >= (int)(sizeof m.retained / sizeof m.retained[0])) {
      cut = 1;
      break;
    }
    k = &m.retained[m.retained_count++];
    memset(k, 0, sizeof *k);
    k->addr = e->addr;
    k->size = e->size;
    k->len = e->len;
    k->sent = 1;
    k->lead_read = r->from_retained ? r->retained_read : e->lead_read;
    /* The fill is the real response, never the local answer of the halt */
    if (r->from_retained && r->retained_known) {
      k->filled = 1;
      k->data = r->retained_data;
      k->resp = r->retained_resp;
    } else if (r->real_known) {
      k->filled = 1;
      k->data = r->real_data;
      k->resp = r->real_resp;
    }
  }
  for (int i = 0; i < pending_count && !cut &&
                  m.retained_count < (int)(sizeof m.retained / sizeof m.retained[0]); i++)
    m.retained[m.retained_count++] = pending[i];
}

/* Trailing writes open at the port at the end of the last cycle, from the first cycle AW
   or W is presented to the cycle its response is taken */
static int split_writes_open(void) {
  int open = m.sp.port_aw_n + m.sp.wr_n + m.sp.m_b_n + m.sp.local_b;
  if (m.sp.port_w_n > 0) open++;
  for (int n = 0; n < m.sp.m_wr_n; n++)
    if (m.sp.m_wr[n].trail && !m.sp.m_wr[n].answered) open++;
  if (open == 0 && m.t_write_shown_prev) open = 1;
  return open;
}

static void start_halt(void) {
  int kind = HALT_NONE;
  memset(&m.halt, 0, sizeof m.halt);
  if (m.safe || (m.expect_safe.active && m.cycle >= m.expect_safe.lo)) kind = HALT_SAFE;
  else if (m.expect_halt.active) {
    if (m.cycle < m.expect_halt.lo)
      error(REF_CAT_OUTCOME, "halt request rose before its fault could be known (cycle %lld)",
            (long long)m.expect_halt.lo);
    if (m.cycle > m.expect_halt.hi)
      error(REF_CAT_OUTCOME, "%s fault predicted for cycle %lld, halt request rose in %lld, after %lld",
            SRC_NAME[m.expect_halt.src], (long long)m.expect_halt.lo, (long long)m.cycle,
            (long long)m.expect_halt.hi);
    kind = HALT_ROLLBACK;
    if (m.expect_halt.reference > 0 && m.cycle - m.expect_halt.reference > m.detect_max)
      m.detect_max = m.cycle - m.expect_halt.reference;
    m.expect_halt.active = 0;
  } else if (m.resync_req && !m.replay) {
    kind = HALT_RESYNC;
  } else {
    error(REF_CAT_OUTCOME, "halt request rose with no fault, resync or safe state to explain it");
    kind = HALT_ROLLBACK;
  }
  m.halt.kind = kind;
  m.halt.rise = m.cycle;

  /* A load-address fault raised in the two cycles before the rise may go uncounted */
  for (int i = 0; i < 16 && i < m.la_count; i++) {
    int64_t at = m.la_at[(m.la_count - 1 - i) % 16];
    if (at >= m.cycle - 2 && m.bucket_maybe[SRC_LOADADDR] < m.bucket[SRC_LOADADDR])
      m.bucket_maybe[SRC_LOADADDR]++;
  }
  m.la_count = 0;
  trace("halt rise kind %d lead_last %04x trail_last %04x", kind, m.lead_last_now, m.trail_last_now);
  m.halt.lead_close = m.lead_last_now;
  m.halt.trail_close = m.trail_last_now;
  m.halt.both_halted = -1;
  m.halt.load_start = -1;
  m.halt.fault_at = m.rollback_fault_at;
  m.halt.last_answer = -1;
  /* A full buffer is one at its own limit, and a write error counts from the
     detection allowance of 8 cycles before the fault to the end of the halt. */
  if (kind == HALT_ROLLBACK) {
    for (int64_t n = m.rd_head; n < m.rd_tail; n++) {
      lread_t *r = &m.rd[n % RD_RING];
      if (r->legal && r->accepted >= m.cycle - 2) m.halt_reads[!r->se][r->accepted - m.cycle + 2]++;
    }
    m.halt.sb_full = m.rb_fault.room_short;
    m.halt.werr_seen = m.last_werr_cycle >= m.halt.fault_at - 8;
    if (m.halt.sb_full) m.halt_sb_full++;
  }

  if (kind == HALT_RESYNC) {
    if (lockstep()) {
      if (m.lead_head != m.lead_tail)
        error(REF_CAT_OUTCOME, "resync halted with %lld lead records not verified",
              (long long)(m.lead_tail - m.lead_head));
      if (m.trail_last_now != m.lead_last_now)
        error(REF_CAT_OUTCOME, "resync halted with the trailing core at %04x, lead at %04x",
              m.trail_last_now, m.lead_last_now);
    }
    if (!lockstep()) {
      int forwarded = 0;
      for (int64_t n = m.trd_head; n < m.trd_tail; n++)
        if (m.trd[n % RD_RING].passed) forwarded++;
      if (forwarded != 0)
        error(REF_CAT_OUTCOME, "split-mode resync halted with %d forwarded trailing reads open",
              forwarded);
      if (split_writes_open() != 0)
        error(REF_CAT_OUTCOME, "split-mode resync halted with %d trailing writes open",
              split_writes_open());
    }
    if (sb_occupancy() != 0)
      error(REF_CAT_STREAM, "resync halted with %d stores in the buffer", sb_occupancy());
    if (m.store_records != m.sb_tail)
      error(REF_CAT_STREAM, "resync halted with %lld retired stores not written",
            (long long)(m.store_records - m.sb_tail));
    return;
  }
  m.replay_end_seq = m.lead_last_now;
  stop_now();
  halt_answer_reads();
  sb_discard_unverified();
}

/* A lead that presented a read in or after the cycle of its last WFI woke there, and the
   replay must wake it at E again. The flush ends in the cycle before the first load cycle. */
static void flush_wake_event(void) {
  if (m.halt.kind != HALT_ROLLBACK || !lockstep()) return;
  if (!m.lead_wfi_valid || !m.wake_read_seen || m.lead_wfi_seq != m.halt.lead_close) return;
  if (event_at(m.lead_wfi_seq) >= 0) return;
  event_log(m.lead_wfi_seq, EVT_WAKE, m.wake_irq_or, m.wake_nmi_or && m.lead_wfi_nmi_active);
  m.evt[m.evt_count - 1].at_flush = 1;
  m.flush_wakes++;
}

static void halt_cycle(void) {
  int both = m.halted_in[0] && m.halted_in[1];
  int same = m.sl_valid[0] == m.sl_valid[1];
  if (!m.halt.fence_reported && (m.fence_en[0] != 1 || m.fence_seq[0] != m.halt.lead_close)) {
    error(REF_CAT_PORT, "lead fence %d/%04x in a halt, expected closed at lead_last %04x",
          m.fence_en[0], m.fence_seq[0], m.halt.lead_close);
    m.halt.fence_reported = 1;
  }
  if (!m.halt.fence_reported && (m.fence_en[1] != 1 || m.fence_seq[1] != m.halt.trail_close)) {
    error(REF_CAT_PORT, "trailing fence %d/%04x in a halt, expected closed at trail_last %04x",
          m.fence_en[1], m.fence_seq[1], m.halt.trail_close);
    m.halt.fence_reported = 1;
  }
  if (both && m.halt.both_halted < 0) m.halt.both_halted = m.cycle;
  if (m.halt.both_halted < 0 && m.cycle == m.halt.rise + HALT_TIMEOUT)
    fault(SRC_HALTTO, 0, 0, 0, 0, m.cycle, m.cycle, m.cycle);

  for (int slot = 0; slot < 2 && same; slot++) {
    if (!(m.sl_valid[0] & (1 << slot))) continue;
    if (m.sl_idx[0][slot] != m.sl_idx[1][slot] || m.sl_data[0][slot] != m.sl_data[1][slot])
      same = 0;
  }
  if (!same) error(REF_CAT_STATE, "state-load entries differ between the cores");

  if (m.sl_valid[0] || m.sl_valid[1]) {
    int k;
    if (m.halt.kind == HALT_SAFE) error(REF_CAT_STATE, "state load in the safe state");
    if (m.halt.load_start < 0) {
      m.halt.load_start = m.cycle;
      flush_wake_event();
      m.halt.new_mode = (int)m.ctrl_mode;
      m.halt.new_latency = (int)m.latency_reg;
      if (m.halt.both_halted < 0 || m.cycle <= m.halt.both_halted)
        error(REF_CAT_STATE, "state load started before both cores were halted");
      else if (m.cycle > m.halt.both_halted + 3)
        error(REF_CAT_STATE, "state load started %lld cycles after both cores halted",
              (long long)(m.cycle - m.halt.both_halted));
    }
    k = (int)(m.cycle - m.halt.load_start);
    if (k != m.halt.load_cycles)
      error(REF_CAT_STATE, "state load not in consecutive cycles");
    m.halt.load_cycles++;
    for (int slot = 0; slot < 2; slot++) {
      int valid = (m.sl_valid[0] >> slot) & 1;
      int want_valid = k < 20 ? 1 : (k == 20 && slot == 0);
      int want_idx = k < 20 ? 2 * k + 1 + slot : 41;
      if (valid != want_valid) {
        error(REF_CAT_STATE, "load cycle %d slot %d valid %d, expected %d", k, slot, valid,
              want_valid);
        continue;
      }
      if (!valid) continue;
      if (m.sl_idx[0][slot] != want_idx) {
        error(REF_CAT_STATE, "load cycle %d slot %d index %d, expected %d", k, slot,
              m.sl_idx[0][slot], want_idx);
        continue;
      }
      if (!load_value_ok(want_idx, m.sl_data[0][slot]))
        error(REF_CAT_STATE, "state load index %d value %08x, last verified state has %08x",
              want_idx, m.sl_data[0][slot], shadow_get(want_idx));
      m.halt.load_data[want_idx] = m.sl_data[0][slot];
    }
  } else if (m.halt.kind != HALT_SAFE && m.halt.both_halted >= 0 && m.halt.load_start < 0 &&
             m.cycle == m.halt.both_halted + 4) {
    error(REF_CAT_STATE, "state load has not started 3 cycles after both cores halted");
  }
}

static void resume_events(uint16_t loaded_seq) {
  for (int i = 0; i < m.evt_count; i++) {
    event_t *ev = &m.evt[i];
    ev->trail_done = 0;
    ev->trail_u = -1;
    ev->trail_r = -1;
    ev->trail_e = -1;
    ev->lead_r = -1;
    ev->lead_u = -1;
    if (ev->seq == (uint16_t)(loaded_seq - 1u)) {
      ev->trail_u = m.cycle;
      ev->lead_u = m.cycle;
    }
  }
  m.evt_trail_next = 0;
}

static void end_halt(void) {
  uint16_t loaded_seq = (uint16_t)m.halt.load_data[40];
  trace("halt fall kind %d loaded seq %04x", m.halt.kind, loaded_seq);
  if (m.halt.kind == HALT_SAFE) error(REF_CAT_OUTCOME, "halt request fell in the safe state");
  if (m.halt.load_cycles != 21)
    error(REF_CAT_STATE, "halt request fell after %d load cycles", m.halt.load_cycles);
  else if (m.cycle != m.halt.load_start + 21)
    error(REF_CAT_STATE, "halt request fell %lld cycles after the load started",
          (long long)(m.cycle - m.halt.load_start));
  if (m.halt.load_cycles == 0) loaded_seq = m.shadow.next_seq;
  m.loads++;

  /* New path from the loaded state */
  m.lead_next = loaded_seq;
  m.trail_next = loaded_seq;
  /* lead_last and trail_last follow the load in the cycle halt_req falls */
  m.lead_last_now = (uint16_t)(loaded_seq - 1u);
  m.trail_last_now = (uint16_t)(loaded_seq - 1u);
  if (m.halt.kind == HALT_ROLLBACK) m.discarded += m.lead_tail - m.lead_head;
  m.lead_head = m.lead_tail;
  for (int s = 0; s < SEQ_MOD; s++) m.trail[s].valid = 0;
  m.prev1_tmin = m.prev2_tmin = m.prev1_tmax = m.prev2_tmax = -1000;
  m.stopped = 0;
  m.stop_pending = 0;
  stop_lo = stop_hi = -1;
  m.store_records = m.sb_tail;
  m.sb_aw_next = max64(m.sb_aw_next, m.sb_head);
  m.sb_w_next = max64(m.sb_w_next, m.sb_head);
  m.lead_wfi_valid = 0;
  m.trail_wfi_valid = 0;
  if (m.halt.load_cycles != 0) m.lead_nmi_active = (int)(m.halt.load_data[41] & 1u);

  if (m.halt.kind == HALT_RESYNC) {
    m.resync_req = 0;
    m.resyncs++;
    if (m.halt.load_start >= 0) {
      m.mode = m.halt.new_mode;
      m.latency = m.halt.new_latency;
    }
    m.irq_status |= 0x10u;
    m.irq_status_either &= ~0x10u;
    m.irq_status_unsure_until[4] = m.cycle + 2;
    m.lq_head = m.lq_tail;
    m.load_records = m.lq_tail;
    m.trail_lq_next = m.lq_tail;
    m.halt.kind = HALT_NONE;
    return;
  }

  /* Rollback. Load entries keep their numbers so that late fills find nothing. */
  build_retained();
  m.lq_head = m.lq_tail;
  m.load_records = m.lq_tail;
  m.trail_lq_next = m.lq_tail;
  m.replay_reads_base = m.rd_tail;
  m.replay_loads_base = m.load_records;
  m.loads_hist[0] = m.loads_hist[1] = m.load_records;
  m.rollbacks++;
  m.stat_rollback++;
  m.rollback_rising = 0;
  m.irq_status |= 0x8u;
  m.irq_status_either &= ~0x8u;
  m.irq_status_unsure_until[3] = m.cycle + 2;
  m.stat_rbtime = (uint64_t)(m.cycle - m.halt.fault_at);
  if (m.cycle - m.halt.fault_at > m.rollback_max) m.rollback_max = m.cycle - m.halt.fault_at;
  if (m.halt.werr_seen && m.halt.sb_full) m.halt_werr++;
  m.rb_last = m.rb_fault;
  m.rb_last.fault = m.halt.fault_at;
  m.rb_last.rise = m.halt.rise;
  m.rb_last.halted = m.halt.both_halted;
  m.rb_last.answered = m.halt.last_answer;
  m.rb_last.load = m.halt.load_start;
  m.rb_last.fall = m.cycle;
  m.rb_last.resumed = -1;
  for (int i = 0; i < m.evt_count; i++) m.evt[i].lead_replay = 1, m.evt[i].lead_done = 0;
  resume_events(loaded_seq);
  m.replay = 1;
  m.replay_e_retired = seq_before(m.replay_end_seq, loaded_seq);
  m.halt.kind = HALT_NONE;
  if (m.replay_e_retired && m.retained_count == 0 && m.evt_count == 0) replay_end(0, "");
}

/* REPLAY */
static void replay_end(int early, const char *why) {
  if (!m.replay) return;
  m.replay = 0;
  m.replay_end_at = m.cycle;
  /* A request that waited for the replay holds the lead's reads from the cycle after
     STATUS.REPLAY falls, which the specification does not place against the end, so its
     hold is not checked */
  if (m.resync_req) m.resync_req_at = INT64_MAX / 2;
  m.retained_count = m.retained_next;
  m.dropped_hold = 0;
  for (int i = m.evt_count - 1; i >= 0; i--) {
    if (m.evt[i].lead_replay && !m.evt[i].lead_done) {
      if (!m.evt[i].trail_done) {
        m.dropped_hold = 1;
        m.dropped_hold_seq = m.evt[i].seq;
      }
      if (m.evt[i].kind == EVT_NMI) {
        if (m.nmi_latch == 0) m.nmi_latch_at = m.cycle;
        if (m.nmi_latch < 3) m.nmi_latch++;
        for (int k = 0; k < 2; k++)
          if (m.pace_nmi[k] < 3) m.pace_nmi[k]++;
      }
      event_remove(i);
    }
  }
  for (int i = 0; i < m.evt_count; i++) m.evt[i].lead_replay = 0;
  if (early) {
    m.replay_faults++;
    m.stat_replay++;
    (void)why;
    fault(SRC_REPLAY, 0, 0, 0, 0, m.cycle, m.cycle + 2, m.cycle);
  }
}

static int replay_pending_retained(void) { return m.retained_next < m.retained_count; }

static event_t *lead_replay_event(void) {
  for (int i = 0; i < m.evt_count; i++)
    if (m.evt[i].lead_replay && !m.evt[i].lead_done) return &m.evt[i];
  return NULL;
}

static void replay_record(const rec_t *r) {
  event_t *ev = lead_replay_event();
  if (!m.replay) return;
  if (ev && r->seq == ev->seq && ev->lead_u < 0) ev->lead_u = m.cycle;
  if (ev && r->seq == (uint16_t)(ev->seq + 1u)) {
    int is_irq = r->kind == KIND_TRAP && r->trap_kind == TRAP_IRQ;
    int is_nmi = r->kind == KIND_TRAP && r->trap_kind == TRAP_NMI;
    int ok = ev->kind == EVT_IRQ ? is_irq : ev->kind == EVT_NMI ? is_nmi : !(is_irq || is_nmi);
    ev->lead_r = m.cycle;
    ev->lead_done = 1;
    ev->trail_e = m.cycle;
    if (!ok) {
      /* The new path did not take this event, so it is dropped with the rest */
      ev->lead_done = 0;
      replay_end(1, "lead did not take the logged event");
      return;
    }
    if (is_nmi) m.replay_nmi_repeat = 1;
    if (ev->at_flush) m.flush_wakes_lead++;
    m.replay_hold_from = m.cycle;

    /* The record that completes one event can be S of the next */
    ev = lead_replay_event();
    if (ev && r->seq == ev->seq && ev->lead_u < 0) ev->lead_u = m.cycle;
  }
  if (r->kind == KIND_WFI && event_at(r->seq) < 0) {
    replay_end(r->seq != m.replay_end_seq, "WFI without a logged event");
    return;
  }
  if (r->seq == (uint16_t)(m.replay_end_seq + 64u) &&
      (replay_pending_retained() || lead_replay_event() != NULL)) {
    replay_end(1, "record E + 64 with the logs not empty");
    return;
  }
  if (r->seq == m.replay_end_seq) m.replay_e_retired = 1;
  if (m.replay_e_retired && !replay_pending_retained() && lead_replay_event() == NULL)
    replay_end(0, "");
}

/* INTERRUPT DELIVERY AND FENCES */
/* Cycle d of step 2, -1 while it is not yet known */
static int64_t delivery_cycle(const event_t *ev, int lead_side) {
  if (lead_side) return ev->lead_u >= 0 ? ev->lead_u + 1 : -1;
  if (ev->trail_u < 0 || ev->trail_e < 0) return -1;
  return max64(ev->trail_u + 1, ev->trail_e + ev->trail_e_add);
}

static void delivery_expect(const event_t *ev, int lead_side, uint16_t *fence, uint32_t *lines,
                            int *nmi) {
  int64_t d = delivery_cycle(ev, lead_side);
  *fence = ev->seq;
  *lines = 0;
  *nmi = 0;
  if (d >= 0 && m.cycle >= d) {
    *fence = (uint16_t)(ev->seq + 1u);
    if (ev->kind == EVT_NMI) *nmi = 1;
    else *lines = ev->lines;
    /* A wake by the NMI inside its handler drives the NMI with the lines */
    if (ev->kind == EVT_WAKE && ev->nmi) *nmi = 1;
  }
}

static void check_trailing_outputs(void) {
  uint16_t fence = m.lead_last_now;
  uint32_t lines = 0;
  int nmi = 0;
  event_t *ev = NULL;
  for (int i = 0; i < m.evt_count; i++)
    if (!m.evt[i].trail_done) {
      ev = &m.evt[i];
      break;
    }
  if (ev && (ev->trail_e < 0 || m.cycle >= ev->trail_e + 1)) {
    delivery_expect(ev, 0, &fence, &lines, &nmi);
    fence = seq_earlier(m.lead_last_now, fence);
  }
  /* The log drops the events when its walk sees the record that ends the replay, a cycle
     after the lead port, and a dropped event can hold the fence for one cycle more */
  if (m.dropped_hold && m.cycle <= m.replay_end_at + 2 && m.fence_en[1] &&
      m.fence_seq[1] == seq_earlier(m.lead_last_now, m.dropped_hold_seq))
    fence = m.fence_seq[1];
  if (!m.fence_en[1] || m.fence_seq[1] != fence)
    error(REF_CAT_IRQ, "trailing fence %d/%04x, expected 1/%04x (lead at %04x)", m.fence_en[1],
          m.fence_seq[1], fence, m.lead_last_now);
  if (m.core_irq[1] != lines || m.core_nmi[1] != nmi)
    error(REF_CAT_IRQ, "trailing interrupt lines %02x NMI %d, expected %02x NMI %d",
          m.core_irq[1], m.core_nmi[1], lines, nmi);
}

static int mask_possible(void) {
  for (int k = 0; k < 4; k++)
    if (m.evt_count_hist[(m.cycle - k + HIST) % HIST] >= EVT_MASK_AT) return 1;
  if (m.cycle <= m.replay_end_at + 3 || m.cycle <= m.halt.rise + 3) return 1;
  return m.evt_count >= EVT_MASK_AT;
}

static void check_lead_outputs(void) {
  uint32_t irq = m.core_irq[0];
  event_t *ev = m.replay ? lead_replay_event() : NULL;

  if (m.replay) {
    uint16_t fence = 0;
    uint32_t lines = 0;
    int nmi = 0;
    if (m.replay_hold_from > 0 && m.cycle > m.replay_hold_from &&
        m.cycle <= m.replay_hold_from + 5 &&
        (!m.fence_en[0] || m.fence_seq[0] != m.lead_last_now))
      error(REF_CAT_PORT, "lead fence %d/%04x %lld cycles after the replaying lead retired an S + 1, "
                          "expected held at %04x", m.fence_en[0], m.fence_seq[0],
            (long long)(m.cycle - m.replay_hold_from), m.lead_last_now);
    if (ev) {
      uint16_t one_more = (uint16_t)(m.lead_last_now + 1u);
      delivery_expect(ev, 1, &fence, &lines, &nmi);
      if (!m.fence_en[0] || !seq_at_or_before(m.fence_seq[0], fence) ||
          (m.fence_seq[0] != fence && m.fence_seq[0] != m.lead_last_now &&
           !(m.fence_seq[0] == one_more && m.pace_need[1] != PACE_OPEN)))
        error(REF_CAT_IRQ, "lead fence %d/%04x in a replay, expected %04x", m.fence_en[0],
              m.fence_seq[0], fence);
    }
    if (irq != lines || m.core_nmi[0] != nmi)
      error(REF_CAT_IRQ, "lead interrupt lines %02x NMI %d in a replay, expected %02x NMI %d",
            irq, m.core_nmi[0], lines, nmi);
    return;
  }

  if ((m.lead_kept_irq & ~irq) != 0 || (m.lead_kept_nmi && !m.core_nmi[0]))
    error(REF_CAT_IRQ, "lead lines %02x NMI %d dropped to %02x NMI %d after its WFI %04x and "
                       "before the record after it", m.lead_kept_irq, m.lead_kept_nmi, irq,
          m.core_nmi[0], m.lead_wfi_seq);

  /* Lines 3:0 follow irq_in through the synchronizer */
  for (int line = 0; line < 4; line++) {
    int value = (irq >> line) & 1;
    int seen = 0;
    if ((m.lead_kept_irq >> line) & 1) continue;
    for (int k = 1; k <= 4; k++)
      if (((m.irq_in_hist[(m.cycle - k + HIST) % HIST] >> line) & 1) == (uint32_t)value) seen = 1;
    if (!seen && !(value == 0 && mask_possible()))
      error(REF_CAT_IRQ, "lead line %d is %d, irq_in was %d for the last 4 cycles", line, value,
            !value);
  }
  {
    int value = (irq >> 4) & 1;
    int seen = 0;
    for (int k = 0; k <= 3; k++)
      if (((m.werr_hist[(m.cycle - k + HIST) % HIST] >> 2) & 1) == (uint32_t)value) seen = 1;
    if (((m.irq_status >> 2) & 1) == (uint32_t)value) seen = 1;
    if (!seen && !(value == 0 && mask_possible()) && !((m.lead_kept_irq >> 4) & 1))
      error(REF_CAT_IRQ, "lead line 4 is %d, IRQ_STATUS.WERR disagrees", value);
  }

  /* NMI latch: set by a synchronized edge, cleared by the lead's NMI trap */
  if (m.core_nmi[0]) {
    if (!(m.nmi_latch || (m.nmi_edge_last >= 0 && m.nmi_edge_last <= m.cycle - 2 &&
                          m.nmi_edge_last >= m.nmi_taken_last - 3)))
      error(REF_CAT_IRQ, "lead NMI presented with no NMI edge waiting");
  } else if (m.nmi_latch && m.nmi_latch_at <= m.cycle - 5 && !mask_possible()) {
    error(REF_CAT_IRQ, "NMI from cycle %lld not presented to the lead", (long long)m.nmi_latch_at);
  }
}

static void check_lead_fence(void) {
  int64_t pending_writes = m.store_records - m.sb_tail;
  int64_t free_entries = SB_ENTRIES - sb_occupancy();
  int64_t shim = m.lead_tail - m.lead_head;
  uint16_t one_more = (uint16_t)(m.lead_last_now + 1u);
  /* The hold after a replayed S + 1 outlasts a replay that ends with that record */
  int held_by_event = m.evt_record_cycle > 0 && m.cycle > m.evt_record_cycle &&
                      m.cycle <= m.evt_hold_until;
  int held_by_replay = m.replay_hold_from > 0 && m.cycle > m.replay_hold_from &&
                       m.cycle <= m.replay_hold_from + 5;
  int held_after_event = held_by_event || held_by_replay;
  int must_hold = ((held_by_event && !m.evt_hold_optional) || held_by_replay) && !m.resync_req &&
                  !m.replay && !m.safe;
  if (must_hold && !m.fence_en[0])
    error(REF_CAT_PORT, "lead fence open %lld cycles after a record that logged an event",
          (long long)(m.cycle - m.evt_record_cycle));
  if (!m.fence_en[0]) return;
  /* STATUS.REPLAY stays high for a cycle after the 64th cycle without progress, and in
     that cycle the lead fence can still stand at S + 1 of step 2, or at S of step 1 */
  if (m.cycle <= m.replay_end_at + 1 && m.fence_seq[0] == one_more) return;
  if (m.cycle == m.idle_end_at + 1 && m.fence_seq[0] == m.idle_end_fence) return;

  /* Only the pace limit lets one more record through, and the other limits take the
     earlier number */
  if (m.fence_seq[0] == one_more) {
    if (m.pace_need[1] == PACE_OPEN)
      error(REF_CAT_PORT, "lead fence at lead_last + 1 (%04x) with no pace limit in force",
            one_more);
    else if (must_hold)
      error(REF_CAT_PORT, "lead fence at lead_last + 1 (%04x) %lld cycles after a record that "
                          "logged an event", one_more, (long long)(m.cycle - m.evt_record_cycle));
    return;
  }
  if (m.fence_seq[0] != m.lead_last_now)
    error(REF_CAT_PORT, "lead fence closed at %04x, lead_last is %04x", m.fence_seq[0],
          m.lead_last_now);
  if (m.resync_req || m.replay || m.safe) return;
  if (held_after_event || m.pace_need[1] == PACE_CLOSED) return;

  /* A sleeping lead that has seen a line or the NMI keeps them, and is held
     instead while the log is nearly full */
  if (m.lead_wfi_valid && (m.lead_irq_or != 0 || m.lead_nmi_or || m.core_nmi[0]) &&
      mask_possible())
    return;
  if (shim < 2 * (int64_t)m.latency - 8 && m.cycle > m.last_hold_cycle + 8 &&
      free_entries >= pending_writes + 8 + 4)
    error(REF_CAT_PORT, "lead fence closed with %lld records in the shim and %lld free entries",
          (long long)shim, (long long)free_entries);
}

/* PACE LIMIT */
enum { CHOICE_LOAD, CHOICE_EVENT, CHOICE_LOAD_EVENT, CHOICE_WFI, CHOICE_COUNT };

static int64_t pace_add(pace_t *s, int64_t lead_cycle, int event, int load, int store, int replay) {
  int64_t b = replay ? 3 : 1, g = replay ? 3 : 2;
  int64_t admit = event ? max64(max64(s->last + 1, lead_cycle + g), s->floor)
                        : max64(lead_cycle + b, s->floor);
  int64_t next = max64(s->last, s->before + 1);
  int64_t t;
  if (load) {
    s->read = max64(max64(admit, s->read + 1), s->write + 1);
    t = max64(s->read + 4, next);
    if (event) s->floor = s->read + 1;
  } else {
    t = max64(admit, next);
    if (event) s->floor = t + 1;
  }
  if (store) s->write = max64(t + 1, s->write + 1);
  s->before = s->last;
  s->last = t;
  return t;
}

static void pace_restart(pace_t *s) {
  s->last = s->before = s->read = s->write = s->floor = PACE_NONE;
  s->after_wfi = 0;
  s->fresh = 1;
}

/* A design that resumes from a halt may still take a WFI as the youngest record, so the
   certain schedule leaves out the rows that need a youngest record other than a WFI */
static int pace_first_considered(const pace_t *s, int certain, int traps, int first) {
  int not_wfi = !s->after_wfi && !(certain && s->fresh);
  switch (first) {
  case CHOICE_LOAD: case CHOICE_WFI: return not_wfi;
  case CHOICE_EVENT: return traps;
  default: return s->after_wfi || s->fresh;
  }
}

static int pace_second_considered(int traps, int first, int second) {
  if (second == CHOICE_EVENT) return traps;
  return second == CHOICE_LOAD && (first == CHOICE_LOAD || first == CHOICE_LOAD_EVENT);
}

static int64_t pace_choice(pace_t *s, int64_t p, int choice, int replay) {
  return pace_add(s, p, choice == CHOICE_EVENT || choice == CHOICE_LOAD_EVENT,
                  choice == CHOICE_LOAD || choice == CHOICE_LOAD_EVENT, 0, replay);
}

/* Latest trailing cycle over the single records or the pairs, and the choice that gives it */
static int64_t pace_worst(const pace_t *s, int certain, int64_t p, int traps, int replay, int pairs,
                          int *worst_first, int *worst_second) {
  int64_t worst = PACE_NONE;
  for (int first = 0; first < CHOICE_COUNT; first++) {
    pace_t one = *s;
    int64_t t;
    if (!pace_first_considered(s, certain, traps, first)) continue;
    t = pace_choice(&one, p, first, replay);
    if (!pairs && t > worst) {
      worst = t;
      *worst_first = first;
      *worst_second = -1;
    }
    for (int second = 0; pairs && second < CHOICE_COUNT; second++) {
      pace_t two = one;
      if (!pace_second_considered(traps, first, second)) continue;
      t = pace_choice(&two, p, second, replay);
      if (t > worst) {
        worst = t;
        *worst_first = first;
        *worst_second = second;
      }
    }
  }
  return worst;
}

/* Fence for lead cycle p */
static int pace_fence(const pace_t *s, int certain, int64_t p, int traps, int replay) {
  int64_t cut = p + m.latency - 1;
  int first, second;
  if (pace_worst(s, certain, p, traps, replay, 1, &first, &second) <= cut) return PACE_OPEN;
  if (pace_worst(s, certain, p, traps, replay, 0, &first, &second) <= cut) return PACE_ONE;
  return PACE_CLOSED;
}

/* A record that is neither load-class nor an event record gives no later cycles than a load
   in its place, or than an event record behind an event record or a WFI. A load behind a
   store in the same cycle is outside the choices. */
static int pace_covered(const rec_t *r, int event, int load) {
  const pace_t *s = &m.pace[0];
  int traps = m.pace_traps[0];
  int choice = event ? (load ? CHOICE_LOAD_EVENT : CHOICE_EVENT)
                     : load || r->kind != KIND_WFI ? CHOICE_LOAD : CHOICE_WFI;
  if (m.pace_records == 0) {
    m.pace_first = choice;
    m.pace_first_store = r->kind == KIND_STORE;
    return pace_first_considered(s, 1, traps, choice);
  }
  if (load && m.pace_first_store) return 0;
  if (!event && !load)
    choice = m.pace_first == CHOICE_EVENT || m.pace_first == CHOICE_WFI ? CHOICE_EVENT
                                                                          : CHOICE_LOAD;
  return pace_second_considered(traps, m.pace_first, choice);
}

/* Takes a lead record into both schedules and returns its trailing cycle by the certain one */
static int64_t pace_record(const rec_t *r, int step2) {
  int trap = r->kind == KIND_TRAP && (r->trap_kind == TRAP_IRQ || r->trap_kind == TRAP_NMI);
  int allowed = m.pace_need[0] == PACE_OPEN ? 2 : m.pace_need[0] == PACE_ONE;
  int64_t cut = m.cycle + m.latency - 1;
  int64_t certain = PACE_NONE;
  if (!lockstep()) return PACE_NONE;
  for (int k = 1; k >= 0; k--) {
    pace_t *s = &m.pace[k];
    int event = trap || step2 || s->after_wfi;
    if (k == 0 && !pace_covered(r, event, load_class(r))) m.pace_outside = 1;
    /* STATUS.REPLAY is high from the resume, so a record of that cycle takes the replay gaps */
    certain = pace_add(s, m.cycle, event, load_class(r), r->kind == KIND_STORE,
                       m.pace_replay[k] || m.replay);
    s->after_wfi = r->kind == KIND_WFI;
    s->fresh = 0;
  }
  m.pace_records++;
  if (m.pace_records > allowed && certain > cut)
    trace("pace overrun by lead record %04x, schedule %lld, cut-off %lld", r->seq,
          (long long)certain, (long long)cut);

  /* The schedule must keep every record it let through within its cut-off */
  if (!m.pace_outside && m.pace_records <= allowed && certain > cut)
    error(REF_CAT_PORT, "pace schedule admitted lead record %04x with trailing cycle %lld past "
                        "its cut-off %lld", r->seq, (long long)certain, (long long)cut);
  return certain;
}

/* The synchronized inputs of this cycle decide whether a trap can reach the lead in the
   next one. A synchronized edge of nmi_in arrives two cycles after the edge at the pin. */
static void pace_cycle_end(void) {
  int64_t c = m.cycle;
  int edge = m.nmi_in_hist[(c - 2 + HIST) % HIST] && !m.nmi_in_hist[(c - 3 + HIST) % HIST];
  int nmi[2];
  uint32_t sync = m.irq_in_hist[(c - 2 + HIST) % HIST] & 0xFu;
  uint32_t werr1 = m.werr_hist[(c - 1 + HIST) % HIST], werr2 = m.werr_hist[(c - 2 + HIST) % HIST];
  int werr[2], replay[2], next_replay[2], halt;

  /* Pending NMIs. An edge in the cycle that takes the last one may be merged into it or not. */
  for (int k = 0; k < 2; k++) {
    int before = m.pace_nmi[k];
    nmi[k] = before > 0 || edge;
    m.pace_nmi[k] = before > m.pace_nmi_takes ? before - m.pace_nmi_takes : 0;
    if (edge && (k == 0 ? before == 0 : m.pace_nmi[k] == 0)) m.pace_nmi[k] = 1;
  }
  m.pace_nmi_takes = 0;

  /* Whether IRQ_STATUS.WERR is set in the first or second cycle after the B beat is open */
  werr[0] = (werr1 & werr2 & 0x4u) != 0;
  werr[1] = ((werr1 | m.irq_status_either) & 0x4u) != 0;

  /* STATUS.REPLAY falls two to four cycles after the end of the replay */
  replay[0] = m.pace_replay[0];
  replay[1] = m.pace_replay[1];
  next_replay[0] = m.replay || c + 1 <= m.replay_end_at + 1;
  next_replay[1] = m.replay || c + 1 <= m.replay_end_at + 3 ||
                   (m.halt_req[0] && m.halt.kind == HALT_ROLLBACK);
  halt = m.expect_halt.active || m.expect_safe.active || m.rollback_rising || m.resync_req ||
         c <= m.halt_fall_at + 1;

  m.pace_records = 0;
  m.pace_outside = 0;
  m.pace_replay[0] = next_replay[0];
  m.pace_replay[1] = next_replay[1];
  if (!lockstep() || m.halt_req[0]) {
    pace_restart(&m.pace[0]);
    pace_restart(&m.pace[1]);
  }
  m.pace_traps[0] = sync || werr[0] || nmi[0] || replay[0] || m.halt_req[0] || m.pace[0].after_wfi;
  m.pace_traps[1] = m.pace_traps[0] || werr[1] || nmi[1] || replay[1] || halt ||
                    m.pace[1].after_wfi || m.pace[1].fresh;
  for (int k = 0; k < 2; k++)
    m.pace_need[k] = lockstep() ? pace_fence(&m.pace[k], k == 0, c + 1, m.pace_traps[k],
                                             next_replay[k])
                                : PACE_OPEN;
  if (m.pace_need[0] != PACE_OPEN || m.pace_need[1] != PACE_OPEN)
    trace("pace fence %d/%d traps %d/%d replay %d/%d last %lld before %lld read %lld floor %lld "
          "write %lld wfi %d", m.pace_need[0], m.pace_need[1], m.pace_traps[0], m.pace_traps[1],
          next_replay[0], next_replay[1], (long long)m.pace[0].last, (long long)m.pace[0].before,
          (long long)m.pace[0].read, (long long)m.pace[0].floor, (long long)m.pace[0].write,
          m.pace[0].after_wfi);
}

/* The lead fence never admits more than the certain schedule allows */
static void pace_check_fence(void) {
  static const char *const names[CHOICE_COUNT] = {"load", "event", "load-class event", "WFI"};
  uint16_t limit = m.pace_need[0] == PACE_ONE ? (uint16_t)(m.lead_last_now + 1u) : m.lead_last_now;
  int first = 0, second = -1;
  int64_t worst;
  if (m.pace_need[0] == PACE_OPEN) return;
  if (m.fence_en[0] && seq_at_or_before(m.fence_seq[0], limit)) return;
  worst = pace_worst(&m.pace[0], 1, m.cycle, m.pace_traps[0], m.pace_replay[0],
                     m.pace_need[0] == PACE_ONE, &first, &second);
  error(REF_CAT_PORT, "lead fence %d/%04x admits more than the pace limit, expected at or before "
                      "%04x (lead_last %04x), %s%s%s trails in %lld past cut-off %lld",
        m.fence_en[0], m.fence_seq[0], limit, m.lead_last_now, names[first],
        second < 0 ? "" : " then ", second < 0 ? "" : names[second], (long long)worst,
        (long long)(m.cycle + m.latency - 1));
}

/* LEAD STALLS */
/* A fence at lead_last + 1 counts when the pace limit sets it. In a replay the logged event
   can give the same number, and which limit the design takes it from is open. */
static void stall_count(void) {
  uint16_t one_more = (uint16_t)(m.lead_last_now + 1u);
  event_t *ev = m.replay ? lead_replay_event() : NULL;
  uint16_t fence = 0;
  uint32_t lines = 0;
  int nmi = 0;
  if ((m.fence_en[0] && m.fence_seq[0] == m.lead_last_now) || (m.l_arvalid && !m.l_arready) ||
      (m.l_awvalid && !m.l_awready) || (m.l_wvalid && !m.l_wready)) {
    m.stall++;
    return;
  }
  if (!lockstep() || !m.fence_en[0] || m.fence_seq[0] != one_more) return;
  if (ev) delivery_expect(ev, 1, &fence, &lines, &nmi);
  if (m.pace_need[1] == PACE_OPEN || (!m.replay && m.cycle <= m.replay_end_at + 1) ||
      (ev && fence == one_more))
    m.stall_maybe++;
  else
    m.stall++;
}

/* RESET */
static void model_reset(void) {
  int expect_no_faults = m.expect_no_faults;
  int started = m.started;
  int errors[REF_CAT_COUNT];
  int total = m.total_errors;
  int64_t msg_head = m.msg_head, msg_tail = m.msg_tail;
  char (*saved)[256] = (char (*)[256])malloc(sizeof m.msg);
  int64_t keep[REF_N_COUNT];
  if (saved) memcpy(saved, m.msg, sizeof m.msg);
  memcpy(errors, m.errors, sizeof errors);
  keep[0] = m.verified;
  keep[1] = m.faults;
  keep[2] = m.rollbacks;
  keep[3] = m.resyncs;
  keep[4] = m.detect_max;
  keep[5] = m.rollback_max;
  keep[6] = m.slot1_only;
  keep[7] = m.mismatch_irq;
  keep[8] = m.halt_sb_full;
  keep[9] = m.halt_werr;
  keep[10] = m.wfi_nmi;
  keep[11] = m.wraps;
  keep[12] = m.loads;
  keep[13] = m.lead_count;
  keep[14] = m.trail_count;
  keep[15] = m.wfi_nmi_lead_asleep;
  keep[16] = m.wfi_nmi_trail_asleep;
  keep[17] = m.discarded;

  memset(&m, 0, sizeof m);
  memset(&now_obs, 0, sizeof now_obs);
  if (saved) {
    memcpy(m.msg, saved, sizeof m.msg);
    free(saved);
  }
  m.msg_head = msg_head;
  m.msg_tail = msg_tail;
  memcpy(m.errors, errors, sizeof errors);
  m.total_errors = total;
  m.expect_no_faults = expect_no_faults;
  m.started = started;
  m.verified = keep[0];
  m.faults = keep[1];
  m.rollbacks = keep[2];
  m.resyncs = keep[3];
  m.detect_max = keep[4];
  m.rollback_max = keep[5];
  m.slot1_only = keep[6];
  m.mismatch_irq = keep[7];
  m.halt_sb_full = keep[8];
  m.discarded = keep[17];
  m.halt_werr = keep[9];
  m.wfi_nmi = keep[10];
  m.wraps = keep[11];
  m.loads = keep[12];
  m.lead_count = keep[13];
  m.trail_count = keep[14];
  m.wfi_nmi_lead_asleep = keep[15];
  m.wfi_nmi_trail_asleep = keep[16];

  m.in_reset = 1;
  m.mode = MODE_ROLLBACK;
  m.ctrl_mode = MODE_ROLLBACK;
  m.latency = LAT_RESET;
  m.latency_reg = LAT_RESET;
  m.wr_timeout = 6;
  for (int s = 0; s < NUM_SRC; s++) {
    m.thresh[s] = 4;
    m.leak[s] = 0x400;
  }
  m.lead_next = 0;
  m.trail_next = 0;
  m.last_vseq = 0xFFFF;
  m.prev1_tmin = m.prev2_tmin = m.prev1_tmax = m.prev2_tmax = -1000;
  m.last_hold_cycle = -1000;
  m.nmi_edge_last = -1000;
  m.nmi_taken_last = -1000;
  m.rollback_fault_at = -1;
  m.last_werr_cycle = -1000;
  m.safe_cycle = -1;
  m.rb_last.fall = -1;
  m.rb_last.resumed = -1;
  for (int i = 0; i < 5; i++) m.irq_status_unsure_until[i] = -1;
  shadow_reset();
  snap_count = 0;
  stop_lo = stop_hi = -1;
  for (int i = 0; i < REG_HIST; i++) reg_hist_cycle[i] = -1;
  m.halt.rise = -1000;
  m.replay_end_at = -1000;
  m.idle_end_at = -1000;
  m.halt_fall_at = -1000;
  pace_restart(&m.pace[0]);
  pace_restart(&m.pace[1]);
}

/* LIFECYCLE */
void hlsc_ref_init(void) {
  const char *from = getenv("HLSC_REF_TRACE");
  trace_from = from ? atoll(from) : -1;
  memset(&m, 0, sizeof m);
  model_reset();
  for (uint32_t i = 0; i < sizeof ram; i++) ram[i] = pattern_byte(RAM_BASE + i);
  m.started = 1;
}

/* The interconnect keeps its memory over a reset, and a write in flight at the
   reset may or may not have reached it, so the testbench copies it back. */
void hlsc_ref_set_mem_word(int addr, int value) {
  uint32_t offset = ((uint32_t)addr - RAM_BASE) & 0xFFFCu;
  for (int lane = 0; lane < 4; lane++) ram[offset + lane] = (uint8_t)((uint32_t)value >> (8 * lane));
}

void hlsc_ref_expect_no_faults(int enable) { m.expect_no_faults = enable; }

void hlsc_ref_begin(int64_t cycle, int rst_n) {
  memset(&now_obs, 0, sizeof now_obs);
  if (!rst_n) {
    if (!m.in_reset) model_reset();
    m.cycle = cycle;
    m.in_reset = 1;
    return;
  }
  m.cycle = cycle;
  m.in_reset = 0;
  apply_config();
  m.lead_last_now = (uint16_t)(m.lead_next - 1u);
  m.trail_last_now = (uint16_t)(m.trail_next - 1u);
}

/* COMMIT PORTS */
void hlsc_ref_commit(int core, int slot, int pc, int npc, int insn, int rd_we, int rd, int rd_val,
                     int st_we, int st_addr, int st_data, int st_strb, int csr_we, int csr_addr,
                     int csr_val, int trap, int cause, int mtval, int mstatus) {
  (void)st_we;
  if (m.in_reset || core < 0 || core > 1 || slot < 0 || slot > 1) return;
  now_obs.commit_valid[core][slot] = 1;
  now_obs.commit[core][slot] =
      classify(slot, (uint32_t)pc, (uint32_t)npc, (uint32_t)insn, rd_we, (uint32_t)rd,
               (uint32_t)rd_val, (uint32_t)st_addr, (uint32_t)st_data, (uint32_t)st_strb, csr_we,
               (uint32_t)csr_addr, (uint32_t)csr_val, trap, (uint32_t)cause, (uint32_t)mtval,
               (uint32_t)mstatus);
}

static void set_obs(obs_t *o, int a, int b, int c, int d, int e, int f, int g, int h, int i,
                    uint64_t data) {
  o->valid = 1;
  o->a = a;
  o->b = b;
  o->c = c;
  o->d = d;
  o->e = e;
  o->f = f;
  o->g = g;
  o->h = h;
  o->i = i;
  o->data = data;
}

void hlsc_ref_s_ar(int core, int id, int addr, int len, int size) {
  set_obs(&now_obs.s_ar[core & 1], id, addr, len, size, 0, 0, 0, 0, 0, 0);
}

void hlsc_ref_s_ar_shown(int core, int id, int addr, int len, int size) {
  set_obs(&now_obs.s_ar_shown[core & 1], id, addr, len, size, 0, 0, 0, 0, 0, 0);
}

void hlsc_ref_s_r(int core, int id, int64_t data, int resp, int last) {
  set_obs(&now_obs.s_r[core & 1], id, resp, last, 0, 0, 0, 0, 0, 0, (uint64_t)data);
}

void hlsc_ref_s_aw(int core, int id, int addr, int len, int size) {
  set_obs(&now_obs.s_aw[core & 1], id, addr, len, size, 0, 0, 0, 0, 0, 0);
}

void hlsc_ref_s_w(int core, int64_t data, int strb, int last) {
  set_obs(&now_obs.s_w[core & 1], strb, last, 0, 0, 0, 0, 0, 0, 0, (uint64_t)data);
}

void hlsc_ref_s_b(int core, int id, int resp) {
  set_obs(&now_obs.s_b[core & 1], id, resp, 0, 0, 0, 0, 0, 0, 0, 0);
}

void hlsc_ref_s_levels(int core, int arvalid, int arready, int awvalid, int awready, int wvalid,
                       int wready, int rvalid, int bvalid) {
  if (core != 0) {
    m.t_rvalid = rvalid;
    m.t_arvalid = arvalid;
    m.t_arready = arready;
    m.t_write_shown = awvalid || wvalid;
    return;
  }
  m.l_arvalid = arvalid;
  m.l_arready = arready;
  m.l_awvalid = awvalid;
  m.l_awready = awready;
  m.l_wvalid = wvalid;
  m.l_wready = wready;
  m.l_rvalid = rvalid;
  m.l_bvalid = bvalid;
}

void hlsc_ref_m_ar(int id, int addr, int len, int size, int burst, int lock, int cache, int prot,
                   int qos) {
  set_obs(&now_obs.m_ar, id, addr, len, size, burst, lock, cache, prot, qos, 0);
}

void hlsc_ref_m_r(int id, int64_t data, int resp, int last) {
  set_obs(&now_obs.m_r, id, resp, last, 0, 0, 0, 0, 0, 0, (uint64_t)data);
}

void hlsc_ref_m_aw(int id, int addr, int len, int size, int burst, int lock, int cache, int prot,
                   int qos) {
  set_obs(&now_obs.m_aw, id, addr, len, size, burst, lock, cache, prot, qos, 0);
}

void hlsc_ref_m_w(int64_t data, int strb, int last) {
  set_obs(&now_obs.m_w, strb, last, 0, 0, 0, 0, 0, 0, 0, (uint64_t)data);
}

void hlsc_ref_m_b(int id, int resp) { set_obs(&now_obs.m_b, id, resp, 0, 0, 0, 0, 0, 0, 0, 0); }

/* In split mode a trailing read can wait on the master, and it is no lead read's offer */
void hlsc_ref_m_levels(int arvalid, int arid, int awvalid, int wvalid, int rready, int bready) {
  m.m_arvalid = arvalid && !(arid & 0x10);
  m.m_awvalid = awvalid;
  m.m_wvalid = wvalid;
  m.m_rready = rready;
  m.m_bready = bready;
}

void hlsc_ref_ctl(int core, int fence_en, int fence_seq, int halt_req, int halted, int sl_valid,
                  int sl_idx0, int sl_data0, int sl_idx1, int sl_data1, int irq, int nmi) {
  core &= 1;
  m.fence_en[core] = fence_en;
  m.fence_seq[core] = (uint16_t)fence_seq;
  m.halt_req[core] = halt_req;
  m.halted_in[core] = halted;
  m.sl_valid[core] = sl_valid & 3;
  m.sl_idx[core][0] = sl_idx0;
  m.sl_idx[core][1] = sl_idx1;
  m.sl_data[core][0] = (uint32_t)sl_data0;
  m.sl_data[core][1] = (uint32_t)sl_data1;
  m.core_irq[core] = (uint32_t)irq & 0x1Fu;
  m.core_nmi[core] = nmi;
}

void hlsc_ref_top(int safe_state, int fault_irq, int irq_in, int nmi_in) {
  m.safe_state = safe_state;
  m.fault_irq = fault_irq;
  m.irq_in = (uint32_t)irq_in & 0xFu;
  m.nmi_in = nmi_in;
}

/* RECORD ARRIVAL */
static void lead_record(rec_t r) {
  lead_t *l;
  event_t *replayed = lockstep() && m.replay ? lead_replay_event() : NULL;
  int64_t pace;
  r.seq = m.lead_next;
  r.cycle = m.cycle;
  trace("lead %04x slot %d kind %d pc %08x val %08x", r.seq, r.slot, r.kind, r.pc, r.val);
  if (m.lead_next == 0xFFFFu) m.wraps++;
  m.lead_next++;
  m.lead_count++;
  if (r.kind == KIND_TRAP && r.trap_kind == TRAP_NMI) m.lead_nmi_active = 1;
  else if (r.kind == KIND_MRET) m.lead_nmi_active = 0;
  if (!m.first_lead_pc_valid) {
    m.first_lead_pc = r.pc;
    m.first_lead_pc_valid = 1;
  }
  pace = pace_record(&r, replayed && r.seq == (uint16_t)(replayed->seq + 1u));

  if (!lockstep()) {
    if (r.kind == KIND_TRAP && r.trap_kind == TRAP_NMI) m.pace_nmi_takes++;
    if (r.kind == KIND_STORE) m.store_records++;
    shadow_apply(&r);
    m.last_vseq = r.seq;
    m.last_vseq_valid = 1;
    return;
  }

  /* Events the lead creates, outside a replay */
  if (m.replay) replay_record(&r);
  else if (!in_halt()) {
    int is_irq = r.kind == KIND_TRAP && r.trap_kind == TRAP_IRQ;
    int is_nmi = r.kind == KIND_TRAP && r.trap_kind == TRAP_NMI;
    if (is_irq) {
      uint32_t lines = 0;
      for (int line = 0; line < IRQ_LINES; line++)
        if ((r.val & 0x1Fu) == IRQ_CAUSE[line]) lines = 1u << line;
      event_log((uint16_t)(r.seq - 1u), EVT_IRQ, lines, 0);
    } else if (is_nmi) {
      event_log((uint16_t)(r.seq - 1u), EVT_NMI, 0, 0);
    } else if (m.lead_wfi_valid && r.seq == (uint16_t)(m.lead_wfi_seq + 1u)) {
      event_log(m.lead_wfi_seq, EVT_WAKE, m.wake_irq_or, m.wake_nmi_or && m.lead_wfi_nmi_active);
    }
  }
  if (r.kind == KIND_TRAP && r.trap_kind == TRAP_NMI) {
    if (m.trail_wfi_valid) {
      m.wfi_nmi_trail_asleep++;
      m.wfi_nmi++;
    }
    if (!m.replay_nmi_repeat) {
      m.pace_nmi_takes++;
      m.nmi_taken_last = m.cycle;
      if (m.nmi_latch > 0) m.nmi_latch--;
      if (m.nmi_latch > 0) m.nmi_latch_at = m.cycle;
    }
    m.lead_nmi_traps++;
  }
  m.replay_nmi_repeat = 0;
  if (r.kind == KIND_WFI) {
    m.lead_wfi_valid = 1;
    m.lead_wfi_seq = r.seq;
    m.lead_wfi_cycle = m.cycle;
    m.lead_irq_or = m.core_irq[0];
    m.lead_nmi_or = m.core_nmi[0];
    m.wake_irq_or = m.core_irq[0];
    m.wake_nmi_or = m.core_nmi[0];
    m.wake_read_seen = m.l_arvalid;
    m.lead_wfi_nmi_active = m.lead_nmi_active;
  } else {
    m.lead_wfi_valid = 0;
  }

  if (m.lead_tail - m.lead_head >= LEAD_RING) {
    error(REF_CAT_PORT, "lead record model overflow");
    return;
  }
  l = &m.lead[m.lead_tail % LEAD_RING];
  memset(l, 0, sizeof *l);
  l->rec = r;
  l->latency = m.latency;
  l->deadline = m.cycle + 1 + m.latency;
  m.lead_deadline[r.seq] = l->deadline;
  l->store_no = r.kind == KIND_STORE ? m.store_records++ : -1;
  l->load_no = load_class(&r) ? m.load_records++ : -1;
  l->pace = pace;
  l->hold_start = -1;
  l->room_at = -1;
  m.lead_tail++;
}

static void trail_record(rec_t r) {
  r.seq = m.trail_next;
  r.cycle = m.cycle;
  trace("trail %04x slot %d kind %d pc %08x val %08x", r.seq, r.slot, r.kind, r.pc, r.val);
  m.trail_next++;
  m.trail_count++;
  m.trail_cycle[r.seq] = m.cycle;
  if (!lockstep()) {
    m.trail_wfi_valid = 0;
    return;
  }
  if (r.kind == KIND_TRAP && r.trap_kind == TRAP_NMI && m.lead_wfi_valid) {
    m.wfi_nmi_lead_asleep++;
    m.wfi_nmi++;
  }
  m.trail_wfi_valid = r.kind == KIND_WFI;
  m.trail[r.seq].rec = r;
  m.trail[r.seq].valid = 1;
  for (int i = 0; i < m.evt_count; i++) {
    event_t *ev = &m.evt[i];
    if (ev->trail_done) continue;
    if (ev->seq == r.seq && ev->trail_u < 0) ev->trail_u = m.cycle;
    if ((uint16_t)(ev->seq + 1u) != r.seq) break;
    ev->trail_r = m.cycle;
    ev->trail_done = 1;
    m.events_delivered++;
    if (ev->at_flush) m.flush_wakes_trail++;
  }
}

/* SPLIT MODE */
/* Legal trailing accesses go to the master with ID bit 4 set and their answers come back. */
/* From the cycle after the safe state rises, a trailing write that completes is
   answered locally and dropped. Writes that completed earlier still go out. */
static void split_trail_port(int local_from_now) {
  obs_t *aw = &now_obs.s_aw[1];
  obs_t *w = &now_obs.s_w[1];
  sp_t entry;
  if (aw->valid) {
    memset(&entry, 0, sizeof entry);
    entry.id = aw->a;
    entry.addr = (uint32_t)aw->b;
    entry.len = aw->c;
    entry.size = aw->d;
    sp_push(m.sp.port_aw, &m.sp.port_aw_n, entry);
  }
  if (w->valid) {
    memset(&entry, 0, sizeof entry);
    entry.data = w->data;
    entry.strb = (uint32_t)w->a;
    entry.last = w->b;
    sp_push(m.sp.port_w, &m.sp.port_w_n, entry);
  }
  while (m.sp.port_aw_n > 0 && m.sp.port_w_n > m.sp.port_aw[0].len) {
    sp_t write = sp_pop(m.sp.port_aw, &m.sp.port_aw_n);
    sp_t beat = sp_pop(m.sp.port_w, &m.sp.port_w_n);
    uint32_t bytes = write.size <= 2 ? (1u << write.size) : 0;
    uint32_t lanes = bytes ? ((1u << bytes) - 1u) << (write.addr & 7u) : 0;
    for (int extra = 0; extra < write.len; extra++) (void)sp_pop(m.sp.port_w, &m.sp.port_w_n);
    write.legal = write.len == 0 && bytes != 0 && (write.addr & (bytes - 1u)) == 0 &&
                  beat.strb == lanes && beat.last;
    write.data = beat.data;
    write.strb = beat.strb;
    if (write.legal && !local_from_now) sp_push(m.sp.wr, &m.sp.wr_n, write);
    else if (write.legal) {
      m.sp.local_b++;
      m.sp.local_after_safe++;
    } else m.sp.local_b++;
  }
  if (now_obs.s_b[1].valid) {
    memset(&entry, 0, sizeof entry);
    entry.id = now_obs.s_b[1].a;
    entry.resp = now_obs.s_b[1].b;
    sp_push(m.sp.port_b, &m.sp.port_b_n, entry);
  }
}

static void split_master_ar(obs_t *o) {
  sp_t read;
  if (m.sp.rd_n == 0) {
    error(REF_CAT_PORT, "trailing read of %08x on the interconnect that the trailing core did not make",
          (uint32_t)o->b);
    return;
  }
  read = sp_pop(m.sp.rd, &m.sp.rd_n);
  m.sp.reads++;
  if ((o->a & 0xF) != read.id || (uint32_t)o->b != read.addr || o->c != 0 || o->d != read.size)
    error(REF_CAT_PORT, "trailing read sent as id %02x addr %08x len %d size %d, the core asked id %x addr %08x size %d",
          o->a, (uint32_t)o->b, o->c, o->d, read.id, read.addr, read.size);
}

static void split_master_aw(obs_t *o) {
  sp_t entry;
  memset(&entry, 0, sizeof entry);
  entry.trail = (o->a & 0x10) != 0;
  entry.id = o->a & 0xF;
  entry.addr = (uint32_t)o->b;
  entry.size = o->d;
  if (entry.trail) {
    sp_t write;
    if (m.sp.wr_n == 0) {
      error(REF_CAT_PORT, "trailing write to %08x on the interconnect that the trailing core did not make",
            entry.addr);
      return;
    }
    write = sp_pop(m.sp.wr, &m.sp.wr_n);
    m.sp.writes++;
    if (entry.id != write.id || entry.addr != write.addr || o->c != 0 || entry.size != write.size)
      error(REF_CAT_PORT, "trailing write sent as id %x addr %08x len %d size %d, the core wrote id %x addr %08x size %d",
            entry.id, entry.addr, o->c, entry.size, write.id, write.addr, write.size);
    entry.data = write.data;
    entry.strb = write.strb;
  } else {
    release_aw(o->a, (uint32_t)o->b, o->c, o->d, o->e, o->f, o->g, o->h, o->i);
  }
  sp_push(m.sp.m_wr, &m.sp.m_wr_n, entry);
}

/* W follows AW order on the master, so each beat belongs to the oldest write without one */
static void split_master_w(void) {
  while (m.sp.m_wbeat_n > 0 && m.sp.m_wr_wnext < m.sp.m_wr_n) {
    sp_t beat = sp_pop(m.sp.m_wbeat, &m.sp.m_wbeat_n);
    sp_t *entry = &m.sp.m_wr[m.sp.m_wr_wnext++];
    uint64_t mask = 0;
    if (!entry->trail) {
      release_w(beat.data, beat.strb, beat.last);
      continue;
    }
    for (int lane = 0; lane < 8; lane++)
      if (entry->strb & (1u << lane)) mask |= 0xFFull << (8 * lane);
    if (beat.strb != entry->strb || (beat.data & mask) != (entry->data & mask) || !beat.last)
      error(REF_CAT_PORT, "trailing W %016llx/%02x to %08x on the interconnect, the core wrote %016llx/%02x",
            (unsigned long long)beat.data, beat.strb, entry->addr,
            (unsigned long long)(entry->data & mask), entry->strb);
  }
}

/* The interconnect answers in write order, so applying each write at its response keeps the
   model's memory in the interconnect's order. */
static void split_master_b(int id, int resp) {
  int trail = (id & 0x10) != 0;
  int n;
  for (n = 0; n < m.sp.m_wr_n; n++)
    if (!m.sp.m_wr[n].answered && m.sp.m_wr[n].trail == trail) break;
  if (n >= m.sp.m_wr_n || n >= m.sp.m_wr_wnext) {
    error(REF_CAT_PORT, "%s write response on the interconnect with no write sent",
          trail ? "trailing" : "lead");
  } else {
    sp_t *entry = &m.sp.m_wr[n];
    entry->answered = 1;
    if (trail) {
      sp_t answer;
      if ((resp & 2) == 0 && in_ram(entry->addr))
        for (int lane = 0; lane < 8; lane++)
          if (entry->strb & (1u << lane))
            ram[(entry->addr & ~7u) - RAM_BASE + (uint32_t)lane] =
                (uint8_t)(entry->data >> (8 * lane));
      memset(&answer, 0, sizeof answer);
      answer.id = id & 0xF;
      answer.resp = resp;
      sp_push(m.sp.m_b, &m.sp.m_b_n, answer);
    }
  }
  if (!trail) release_b(id, resp);
  while (m.sp.m_wr_n > 0 && m.sp.m_wr[0].answered && m.sp.m_wr_wnext > 0) {
    (void)sp_pop(m.sp.m_wr, &m.sp.m_wr_n);
    m.sp.m_wr_wnext--;
  }
}

/* Answers passed back to the trailing core, matched once the master side of the cycle is in */
static void split_match(void) {
  while (m.sp.port_r_n > 0) {
    sp_t seen = sp_pop(m.sp.port_r, &m.sp.port_r_n);
    sp_t sent;
    if (m.sp.m_r_n == 0) {
      error(REF_CAT_READ, "trailing read answered %016llx resp %d before the interconnect answered it",
            (unsigned long long)seen.data, seen.resp);
      continue;
    }
    sent = sp_pop(m.sp.m_r, &m.sp.m_r_n);
    m.sp.read_answers++;
    if (seen.id != sent.id || seen.data != sent.data || seen.resp != sent.resp ||
        seen.last != sent.last)
      error(REF_CAT_READ, "trailing read got id %x %016llx resp %d, the interconnect gave id %x %016llx resp %d",
            seen.id, (unsigned long long)seen.data, seen.resp, sent.id,
            (unsigned long long)sent.data, sent.resp);
  }
  while (m.sp.port_b_n > 0) {
    sp_t seen = sp_pop(m.sp.port_b, &m.sp.port_b_n);
    if (m.sp.m_b_n > 0 && m.sp.m_b[0].id == seen.id) {
      sp_t sent = sp_pop(m.sp.m_b, &m.sp.m_b_n);
      m.sp.write_answers++;
      if (seen.resp != sent.resp)
        error(REF_CAT_PORT, "trailing write response %d, the interconnect gave %d", seen.resp,
              sent.resp);
    } else if (m.sp.local_b > 0 && seen.resp == 0) {
      int forwarded_open = m.sp.wr_n > 0 || m.sp.m_b_n > 0;
      for (int n = 0; n < m.sp.m_wr_n; n++)
        if (m.sp.m_wr[n].trail && !m.sp.m_wr[n].answered) forwarded_open = 1;
      if (m.safe && forwarded_open)
        error(REF_CAT_PORT, "local trailing write response in the safe state before the forwarded writes were answered");
      m.sp.local_b--;
    } else {
      error(REF_CAT_PORT, "trailing write response id %x resp %d matches no answer of the interconnect",
            seen.id, seen.resp);
    }
  }
}

/* Both cores see the synchronized lines unmasked */
static void split_check_lines(void) {
  for (int line = 0; line < 4; line++) {
    uint32_t level = (m.irq_in >> line) & 1u;
    int settled = 1;
    for (int back = 0; back <= 4; back++)
      if (((m.irq_in_hist[(m.cycle - back + HIST) % HIST] >> line) & 1) != level) settled = 0;
    if (settled && ((m.core_irq[0] >> line) & 1) != level)
      error(REF_CAT_IRQ, "lead line %d is %d in split mode, irq_in has been %d for 5 cycles", line,
            (m.core_irq[0] >> line) & 1, level);
  }
  if (m.core_irq[1] != m.core_irq[0])
    error(REF_CAT_IRQ, "split mode lines lead %02x trailing %02x", m.core_irq[0], m.core_irq[1]);
  if (m.core_irq[0] & m.core_irq[1]) m.sp.irq_cycles++;
}

/* WRITE CHANNEL ASSEMBLY OF A CORE PORT */
static void lead_write_channels(void) {
  obs_t *aw = &now_obs.s_aw[0];
  obs_t *w = &now_obs.s_w[0];
  if (aw->valid && m.s_aw_count < 16) {
    m.s_aw[m.s_aw_count].id = aw->a;
    m.s_aw[m.s_aw_count].addr = (uint32_t)aw->b;
    m.s_aw[m.s_aw_count].len = aw->c;
    m.s_aw[m.s_aw_count].size = aw->d;
    m.s_aw[m.s_aw_count].cycle = m.cycle;
    m.s_aw_count++;
  }
  if (w->valid && m.s_w_count < 64) {
    m.s_w[m.s_w_count].data = w->data;
    m.s_w[m.s_w_count].strb = (uint32_t)w->a;
    m.s_w[m.s_w_count].last = w->b;
    m.s_w[m.s_w_count].cycle = m.cycle;
    m.s_w_count++;
  }
  while (m.s_aw_count > 0 && m.s_w_count > m.s_aw[0].len) {
    int beats = m.s_aw[0].len + 1;
    int last = m.s_w[beats - 1].last;
    int legal_last = beats == 1 ? last : 1;
    lead_write_complete(m.s_aw[0].id, m.s_aw[0].addr, m.s_aw[0].len, m.s_aw[0].size,
                        m.s_w[0].data, m.s_w[0].strb, legal_last);
    memmove(&m.s_w[0], &m.s_w[beats], (size_t)(m.s_w_count - beats) * sizeof m.s_w[0]);
    m.s_w_count -= beats;
    memmove(&m.s_aw[0], &m.s_aw[1], (size_t)(m.s_aw_count - 1) * sizeof m.s_aw[0]);
    m.s_aw_count--;
  }
  if (now_obs.s_b[0].valid) {
    if (m.lead_b_count == 0) error(REF_CAT_PORT, "write response to the lead with no write complete");
    else {
      if (now_obs.s_b[0].a != m.lead_b_id[0] || now_obs.s_b[0].b != 0)
        error(REF_CAT_PORT, "lead write response id %d resp %d, expected id %d OKAY",
              now_obs.s_b[0].a, now_obs.s_b[0].b, m.lead_b_id[0]);
      memmove(&m.lead_b_id[0], &m.lead_b_id[1], (size_t)(m.lead_b_count - 1) * sizeof(int));
      memmove(&m.lead_b_due[0], &m.lead_b_due[1], (size_t)(m.lead_b_count - 1) * sizeof(int64_t));
      m.lead_b_count--;
    }
  }
}

static void trail_write_channels(void) {
  obs_t *aw = &now_obs.s_aw[1];
  obs_t *w = &now_obs.s_w[1];
  if (!lockstep()) {
    split_trail_port(m.safe && m.cycle > m.safe_cycle);
    return;
  }
  if (aw->valid && m.t_aw_count < 64) {
    m.t_aw_id[m.t_aw_count] = aw->a;
    m.t_aw_len[m.t_aw_count] = aw->c;
    m.t_aw_count++;
  }
  if (w->valid) m.t_w_beats++;
  while (m.t_aw_count > 0 && m.t_w_beats > m.t_aw_len[0]) {
    m.t_w_beats -= m.t_aw_len[0] + 1;
    if (m.t_b_count < 64) m.t_b_id[m.t_b_count++] = m.t_aw_id[0];
    memmove(&m.t_aw_id[0], &m.t_aw_id[1], (size_t)(m.t_aw_count - 1) * sizeof(int));
    memmove(&m.t_aw_len[0], &m.t_aw_len[1], (size_t)(m.t_aw_count - 1) * sizeof(int));
    m.t_aw_count--;
  }
  if (now_obs.s_b[1].valid) {
    if (m.t_b_count == 0) error(REF_CAT_PORT, "write response to the trailing core with no write");
    else {
      if (now_obs.s_b[1].a != m.t_b_id[0] || now_obs.s_b[1].b != 0)
        error(REF_CAT_PORT, "trailing write response id %d resp %d, expected id %d OKAY",
              now_obs.s_b[1].a, now_obs.s_b[1].b, m.t_b_id[0]);
      memmove(&m.t_b_id[0], &m.t_b_id[1], (size_t)(m.t_b_count - 1) * sizeof(int));
      m.t_b_count--;
    }
  }
}

/* A replayed read is matched in every cycle in which it is presented and side-effecting,
   so one that a region change makes side-effecting while it waits is matched from that
   cycle. A miss ends the replay there, so the lead fence is open from the next cycle. */
static void replay_match_presented(void) {
  obs_t *o = &now_obs.s_ar_shown[0];
  uint32_t addr = (uint32_t)o->b;
  retained_t *k;
  if (!o->valid || !m.replay || in_halt() || m.retained_next >= m.retained_count) return;
  if (o->c != 0 || !aligned(addr, o->d) || !region_hit(addr)) return;
  k = &m.retained[m.retained_next];
  if (k->addr == addr && k->size == o->d && k->len == o->c) return;
  trace("replayed read %08x presented, retained entry is %08x", addr, k->addr);
  replay_end(1, "side-effecting read does not match its retained entry");
}

static int se_response_owed(void) {
  for (int64_t n = m.msent_head; n < m.msent_tail; n++) {
    lread_t *r = &m.rd[m.msent[n % RD_RING] % RD_RING];
    if (r->se && !r->real_known) return 1;
  }
  return 0;
}

/* TIMING RULES OF THE LEAD PORT */
static void lead_port_rules(void) {
  lread_t *next;
  int open = lead_open_reads();

  /* A completed write is answered by the next cycle */
  if (m.lead_b_count > 0 && m.lead_b_due[0] <= m.cycle - 1 && !m.l_bvalid)
    error(REF_CAT_PORT, "lead write completed in cycle %lld still has no response",
          (long long)m.lead_b_due[0]);

  /* The write channels wait only on a full buffer or four waiting responses */
  if (((m.l_awvalid && !m.l_awready) || (m.l_wvalid && !m.l_wready)) &&
      sb_occupancy() < SB_ENTRIES - 8 && m.lead_b_count < 3)
    error(REF_CAT_PORT, "lead write held with %d entries in use and %d responses waiting",
          sb_occupancy(), m.lead_b_count);

  /* A read waits only for the open-read, orphan, load-queue and retained-entry limits.
     Retained entries are reused in order, and one dropped while its response is still to
     come stays taken until then, so a side-effecting read may wait for it. */
  if (m.l_arvalid && !m.l_arready && !m.resync_req && !m.safe && open < RD_OPEN_MAX &&
      open + lead_orphans() < RD_ORPHAN_MAX && !(m.s_aw_count == 0 && m.s_w_count > 0) &&
      (m.lq_tail - m.lq_head) < LQ_ENTRIES - 4 && lq_se_used() < SE_ENTRIES - 1 &&
      !(se_response_owed() && region_hit((uint32_t)now_obs.s_ar_shown[0].b)))
    error(REF_CAT_PORT, "lead read held with %d open, %d orphans and %lld load entries in use",
          open, lead_orphans(), (long long)(m.lq_tail - m.lq_head));

  next = next_to_send();
  /* No lead read is offered on the master from the rise of halt_req until it falls */
  if (lockstep() && m.halt_req[0] && m.m_arvalid && !m.m_ar_waiting)
    error(REF_CAT_PORT, "lead read offered on the interconnect in cycle %lld of a halt",
          (long long)(m.cycle - m.halt.rise));
  if (next && m.m_arvalid && next->first_valid < 0) {
    next->first_valid = m.cycle;
    if (next->se && se_store_waiting())
      error(REF_CAT_PORT, "side-effecting read of %08x sent with a side-effecting store in the buffer",
            next->addr);
  }

  /* An ordinary read goes out by the cycle after its acceptance or after the AR handshake
     of the read before, whichever is later. The specification gives no such bound for a
     side-effecting read, and in split mode a trailing read can take the master first. */
  if (next && !next->se && lockstep() && !m.halt_req[0] && next->first_valid < 0 &&
      m.cycle >= max64(next->accepted, m.lead_ar_sent_at) + 1)
    error(REF_CAT_PORT, "lead read of %08x accepted in cycle %lld not sent by cycle %lld",
          next->addr, (long long)next->accepted, (long long)m.cycle);

  /* RVALID rises in the cycle after the latest of the interconnect's beat, the second
     cycle after the send for a read with a merge snapshot, and the cycle the last beat of
     the read before was taken, and neither earlier nor later */
  if (m.rd_head < m.rd_tail) {
    lread_t *r = &m.rd[m.rd_head % RD_RING];
    while (r->done && m.rd_head < m.rd_tail) {
      m.rd_head++;
      r = &m.rd[m.rd_head % RD_RING];
    }
    if (m.rd_head < m.rd_tail && r->sent && !r->local && !r->from_retained && r->beats == 0) {
      int64_t due = r->known ? max64(r->known_at, m.lead_r_last_at) + 1 : -1;
      if (!r->se && r->first_valid >= 0) due = max64(due, r->first_valid + 3);
      if (r->known && m.cycle == due && !m.l_rvalid)
        error(REF_CAT_PORT, "lead read of %08x not answered in cycle %lld", r->addr,
              (long long)due);
      if (m.l_rvalid && (!r->known || m.cycle < due))
        error(REF_CAT_PORT, "lead read of %08x answered in cycle %lld, before its path allows",
              r->addr, (long long)m.cycle);
    }
  }

  /* Local answers in a rollback or safe-state halt start by h + 2 */
  if (halt_drops() && m.cycle == m.halt.rise + 2 && open > 0 && !m.l_rvalid)
    error(REF_CAT_PORT, "open lead reads not answered 2 cycles into the halt");

  /* A resync holds new lead reads */
  if (m.resync_req && !m.replay && !m.rollback_rising && !in_halt() && now_obs.s_ar[0].valid &&
      m.cycle >= m.resync_req_at + 2)
    error(REF_CAT_PORT, "lead read accepted while a resync drains");
}

static void start_resync_request(void) {
  if (!m.resync_req) m.resync_req_at = m.cycle;
  m.resync_req = 1;
}

/* END OF A CYCLE */
void hlsc_ref_end(int64_t cycle) {
  int rise, fall;
  int slot = (int)(cycle % HIST);
  if (m.in_reset) {
    apb_now.valid = 0;
    return;
  }
  m.cycle = cycle;
  if (apb_now.valid && apb_now.write)
    apb_access(1, apb_now.addr, apb_now.wdata, apb_now.strb, apb_now.rdata, apb_now.slverr);
  leak_tick();

  /* Inputs of this cycle */
  if (m.nmi_in != m.nmi_in_hist[(cycle - 1 + HIST) % HIST] || m.core_nmi[0] != m.prev_lead_nmi ||
      m.core_nmi[1] != m.prev_trail_nmi || m.core_irq[0] != m.lead_irq_hist[(cycle - 1 + HIST) % HIST])
    trace("nmi_in %d lead nmi %d irq %02x trail nmi %d irq %02x", m.nmi_in, m.core_nmi[0],
          m.core_irq[0], m.core_nmi[1], m.core_irq[1]);
  /* Lines seen since the WFI, up to the cycle before, must not drop */
  m.lead_kept = m.lead_wfi_valid && (m.lead_irq_or != 0 || m.lead_nmi_or);
  m.lead_kept_irq = m.lead_kept ? m.lead_irq_hist[(cycle - 1 + HIST) % HIST] : 0;
  m.lead_kept_nmi = m.lead_kept && m.prev_lead_nmi;
  m.prev_lead_nmi = m.core_nmi[0];
  m.prev_trail_nmi = m.core_nmi[1];
  if (m.nmi_in && !m.nmi_in_hist[(cycle - 1 + HIST) % HIST]) {
    m.nmi_edges++;
    m.nmi_edge_last = cycle;
    if (lockstep() && m.nmi_latch == 0) {
      m.nmi_latch = 1;
      m.nmi_latch_at = cycle;
    }
  }
  m.irq_in_hist[slot] = m.irq_in;
  m.nmi_in_hist[slot] = m.nmi_in;
  if (m.lead_wfi_valid) {
    m.lead_irq_or |= m.core_irq[0];
    m.lead_nmi_or |= m.core_nmi[0];
  }
  if (m.lead_wfi_valid && !m.wake_read_seen) {
    m.wake_irq_or |= m.core_irq[0];
    m.wake_nmi_or |= m.core_nmi[0];
    m.wake_read_seen = m.l_arvalid;
  }

  /* Safe state and halts */
  if (m.prev_safe && !m.safe_state) error(REF_CAT_OUTCOME, "safe_state fell before reset");
  if (m.halt_req[0] != m.prev_halt_req || m.safe_state != m.prev_safe || m.sl_valid[0])
    trace("halt_req %d/%d halted %d/%d safe %d sl %d fence %d/%04x %d/%04x", m.halt_req[0],
          m.halt_req[1], m.halted_in[0], m.halted_in[1], m.safe_state, m.sl_valid[0],
          m.fence_en[0], m.fence_seq[0], m.fence_en[1], m.fence_seq[1]);
  if (m.safe_state && !m.prev_safe) {
    if (!m.expect_safe.active || cycle < m.expect_safe.lo || cycle > m.expect_safe.hi)
      error(REF_CAT_OUTCOME, "safe_state rose with no fault predicted to set it");
    else if (cycle - m.expect_safe.reference > m.detect_max)
      m.detect_max = cycle - m.expect_safe.reference;
    m.safe_halt_by = m.expect_safe.active ? m.expect_safe.hi : cycle;
    m.expect_safe.active = 0;
    m.safe = 1;
    m.safe_at = cycle;
    m.safe_cycle = cycle;
    /* A resync can never run again, so a pending request is dropped with the others */
    m.resync_req = 0;
    m.irq_status |= 0x2u;
    m.irq_status_either &= ~0x2u;
    m.irq_status_unsure_until[1] = cycle + 2;
    stop_now();
    sb_discard_unverified();
    if (in_halt() && m.halt.kind != HALT_SAFE) {
      m.halt.kind = HALT_SAFE;
      halt_answer_reads();
    }
  }
  if (m.halt_req[0] != m.halt_req[1])
    error(REF_CAT_PORT, "halt requests differ (lead %d, trailing %d)", m.halt_req[0], m.halt_req[1]);
  rise = m.halt_req[0] && !m.prev_halt_req;
  fall = !m.halt_req[0] && m.prev_halt_req;
  if (rise) start_halt();
  if (m.safe && !m.halt_req[0] && (m.prev_halt_req || cycle > m.safe_halt_by))
    error(REF_CAT_OUTCOME, "halt request low in the safe state");
  if (m.safe && m.halt.kind == HALT_NONE && m.halt_req[0]) {
    m.halt.kind = HALT_SAFE;
    halt_answer_reads();
  }
  if (in_halt() && m.halt_req[0]) halt_cycle();
  if (fall) m.halt_fall_at = cycle;
  if (fall && in_halt()) {
    end_halt();
    /* The fences are set for the new state in the cycle the halt request falls */
    if (lockstep() && (!m.fence_en[1] || m.fence_seq[1] != (uint16_t)(m.lead_next - 1u)))
      error(REF_CAT_PORT, "trailing fence %d/%04x in the cycle the halt request fell, expected 1/%04x",
            m.fence_en[1], m.fence_seq[1], (uint16_t)(m.lead_next - 1u));
  }

  /* Fences, interrupt presentation and delivery, with the state before this cycle */
  if (!lockstep() && !in_halt() && !fall && !m.safe) split_check_lines();
  if (lockstep() && !in_halt() && !fall) {
    check_trailing_outputs();
    check_lead_outputs();
    if (!m.replay || lead_replay_event() == NULL) check_lead_fence();
    pace_check_fence();
  }

  /* In lockstep the halt masks the lead's lines and NMI from the cycle after the rise */
  if (lockstep() && m.halt_req[0] && m.prev_halt_req) {
    uint32_t held = 0xFu;
    for (int k = 0; k <= 4; k++) held &= m.irq_in_hist[(cycle - k + HIST) % HIST];
    if (held != 0) m.halt_masked_lines++;
    if (m.core_irq[0] || m.core_nmi[0]) {
      uint16_t fence;
      uint32_t lines = 0;
      int nmi = 0;
      event_t *ev = m.replay ? lead_replay_event() : NULL;
      /* Step 2 of a replaying lead's event is not masked and ends at the flush. The cycle
         its lines fall is not given, so they may last up to the first load cycle. */
      if (ev && (m.halt.load_start < 0 || m.cycle == m.halt.load_start))
        delivery_expect(ev, 1, &fence, &lines, &nmi);
      if (m.core_irq[0] != lines || m.core_nmi[0] != nmi)
        error(REF_CAT_IRQ, "lead lines %02x NMI %d in a halt, expected masked", m.core_irq[0],
              m.core_nmi[0]);
    }
  }
  if (!m.halt_req[0]) stall_count();
  if (m.fault_irq != ((m.irq_status & m.irq_enable) != 0) &&
      m.fault_irq != m.prev_fault_irq_expected) {
    int unsure = 0;
    for (int bit = 0; bit < 5; bit++)
      if ((m.irq_enable >> bit & 1) &&
          (m.irq_status_unsure_until[bit] >= cycle - 1 || (m.irq_status_either >> bit & 1)))
        unsure = 1;
    if (!unsure && cycle > 2)
      error(REF_CAT_REG, "fault_irq %d, IRQ_STATUS %02x and IRQ_ENABLE %02x", m.fault_irq,
            m.irq_status, m.irq_enable);
  }

  m.prev_fault_irq_expected = (m.irq_status & m.irq_enable) != 0;

  /* Commit ports */
  for (int s = 0; s < 2; s++)
    if (now_obs.commit_valid[0][s]) lead_record(now_obs.commit[0][s]);
  for (int s = 0; s < 2; s++)
    if (now_obs.commit_valid[1][s]) trail_record(now_obs.commit[1][s]);

  /* STATUS.REPLAY stays high for at least a cycle after the record that ends the replay */
  for (int i = 0; i < m.evt_count; i++)
    if (m.evt[i].trail_e == cycle)
      m.evt[i].trail_e_add = m.replay || m.replay_end_at == cycle ? 3 : 2;

  /* A replay that an event alone holds for 64 cycles ends, counting the cycles of step 2.
     A cycle counts only when every read accepted up to the cycle before belongs to a
     load-class record retired two or more cycles before, and no lead read waits for room:
     ARREADY low for any reason but a W beat of an earlier cycle still without its AW. Any
     other cycle ends the run. */
  if (m.replay && !in_halt()) {
    event_t *held = lead_replay_event();
    int w_ahead = m.s_aw_count == 0 && m.s_w_count > 0;
    int read_wait = m.l_arvalid && !m.l_arready && !w_ahead;
    if (held && !now_obs.commit_valid[0][0] && !read_wait &&
        m.rd_tail - m.replay_reads_base <= m.loads_hist[1] - m.replay_loads_base)
      m.replay_idle++;
    else
      m.replay_idle = 0;
    if (m.replay_idle >= 64) {
      uint32_t lines;
      int nmi;
      delivery_expect(held, 1, &m.idle_end_fence, &lines, &nmi);
      m.idle_end_at = m.cycle;
      replay_end(1, "lead held 64 cycles by an event");
    }
  } else {
    m.replay_idle = 0;
  }
  m.loads_hist[1] = m.loads_hist[0];
  m.loads_hist[0] = m.load_records;

  /* Core-side ports. A beat that was valid before a halt rose cannot change, so the
     start of each beat is kept. */
  for (int c = 0; c < 2; c++) {
    int valid = c == 0 ? m.l_rvalid : m.t_rvalid;
    if (!valid) m.r_run_from[c] = -1;
    else if (!m.r_waiting[c]) m.r_run_from[c] = cycle;
    m.r_waiting[c] = valid && !now_obs.s_r[c].valid;
  }
  replay_match_presented();
  lead_port_rules();
  if (now_obs.s_r[0].valid)
    lead_read_beat(now_obs.s_r[0].a, now_obs.s_r[0].data, now_obs.s_r[0].b, now_obs.s_r[0].c);
  if (now_obs.s_ar[0].valid)
    lead_read_accept(now_obs.s_ar[0].a, (uint32_t)now_obs.s_ar[0].b, now_obs.s_ar[0].c,
                     now_obs.s_ar[0].d);
  lead_write_channels();
  trail_port_rules();
  if (now_obs.s_r[1].valid)
    trail_read_beat(now_obs.s_r[1].a, now_obs.s_r[1].data, now_obs.s_r[1].b, now_obs.s_r[1].c);
  if (now_obs.s_ar[1].valid)
    trail_read_accept(now_obs.s_ar[1].a, (uint32_t)now_obs.s_ar[1].b, now_obs.s_ar[1].c,
                      now_obs.s_ar[1].d);
  trail_write_channels();

  /* Interconnect */
  release_check_valid();
  if (now_obs.m_ar.valid) {
    obs_t *o = &now_obs.m_ar;
    if (o->a & 0x10) {
      if (lockstep()) error(REF_CAT_PORT, "trailing read on the interconnect in lockstep");
      else split_master_ar(o);
    } else {
      lead_read_sent(o->a, (uint32_t)o->b, o->c, o->d, o->e, o->f, o->g, o->h, o->i);
    }
  }
  if (!lockstep() && now_obs.m_r.valid && (now_obs.m_r.b & 2))
    m.sp.read_errors[(now_obs.m_r.a >> 4) & 1]++;
  if (!lockstep() && now_obs.m_b.valid && (now_obs.m_b.b & 2))
    m.sp.write_errors[(now_obs.m_b.a >> 4) & 1]++;
  if (now_obs.m_r.valid && !(now_obs.m_r.a & 0x10))
    lead_read_response(now_obs.m_r.a, now_obs.m_r.data, now_obs.m_r.b, now_obs.m_r.c);
  if (now_obs.m_r.valid && (now_obs.m_r.a & 0x10) && !lockstep()) {
    sp_t beat;
    memset(&beat, 0, sizeof beat);
    beat.id = now_obs.m_r.a & 0xF;
    beat.data = now_obs.m_r.data;
    beat.resp = now_obs.m_r.b;
    beat.last = now_obs.m_r.c;
    sp_push(m.sp.m_r, &m.sp.m_r_n, beat);
  }
  if (!lockstep()) {
    if (now_obs.m_aw.valid) split_master_aw(&now_obs.m_aw);
    if (now_obs.m_w.valid) {
      sp_t beat;
      memset(&beat, 0, sizeof beat);
      beat.data = now_obs.m_w.data;
      beat.strb = (uint32_t)now_obs.m_w.a;
      beat.last = now_obs.m_w.b;
      sp_push(m.sp.m_wbeat, &m.sp.m_wbeat_n, beat);
    }
    split_master_w();
    if (now_obs.m_b.valid) split_master_b(now_obs.m_b.a, now_obs.m_b.b);
    split_match();
  } else if (now_obs.m_aw.valid) {
    obs_t *o = &now_obs.m_aw;
    if (o->a & 0x10) {
      if (lockstep()) error(REF_CAT_PORT, "trailing write on the interconnect in lockstep");
    } else {
      release_aw(o->a, (uint32_t)o->b, o->c, o->d, o->e, o->f, o->g, o->h, o->i);
    }
  }
  if (lockstep() && now_obs.m_w.valid)
    release_w(now_obs.m_w.data, (uint32_t)now_obs.m_w.a, now_obs.m_w.b);
  if (lockstep() && now_obs.m_b.valid && !(now_obs.m_b.a & 0x10))
    release_b(now_obs.m_b.a, now_obs.m_b.b);
  if (lockstep() && (!m.m_rready || !m.m_bready))
    error(REF_CAT_PORT, "interconnect RREADY %d BREADY %d in lockstep", m.m_rready, m.m_bready);
  sb_advance_head();
  m.m_ar_waiting = m.m_arvalid && !now_obs.m_ar.valid;

  /* Trailing load addresses once the entries are filled */
  for (int64_t n = m.trd_head; n < m.trd_tail; n++) trail_check_address(&m.trd[n % RD_RING]);

  /* Outcomes */
  evaluate();

  /* Rollback phases and the room rule of the lead fence */
  if (halt_drops() && m.halt_req[0] && m.halt.both_halted < 0 &&
      (now_obs.s_r[0].valid || now_obs.s_r[1].valid))
    m.halt.last_answer = cycle;
  if (m.rb_last.fall >= 0 && m.rb_last.resumed < 0 && cycle > m.rb_last.fall &&
      !m.halted_in[0] && !m.halted_in[1])
    m.rb_last.resumed = cycle;
  m.room_free_hist[slot] = sb_occupancy() < SB_ENTRIES;
  m.room_short_prev = m.room_short;
  m.room_short = (int64_t)(SB_ENTRIES - sb_occupancy()) < m.store_records - m.sb_tail + 8;

  /* Windows that ran out */
  if (m.expect_halt.active && cycle > m.expect_halt.hi && !m.halt_req[0]) {
    error(REF_CAT_OUTCOME, "%s fault predicted for cycle %lld, no halt request by cycle %lld",
          SRC_NAME[m.expect_halt.src], (long long)m.expect_halt.lo, (long long)m.expect_halt.hi);
    m.expect_halt.active = 0;
  }
  if (m.expect_safe.active && cycle > m.expect_safe.hi) {
    error(REF_CAT_OUTCOME, "%s fault predicted for cycle %lld, safe_state not set by cycle %lld",
          SRC_NAME[m.expect_safe.src], (long long)m.expect_safe.lo, (long long)m.expect_safe.hi);
    m.expect_safe.active = 0;
  }

  pace_cycle_end();

  /* History */
  m.werr_hist[slot] = m.irq_status;
  m.evt_count_hist[slot] = m.evt_count;
  m.lead_irq_hist[slot] = m.core_irq[0];
  m.prev_halt_req = m.halt_req[0];
  m.prev_safe = m.safe_state;
  m.t_write_shown_prev = m.t_write_shown;
  reg_push_history();
  if (apb_now.valid && !apb_now.write)
    apb_access(0, apb_now.addr, apb_now.wdata, apb_now.strb, apb_now.rdata, apb_now.slverr);
  apb_now.valid = 0;
}

/* RESULTS */
const char *hlsc_ref_message(void) {
  static char text[256];
  if (m.msg_head >= m.msg_tail) return "";
  strcpy(text, m.msg[m.msg_head % MSG_RING]);
  m.msg_head++;
  return text;
}

int hlsc_ref_errors(int category) {
  if (category < 0 || category >= REF_CAT_COUNT) return m.total_errors;
  return m.errors[category];
}

int64_t hlsc_ref_count(int what) {
  switch (what) {
  case REF_N_LEAD_RECORDS: return m.lead_count;
  case REF_N_TRAIL_RECORDS: return m.trail_count;
  case REF_N_VERIFIED: return m.verified;
  case REF_N_FAULTS: return m.faults;
  case REF_N_RELEASED: return m.released;
  case REF_N_ANSWERED: return m.answered;
  case REF_N_LEAD_READS: return m.lead_reads;
  case REF_N_TRAIL_READS: return m.trail_reads;
  case REF_N_ROLLBACKS: return m.rollbacks;
  case REF_N_RESYNCS: return m.resyncs;
  case REF_N_SAFE: return m.safe;
  case REF_N_DETECT_MAX: return m.detect_max;
  case REF_N_ROLLBACK_MAX: return m.rollback_max;
  case REF_N_EVENTS: return m.events_logged;
  case REF_N_EVENTS_DELIVERED: return m.events_delivered;
  case REF_N_SE_READS: return m.se_reads;
  case REF_N_REPLAYED_READS: return m.replayed_reads;
  case REF_N_WERR: return m.werr_count;
  case REF_N_FIRST_FAULT_SRC: return m.ff_valid ? m.ff_src : -1;
  case REF_N_FIRST_FAULT_SEQ: return m.ff_seq;
  case REF_N_FIRST_FAULT_SLOT: return m.ff_slot;
  case REF_N_FIRST_FAULT_DIFF: return m.ff_diff;
  case REF_N_LOADS: return m.loads;
  case REF_N_LATENCY: return m.latency;
  case REF_N_MODE: return m.mode;
  case REF_N_REPLAY_FAULTS: return m.replay_faults;
  case REF_N_STALL: return m.stall;
  case REF_N_WRAPS: return m.wraps;
  case REF_N_MISMATCH_IRQ: return m.mismatch_irq;
  case REF_N_HALT_SB_FULL: return m.halt_sb_full;
  case REF_N_HALT_WERR: return m.halt_werr;
  case REF_N_SLOT1_ONLY: return m.slot1_only;
  case REF_N_WFI_NMI: return m.wfi_nmi;
  case REF_N_LAST_FAULT_SRC: return m.faults ? m.last_fault_src : -1;
  case REF_N_LAST_FAULT_MODE: return m.last_fault_mode;
  case REF_N_MAX_LAG: return m.max_lag;
  case REF_N_HALT_MASKED_LINES: return m.halt_masked_lines;
  case REF_N_NMI_EDGES: return m.nmi_edges;
  case REF_N_FLUSH_WAKES: return m.flush_wakes;
  case REF_N_FLUSH_WAKES_LEAD: return m.flush_wakes_lead;
  case REF_N_FLUSH_WAKES_TRAIL: return m.flush_wakes_trail;
  case REF_N_SB_USED: return sb_occupancy();
  case REF_N_SPLIT_READS: return m.sp.reads;
  case REF_N_SPLIT_READ_ANSWERS: return m.sp.read_answers;
  case REF_N_SPLIT_WRITES: return m.sp.writes;
  case REF_N_SPLIT_WRITE_ANSWERS: return m.sp.write_answers;
  case REF_N_SPLIT_IRQ: return m.sp.irq_cycles;
  case REF_N_WFI_NMI_LEAD_ASLEEP: return m.wfi_nmi_lead_asleep;
  case REF_N_WFI_NMI_TRAIL_ASLEEP: return m.wfi_nmi_trail_asleep;
  case REF_N_SB_ROOM_SHORT: return m.room_short;
  case REF_N_SAFE_CYCLE: return m.safe_cycle;
  case REF_N_RB_FAULT: return m.rb_last.fault;
  case REF_N_RB_RISE: return m.rb_last.rise;
  case REF_N_RB_HALTED: return m.rb_last.halted;
  case REF_N_RB_ANSWERED: return m.rb_last.answered;
  case REF_N_RB_LOAD: return m.rb_last.load;
  case REF_N_RB_FALL: return m.rb_last.fall;
  case REF_N_RB_RESUMED: return m.rb_last.resumed;
  case REF_N_RB_SB_USED: return m.rb_last.sb_used;
  case REF_N_RB_ROOM_SHORT: return m.rb_last.room_short;
  case REF_N_RB_EVENTS: return m.rb_last.events;
  case REF_N_RB_LEAD_READS: return m.rb_last.lead_reads;
  case REF_N_RB_TRAIL_READS: return m.rb_last.trail_reads;
  case REF_N_SPLIT_WRITES_WAITING: return m.sp.wr_n;
  case REF_N_SPLIT_LOCAL_AFTER_SAFE: return m.sp.local_after_safe;
  case REF_N_HALT_SE_READS_BEFORE2: return m.halt_reads[0][0];
  case REF_N_HALT_SE_READS_BEFORE1: return m.halt_reads[0][1];
  case REF_N_HALT_SE_READS_AT: return m.halt_reads[0][2];
  case REF_N_HALT_READS_BEFORE2: return m.halt_reads[1][0];
  case REF_N_HALT_READS_BEFORE1: return m.halt_reads[1][1];
  case REF_N_HALT_READS_AT: return m.halt_reads[1][2];
  case REF_N_DISCARDED: return m.discarded;
  case REF_N_EVENT_PAIRS: return m.event_pairs;
  case REF_N_TRAIL_LAST_DEADLINE:
    return m.trail_count > 0 ? m.lead_deadline[(uint16_t)(m.trail_next - 1u)] : -1;
  case REF_N_LAST_FAULT_AT: return m.last_fault_at;
  case REF_N_LAST_CTRL_AT: return m.last_ctrl_at;
  case REF_N_SPLIT_RERR_LEAD: return m.sp.read_errors[0];
  case REF_N_SPLIT_RERR_TRAIL: return m.sp.read_errors[1];
  case REF_N_SPLIT_BERR_LEAD: return m.sp.write_errors[0];
  case REF_N_SPLIT_BERR_TRAIL: return m.sp.write_errors[1];
  default: return 0;
  }
}

int hlsc_ref_shadow(int index) { return (int)shadow_get(index); }

int64_t hlsc_ref_lead_deadline(int seq) { return m.lead_deadline[(uint16_t)seq]; }

int hlsc_ref_mem_word(int addr) {
  uint32_t offset = ((uint32_t)addr - RAM_BASE) & 0xFFFCu;
  return (int)((uint32_t)ram[offset] | (uint32_t)ram[offset + 1] << 8 |
               (uint32_t)ram[offset + 2] << 16 | (uint32_t)ram[offset + 3] << 24);
}

/* Nothing in flight: every verified store answered, no read open */
int hlsc_ref_idle(void) {
  for (int64_t s = m.sb_head; s < m.sb_tail; s++) {
    store_t *st = &m.sb[s % SB_RING];
    if (st->verified && !st->answered && !st->discarded && !st->bad) return 0;
  }
  return lead_open_reads() == 0 && m.msent_head == m.msent_tail;
}

/* Deadline of a lead record still waiting for its outcome, -1 when none */
int64_t hlsc_ref_deadline(int seq) {
  for (int64_t n = m.lead_head; n < m.lead_tail; n++)
    if (m.lead[n % LEAD_RING].rec.seq == (uint16_t)seq) return m.lead[n % LEAD_RING].deadline;
  return -1;
}

void hlsc_ref_final(void) {
  for (int64_t s = m.sb_head; s < m.sb_tail; s++) {
    store_t *st = &m.sb[s % SB_RING];
    if (st->verified && !st->answered && !st->discarded && !st->bad &&
        !(stop_lo >= 0 && st->verified_at >= stop_lo - 1)) {
      error(REF_CAT_STREAM, "verified store %04x to %08x never released and answered", st->seq,
            st->addr);
      break;
    }
  }
}
