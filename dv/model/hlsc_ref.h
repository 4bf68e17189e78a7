#ifndef HLSC_REF_H
#define HLSC_REF_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* CHECK CATEGORIES */
enum hlsc_ref_category {
  REF_CAT_OUTCOME,   /* verified or fault, and when */
  REF_CAT_GATE,      /* no store leaves before its pair matches */
  REF_CAT_IRQ,       /* interrupts taken at one number, delivery and presentation */
  REF_CAT_STATE,     /* state loaded and state after a load */
  REF_CAT_STREAM,    /* released stores not lost, duplicated or reordered */
  REF_CAT_READ,      /* read data given to either core */
  REF_CAT_PORT,      /* other port rules */
  REF_CAT_REG,       /* register values and PSLVERR */
  REF_CAT_COUNT
};

/* LIFECYCLE */
void hlsc_ref_init(void);
void hlsc_ref_begin(int64_t cycle, int rst_n);
void hlsc_ref_end(int64_t cycle);
void hlsc_ref_expect_no_faults(int enable);

/* COMMIT PORTS, core 0 lead and 1 trailing */
void hlsc_ref_commit(int core, int slot, int pc, int npc, int insn, int rd_we, int rd,
                     int rd_val, int st_we, int st_addr, int st_data, int st_strb, int csr_we,
                     int csr_addr, int csr_val, int trap, int cause, int mtval, int mstatus);

/* CORE-SIDE AXI HANDSHAKES */
void hlsc_ref_s_ar(int core, int id, int addr, int len, int size);
void hlsc_ref_s_ar_shown(int core, int id, int addr, int len, int size); /* ARVALID high */
void hlsc_ref_s_r(int core, int id, int64_t data, int resp, int last);
void hlsc_ref_s_aw(int core, int id, int addr, int len, int size);
void hlsc_ref_s_w(int core, int64_t data, int strb, int last);
void hlsc_ref_s_b(int core, int id, int resp);
void hlsc_ref_s_levels(int core, int arvalid, int arready, int awvalid, int awready, int wvalid,
                       int wready, int rvalid, int bvalid);

/* INTERCONNECT HANDSHAKES */
void hlsc_ref_m_ar(int id, int addr, int len, int size, int burst, int lock, int cache, int prot,
                   int qos);
void hlsc_ref_m_r(int id, int64_t data, int resp, int last);
void hlsc_ref_m_aw(int id, int addr, int len, int size, int burst, int lock, int cache, int prot,
                   int qos);
void hlsc_ref_m_w(int64_t data, int strb, int last);
void hlsc_ref_m_b(int id, int resp);
void hlsc_ref_m_levels(int arvalid, int arid, int awvalid, int wvalid, int rready, int bready);

/* CONTROL OUTPUTS AND INPUTS OF ONE CORE */
void hlsc_ref_ctl(int core, int fence_en, int fence_seq, int halt_req, int halted, int sl_valid,
                  int sl_idx0, int sl_data0, int sl_idx1, int sl_data1, int irq, int nmi);
void hlsc_ref_top(int safe_state, int fault_irq, int irq_in, int nmi_in);

/* APB, once per completed access phase */
void hlsc_ref_apb(int write, int addr, int wdata, int strb, int rdata, int slverr);

/* RESULTS */
const char *hlsc_ref_message(void);
int hlsc_ref_errors(int category);
int64_t hlsc_ref_count(int what);
int hlsc_ref_shadow(int index);
int64_t hlsc_ref_lead_deadline(int seq); /* compare deadline of the last lead record numbered seq */
int hlsc_ref_mem_word(int addr);
void hlsc_ref_set_mem_word(int addr, int value);
int hlsc_ref_idle(void);
int64_t hlsc_ref_deadline(int seq);
void hlsc_ref_final(void);

/* Counters read by hlsc_ref_count */
enum hlsc_ref_counter {
  REF_N_LEAD_RECORDS,
  REF_N_TRAIL_RECORDS,
  REF_N_VERIFIED,
  REF_N_FAULTS,
  REF_N_RELEASED,
  REF_N_ANSWERED,
  REF_N_LEAD_READS,
  REF_N_TRAIL_READS,
  REF_N_ROLLBACKS,
  REF_N_RESYNCS,
  REF_N_SAFE,
  REF_N_DETECT_MAX,       /* largest fault-to-effect figure, cycles after the deadline */
  REF_N_ROLLBACK_MAX,     /* largest fault-to-resume figure */
  REF_N_EVENTS,
  REF_N_EVENTS_DELIVERED,
  REF_N_SE_READS,         /* side-effecting reads sent to the interconnect */
  REF_N_REPLAYED_READS,   /* reads answered from a retained entry */
  REF_N_WERR,
  REF_N_FIRST_FAULT_SRC,  /* -1 when none */
  REF_N_FIRST_FAULT_SEQ,
  REF_N_FIRST_FAULT_SLOT,
  REF_N_FIRST_FAULT_DIFF,
  REF_N_LOADS,            /* state loads seen */
  REF_N_LATENCY,          /* active latency */
  REF_N_MODE,             /* active mode */
  REF_N_REPLAY_FAULTS,
  REF_N_STALL,            /* lead stall cycles by the port definition */
  REF_N_WRAPS,            /* lead sequence numbers that passed 0xFFFF to 0 */
  REF_N_MISMATCH_IRQ,     /* compare faults with an interrupt pending at the lead */
  REF_N_HALT_SB_FULL,     /* rollbacks whose fault met the lead fence closed for store-buffer room */
  REF_N_HALT_WERR,        /* such rollbacks with a released-write error from 8 cycles before
                             the fault to the end of the halt */
  REF_N_SLOT1_ONLY,       /* faults on slot 1 with slot 0 verified in the same cycle */
  REF_N_WFI_NMI,          /* NMI trap of one core while the other sleeps in WFI */
  REF_N_LAST_FAULT_SRC,   /* source of the most recent fault, -1 when none */
  REF_N_LAST_FAULT_MODE,  /* mode in force at that fault */
  REF_N_MAX_LAG,          /* largest trailing lag behind the lead record, in cycles */
  REF_N_SB_USED,          /* store-buffer entries in use */
  REF_N_SPLIT_READS,      /* trailing reads sent to the interconnect in split mode */
  REF_N_SPLIT_READ_ANSWERS,
  REF_N_SPLIT_WRITES,     /* trailing writes sent to the interconnect in split mode */
  REF_N_SPLIT_WRITE_ANSWERS,
  REF_N_SPLIT_IRQ,        /* split-mode cycles with a line high at both cores */
  REF_N_WFI_NMI_LEAD_ASLEEP,  /* trailing NMI trap while the lead sleeps in WFI */
  REF_N_WFI_NMI_TRAIL_ASLEEP, /* lead NMI trap while the trailing core sleeps in WFI */
  REF_N_SB_ROOM_SHORT,    /* free entries fewer than the unwritten retired stores plus 8 */
  REF_N_SAFE_CYCLE,       /* cycle safe_state rose, -1 when it has not */
  REF_N_RB_FAULT,         /* last completed rollback: fault cycle and phase cycles */
  REF_N_RB_RISE,
  REF_N_RB_HALTED,
  REF_N_RB_ANSWERED,      /* last read answered locally before both halted, -1 when none */
  REF_N_RB_LOAD,
  REF_N_RB_FALL,
  REF_N_RB_RESUMED,       /* both halted inputs low again, -1 until then */
  REF_N_RB_SB_USED,       /* store-buffer entries in use at its fault */
  REF_N_RB_ROOM_SHORT,    /* lead fence closed for store-buffer room at its fault */
  REF_N_RB_EVENTS,        /* events in the log at its fault */
  REF_N_RB_LEAD_READS,    /* lead reads open at its fault */
  REF_N_RB_TRAIL_READS,   /* trailing reads open at its fault */
  REF_N_TRAIL_LAST_DEADLINE, /* deadline of the lead record paired with the last trailing one */
  REF_N_LAST_FAULT_AT,    /* cycle in which the most recent fault reached the fault manager */
  REF_N_LAST_CTRL_AT,     /* access cycle of the most recent CTRL write */
  REF_N_SPLIT_RERR_LEAD,  /* error read responses on the interconnect in split mode, by source */
  REF_N_SPLIT_RERR_TRAIL,
  REF_N_SPLIT_BERR_LEAD,  /* error write responses on the interconnect in split mode, by source */
  REF_N_SPLIT_BERR_TRAIL,
  REF_N_SPLIT_WRITES_WAITING,   /* trailing writes complete at the port, not yet on the master */
  REF_N_SPLIT_LOCAL_AFTER_SAFE, /* legal trailing writes answered locally after the safe state */
  REF_N_HALT_SE_READS_BEFORE2,  /* side-effecting lead reads accepted two cycles before a rollback halt */
  REF_N_HALT_SE_READS_BEFORE1,
  REF_N_HALT_SE_READS_AT,       /* and in its first cycle */
  REF_N_HALT_READS_BEFORE2,     /* the same for ordinary lead reads */
  REF_N_HALT_READS_BEFORE1,
  REF_N_HALT_READS_AT,
  REF_N_DISCARDED,              /* lead records dropped unverified by rollbacks */
  REF_N_EVENT_PAIRS,            /* lead cycles that logged two events */
  REF_N_HALT_MASKED_LINES,      /* lockstep halt cycles with a line held high at irq_in */
  REF_N_NMI_EDGES,              /* rising edges of nmi_in */
  REF_N_FLUSH_WAKES,            /* wake events logged at a rollback flush */
  REF_N_FLUSH_WAKES_LEAD,       /* of those, taken by the replaying lead */
  REF_N_FLUSH_WAKES_TRAIL,      /* of those, taken by the trailing core */
  REF_N_COUNT
};

#ifdef __cplusplus
}
#endif

#endif
