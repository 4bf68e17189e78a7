const
  NPROG  : 5;              -- main program positions 0 .. NPROG-1
  NHND   : 1;              -- interrupt handler positions NPROG .. NPROG+NHND-1
  NPOS   : NPROG + NHND;
  NREC   : NPROG + NHND + 1;   -- records of one pass, trap record included
  SBCAP  : 2;              -- store buffer entries
  LQCAP  : 2;              -- load queue entries
  SECAP  : 2;              -- retained side-effecting read log
  INFCAP : 3;              -- reads in flight to the interconnect
  CHCAP  : 3;              -- lead data-port requests in flight
  EVCAP  : 1;              -- interrupt event log
  MAXF   : 2;              -- injected transient faults per run
  RESYNC : true;           -- a resync request may arrive at any time
  VBAD   : 9;              -- value carried by a corrupted record

type
  pos_t  : 0 .. NPOS;
  pc_t   : 0 .. NPROG;
  hpc_t  : 0 .. NHND;
  seq_t  : 0 .. NREC;
  lim_t  : 0 .. NREC + 2;
  val_t  : 0 .. 15;
  op_t   : enum { OP_OTHER, OP_ST_MEM, OP_ST_DEV, OP_LD_MEM, OP_LD_DEV, OP_WFI };
  kind_t : enum { K_OTHER, K_STORE, K_LOAD, K_WFI, K_TRAP };
  addr_t : enum { A_MEM, A_DEV };
  cst_t  : enum { C_RUN, C_SLEEP, C_HALTED };
  rcv_t  : enum { R_RUN, R_DRAIN, R_HALT };
  stage_t: enum { D_IDLE, D_LINE, D_OPEN };
  sbst_t : enum { S_HELD, S_VERIF, S_SENT, S_ACKED };
  lqi_t  : 0 .. LQCAP;     -- LQCAP means none
  sei_t  : 0 .. SECAP;     -- SECAP means none
  cnt_t  : 0 .. 3;

  arch_t : record          -- architectural state of a core, and the shadow
    pc    : pc_t;
    hpc   : hpc_t;
    inh   : boolean;       -- in the interrupt handler
    taken : boolean;       -- the one interrupt of the run has been taken
    seq   : seq_t;         -- number of the next record
  end;

  core_t : record
    a     : arch_t;
    st    : cst_t;
    rwait : boolean;       -- read sent, no answer yet
    rdv   : boolean;       -- read answered, load not yet retired
    rdata : val_t;
  end;

  rec_t : record
    kind : kind_t;
    pos  : pos_t;          -- position, or the interrupted position of a trap
    val  : val_t;
    seq  : seq_t;
    bad  : boolean;        -- injected fault, checker only
  end;

  req_t : record           -- lead data-port request
    isw  : boolean;
    addr : addr_t;
    data : val_t;
    pos  : pos_t;          -- checker only
    gseq : seq_t;          -- checker only, record number of a store
    need : cnt_t;          -- checker only, device stores older than a read
  end;

  sbe_t : record
    addr : addr_t;
    data : val_t;
    st   : sbst_t;
    pos  : pos_t;
    gseq : seq_t;
  end;

  lqe_t : record
    addr   : addr_t;
    filled : boolean;
    data   : val_t;
    sei    : sei_t;
    pos    : pos_t;
  end;

  see_t : record
    sent   : boolean;
    filled : boolean;
    data   : val_t;
    lqi    : lqi_t;
    pos    : pos_t;
    need   : cnt_t;
  end;

  inf_t : record
    se    : boolean;
    idx   : 0 .. LQCAP;    -- load queue entry (ordinary) or log entry (side-effecting)
    stale : boolean;
    resp  : boolean;
    data  : val_t;
    snapv : boolean;
    snap  : val_t;
    pos   : pos_t;
    need  : cnt_t;
  end;

var
  -- cores
  lead   : core_t;
  trail  : core_t;
  faults : 0 .. MAXF;

  -- lead data port
  lreq   : array [0 .. CHCAP-1] of req_t;
  lreq_n : 0 .. CHCAP;
  lp     : lqi_t;          -- load queue entry of the open lead read

  -- trace, shim and compare
  l_next : seq_t;
  t_next : seq_t;
  shim   : array [0 .. NREC-1] of rec_t;
  shim_n : 0 .. NREC;
  tbuf   : array [0 .. NREC-1] of rec_t;
  tbuf_n : 0 .. NREC;
  vseq   : seq_t;
  cp     : arch_t;

  -- store buffer
  sb     : array [0 .. SBCAP-1] of sbe_t;
  sb_n   : 0 .. SBCAP;

  -- load queue, retained side-effecting reads, reads in flight
  lq     : array [0 .. LQCAP-1] of lqe_t;
  lq_n   : 0 .. LQCAP;
  lq_tp  : 0 .. LQCAP;     -- next entry the trailing core reads
  se     : array [0 .. SECAP-1] of see_t;
  se_n   : 0 .. SECAP;
  se_ret : 0 .. SECAP;     -- entries retained by the last rollback
  se_rp  : 0 .. SECAP;     -- retained entries consumed by the replay
  inf    : array [0 .. INFCAP-1] of inf_t;
  inf_n  : 0 .. INFCAP;

  -- interrupts
  irq_fired : boolean;
  irq_pend  : boolean;     -- presented latch of the lead
  ev     : array [0 .. EVCAP-1] of seq_t;   -- number of the trap record, one past the event
  ev_n   : 0 .. EVCAP;
  ev_td  : 0 .. EVCAP;     -- delivered to the trailing core
  td_st  : stage_t;
  ev_ld  : 0 .. EVCAP;     -- delivered to the lead during a replay
  ld_st  : stage_t;

  -- recovery
  rcv    : rcv_t;
  hres   : boolean;        -- the halt belongs to a resync
  replay : boolean;
  rp_lim : seq_t;          -- replay ends once the lead retires a record at or past this number
  rs_req : boolean;
  rs_done: boolean;
  lf_lim : lim_t;          -- frozen lead fence of a resync drain
  lf_frz : boolean;
  l_rdo  : 0 .. 1;         -- lead reads accepted whose record has not retired

  -- memory and device
  mem_a  : val_t;
  dev_w  : cnt_t;          -- device stores applied
  dev_n  : cnt_t;          -- device reads served
  m_nw   : cnt_t;          -- stores applied, in program order
  gh_dr  : array [pos_t] of boolean;   -- device read issued for this position
  gh_dv  : array [pos_t] of val_t;     -- value the device gave for it


-- PROGRAM

function prog(p : pos_t) : op_t;
begin
  switch p
    case 0: return OP_ST_DEV;
    case 1: return OP_ST_MEM;
    case 2: return OP_LD_MEM;
    case 3: return OP_LD_DEV;
    case 4: return OP_WFI;
    case 5: return OP_LD_DEV;            -- handler: read-to-clear status
  else
    return OP_OTHER;
  endswitch;
end;

function st_data(p : pos_t) : val_t;
begin
  if prog(p) = OP_ST_DEV then return 1; else return 2; endif;
end;

function st_ord(p : pos_t) : cnt_t;
var n : cnt_t;
begin
  n := 0;
  for i : pos_t do
    if i < p & (prog(i) = OP_ST_MEM | prog(i) = OP_ST_DEV) then n := n + 1; endif;
  endfor;
  return n;
end;

function nstores() : cnt_t;
begin
  return st_ord(NPOS);
end;

-- value an ordinary read at position p must return
function golden_mem(p : pos_t) : val_t;
var v : val_t;
begin
  v := 0;
  for i : pos_t do
    if i < p & i < NPROG & prog(i) = OP_ST_MEM then v := st_data(i); endif;
  endfor;
  return v;
end;

-- device stores older than a read issued in state a
function dev_need(a : arch_t) : cnt_t;
var n : cnt_t;
begin
  n := 0;
  for i : pos_t do
    if i < a.pc & prog(i) = OP_ST_DEV then n := n + 1; endif;
  endfor;
  return n;
end;

function cur_pos(a : arch_t) : pos_t;
begin
  if a.inh then return NPROG + a.hpc; else return a.pc; endif;
end;

function rec_eq(l : rec_t; t : rec_t) : boolean;
begin
  return l.kind = t.kind & l.pos = t.pos & l.val = t.val & l.seq = t.seq;
end;

function at_end(a : arch_t) : boolean;
begin
  return !a.inh & a.pc = NPROG;
end;

function kind_of(o : op_t) : kind_t;
begin
  switch o
    case OP_ST_MEM, OP_ST_DEV: return K_STORE;
    case OP_LD_MEM, OP_LD_DEV: return K_LOAD;
    case OP_WFI: return K_WFI;
  else
    return K_OTHER;
  endswitch;
end;

function addr_of(o : op_t) : addr_t;
begin
  if o = OP_ST_DEV | o = OP_LD_DEV then return A_DEV; else return A_MEM; endif;
end;

-- architectural effect of one record, used by both cores and by the shadow
procedure step(var a : arch_t; r : rec_t);
begin
  if r.kind = K_TRAP then
    a.inh := true;
    a.hpc := 0;
    a.taken := true;
  elsif a.inh then
    if a.hpc + 1 = NHND then
      a.inh := false;
      a.hpc := 0;
    else
      a.hpc := a.hpc + 1;
    endif;
  else
    a.pc := a.pc + 1;
  endif;
  a.seq := a.seq + 1;
end;


-- FENCES

function lead_limit() : lim_t;
begin
  if rcv = R_HALT then return l_next; endif;
  if rcv = R_DRAIN & lf_frz then return lf_lim; endif;
  if replay & ev_ld < ev_n then
    if ld_st = D_OPEN then return ev[ev_ld] + 1; else return ev[ev_ld]; endif;
  endif;
  return NREC + 2;
end;

function trail_limit() : lim_t;
var lim : lim_t;
begin
  if rcv = R_HALT then return t_next; endif;
  lim := l_next;
  if ev_td < ev_n then
    if td_st = D_OPEN then
      if ev[ev_td] + 1 < lim then lim := ev[ev_td] + 1; endif;
    else
      if ev[ev_td] < lim then lim := ev[ev_td]; endif;
    endif;
  endif;
  return lim;
end;

-- live interrupt line as the lead sees it
function lead_line() : boolean;
begin
  if replay then return ld_st != D_IDLE; endif;
  return irq_pend & ev_n < EVCAP;
end;


-- QUEUE HELPERS

procedure lreq_pop();
begin
  for i : 0 .. CHCAP-1 do
    if i + 1 < CHCAP then lreq[i] := lreq[i+1]; endif;
  endfor;
  undefine lreq[CHCAP-1];
  lreq_n := lreq_n - 1;
end;

procedure shim_pop();
begin
  for i : 0 .. NREC-1 do
    if i + 1 < NREC then shim[i] := shim[i+1]; endif;
  endfor;
  undefine shim[NREC-1];
  shim_n := shim_n - 1;
end;

procedure tbuf_pop();
begin
  for i : 0 .. NREC-1 do
    if i + 1 < NREC then tbuf[i] := tbuf[i+1]; endif;
  endfor;
  undefine tbuf[NREC-1];
  tbuf_n := tbuf_n - 1;
end;

procedure sb_pop();
begin
  for i : 0 .. SBCAP-1 do
    if i + 1 < SBCAP then sb[i] := sb[i+1]; endif;
  endfor;
  undefine sb[SBCAP-1];
  sb_n := sb_n - 1;
end;

procedure inf_pop();
begin
  for i : 0 .. INFCAP-1 do
    if i + 1 < INFCAP then inf[i] := inf[i+1]; endif;
  endfor;
  undefine inf[INFCAP-1];
  inf_n := inf_n - 1;
end;

-- free the oldest load queue entry and its log entry
procedure lq_pop();
var s : sei_t;
begin
  assert lq_n > 0 "verified load without a load queue entry";
  assert lq_tp > 0 "load verified before the trailing core read it";
  s := lq[0].sei;
  for i : 0 .. LQCAP-1 do
    if i + 1 < LQCAP then lq[i] := lq[i+1]; endif;
  endfor;
  undefine lq[LQCAP-1];
  lq_n := lq_n - 1;
  lq_tp := lq_tp - 1;
  if lp != LQCAP then
    assert lp > 0 "open lead read freed";
    lp := lp - 1;
  endif;
  for i : 0 .. LQCAP-1 do
    if i < lq_n & lq[i].sei != SECAP & s != SECAP then
      lq[i].sei := lq[i].sei - 1;
    endif;
  endfor;
  for i : 0 .. INFCAP-1 do
    if i < inf_n & !inf[i].se & !inf[i].stale then
      assert inf[i].idx > 0 "read in flight for a freed entry";
      inf[i].idx := inf[i].idx - 1;
    endif;
  endfor;
  for i : 0 .. SECAP-1 do
    if i < se_n & se[i].lqi != LQCAP & i != s then
      assert se[i].lqi > 0 "log entry linked to a freed entry";
      se[i].lqi := se[i].lqi - 1;
    endif;
  endfor;
  if s != SECAP then
    assert s = 0 "log entry freed out of order";
    for i : 0 .. SECAP-1 do
    if i + 1 < SECAP then se[i] := se[i+1]; endif;
  endfor;
    undefine se[SECAP-1];
    se_n := se_n - 1;
    if se_ret > 0 then se_ret := se_ret - 1; endif;
    if se_rp > 0 then se_rp := se_rp - 1; endif;
    for i : 0 .. INFCAP-1 do
      if i < inf_n & inf[i].se & !inf[i].stale then
        assert inf[i].idx > 0 "device read in flight for a freed log entry";
        inf[i].idx := inf[i].idx - 1;
      endif;
    endfor;
  endif;
end;

procedure inf_push(s : boolean; idx : 0 .. LQCAP; sv : boolean; sn : val_t; p : pos_t; nd : cnt_t);
begin
  assert inf_n < INFCAP "read tracker overflow";
  inf[inf_n].se := s;
  inf[inf_n].idx := idx;
  inf[inf_n].stale := false;
  inf[inf_n].resp := false;
  undefine inf[inf_n].data;
  inf[inf_n].snapv := sv;
  if sv then inf[inf_n].snap := sn; else undefine inf[inf_n].snap; endif;
  inf[inf_n].pos := p;
  inf[inf_n].need := nd;
  inf_n := inf_n + 1;
end;

-- answer the open lead read with a filled entry
procedure answer_lead(v : val_t);
begin
  if !lead.rwait then error "read data for a lead that waits for none"; endif;
  lead.rwait := false;
  lead.rdv := true;
  lead.rdata := v;
  lp := LQCAP;
end;

procedure fill_lq(i : lqi_t; v : val_t);
begin
  if i >= lq_n then error "read data for a load queue entry that does not exist"; endif;
  if lq[i].filled then error "load queue entry written twice"; endif;
  lq[i].filled := true;
  lq[i].data := v;
  if lp = i then answer_lead(v); endif;
end;

-- end of a replay, early or normal
procedure end_replay(early : boolean);
begin
  if early then error "replay fault on a transient fault"; endif;
  -- drop retained log entries the lead did not consume
  if se_rp < se_ret then
    for i : 0 .. SECAP-1 do
      if i >= se_rp & i < se_n then undefine se[i]; endif;
    endfor;
    for i : 0 .. INFCAP-1 do
      if i < inf_n & inf[i].se & !inf[i].stale & inf[i].idx >= se_rp then
        inf[i].stale := true;
        inf[i].idx := 0;
      endif;
    endfor;
    se_n := se_rp;
  endif;
  se_ret := 0;
  se_rp := 0;
  for i : 0 .. EVCAP-1 do
    if i >= ev_ld & i < ev_n then undefine ev[i]; endif;
  endfor;
  ev_n := ev_ld;
  if ev_td > ev_n then ev_td := ev_n; endif;
  ev_ld := 0;
  ld_st := D_IDLE;
  replay := false;
  undefine rp_lim;
end;


-- LEAD CORE

-- checks of the replay at every lead retirement
procedure lead_retired(r : rec_t);
begin
  if !replay then return; endif;
  if ev_ld < ev_n & r.seq = ev[ev_ld] then
    if r.kind != K_TRAP then end_replay(true); return; endif;
    ev_ld := ev_ld + 1;
    ld_st := D_IDLE;
  endif;
  if r.kind = K_WFI & !(ev_ld < ev_n & ev[ev_ld] = r.seq + 1) then
    -- a WFI at the lead's last number before the halt has no event, and the
    -- lead sleeps until its live lines are unmasked
    if r.seq + 1 = rp_lim then end_replay(false); else end_replay(true); endif;
    return;
  endif;
  if r.seq + 1 >= rp_lim & se_rp = se_ret & ev_ld = ev_n then end_replay(false); endif;
end;

procedure lead_push(r : rec_t);
begin
  assert shim_n < NREC "shim overflow";
  assert r.seq = l_next "lead record out of order";
  shim[shim_n] := r;
  shim_n := shim_n + 1;
  l_next := l_next + 1;
end;

procedure trail_push(r : rec_t);
begin
  assert tbuf_n < NREC "trailing buffer overflow";
  assert r.seq = t_next "trailing record out of order";
  tbuf[tbuf_n] := r;
  tbuf_n := tbuf_n + 1;
  t_next := t_next + 1;
end;

ruleset f : boolean do

  rule "lead retires"
    lead.st = C_RUN & !lead.rwait & !at_end(lead.a) & lead.a.seq < lead_limit()
    & !(lead_line() & !lead.a.taken & !lead.a.inh & replay)
    & (!f | faults < MAXF)
    & (kind_of(prog(cur_pos(lead.a))) != K_LOAD | lead.rdv)
  ==>
  var r : rec_t;
      o : op_t;
  begin
    o := prog(cur_pos(lead.a));
    r.kind := kind_of(o);
    r.pos := cur_pos(lead.a);
    r.seq := lead.a.seq;
    r.bad := f;
    r.val := 0;
    if r.kind = K_STORE then
      r.val := st_data(r.pos);
      if f then r.val := VBAD; endif;
      assert lreq_n < CHCAP "lead store queue overflow";
      lreq[lreq_n].isw := true;
      lreq[lreq_n].addr := addr_of(o);
      lreq[lreq_n].data := r.val;
      lreq[lreq_n].pos := r.pos;
      lreq[lreq_n].gseq := r.seq;
      undefine lreq[lreq_n].need;
      lreq_n := lreq_n + 1;
    elsif r.kind = K_LOAD then
      r.val := lead.rdata;
      if f then r.val := VBAD; endif;
      lead.rdv := false;
      undefine lead.rdata;
      l_rdo := 0;
    elsif f then
      r.val := VBAD;
    endif;
    if f then faults := faults + 1; endif;
    step(lead.a, r);
    if r.kind = K_WFI then lead.st := C_SLEEP; endif;
    lead_push(r);
    if rcv = R_DRAIN & !lf_frz & l_rdo = 0 then
      lf_frz := true;
      lf_lim := l_next;
    endif;
    lead_retired(r);
  endrule;

endruleset;

rule "lead takes interrupt"
  (lead.st = C_RUN & !lead.rwait & !lead.rdv & !at_end(lead.a) | lead.st = C_SLEEP)
  & lead_line() & !lead.a.taken & !lead.a.inh & lead.a.seq < lead_limit()
==>
var r : rec_t;
begin
  r.kind := K_TRAP;
  r.pos := lead.a.pc;
  r.val := 0;
  r.seq := lead.a.seq;
  r.bad := false;
  step(lead.a, r);
  lead.st := C_RUN;
  lead_push(r);
  if !replay then
    -- trace_in clears the presented latch and logs the event
    irq_pend := false;
    assert ev_n < EVCAP "event log overflow";
    ev[ev_n] := r.seq;
    ev_n := ev_n + 1;
  endif;
  lead_retired(r);
endrule;

rule "lead sends read"
  lead.st = C_RUN & !lead.rwait & !lead.rdv & !at_end(lead.a)
  & kind_of(prog(cur_pos(lead.a))) = K_LOAD & lead.a.seq < lead_limit()
  & !(lead_line() & !lead.a.taken & !lead.a.inh & replay)
  & lreq_n < CHCAP
==>
begin
  lreq[lreq_n].isw := false;
  lreq[lreq_n].addr := addr_of(prog(cur_pos(lead.a)));
  lreq[lreq_n].data := 0;
  lreq[lreq_n].pos := cur_pos(lead.a);
  undefine lreq[lreq_n].gseq;
  lreq[lreq_n].need := dev_need(lead.a);
  lreq_n := lreq_n + 1;
  lead.rwait := true;
endrule;

rule "lead halts"
  rcv = R_HALT & lead.st != C_HALTED & !lead.rwait
  & forall i : 0 .. CHCAP-1 do i >= lreq_n | !lreq[i].isw endforall
==>
begin
  lead.st := C_HALTED;
  lead.rdv := false;
  undefine lead.rdata;
endrule;


-- TRAILING CORE

rule "trailing retires"
  trail.st = C_RUN & !trail.rwait & !at_end(trail.a) & trail.a.seq < trail_limit()
  & td_st = D_IDLE
  & (kind_of(prog(cur_pos(trail.a))) != K_LOAD | trail.rdv)
==>
var r : rec_t;
    o : op_t;
begin
  o := prog(cur_pos(trail.a));
  r.kind := kind_of(o);
  r.pos := cur_pos(trail.a);
  r.seq := trail.a.seq;
  r.bad := false;
  r.val := 0;
  if r.kind = K_STORE then
    r.val := st_data(r.pos);
  elsif r.kind = K_LOAD then
    r.val := trail.rdata;
    trail.rdv := false;
    undefine trail.rdata;
  endif;
  step(trail.a, r);
  if r.kind = K_WFI then trail.st := C_SLEEP; endif;
  trail_push(r);
endrule;

-- a delivered line is taken at the first boundary
rule "trailing takes interrupt"
  (trail.st = C_RUN | trail.st = C_SLEEP) & td_st != D_IDLE & !trail.rwait & !trail.rdv
  & !trail.a.taken & !trail.a.inh & trail.a.seq < trail_limit()
==>
var r : rec_t;
begin
  r.kind := K_TRAP;
  r.pos := trail.a.pc;
  r.val := 0;
  r.seq := trail.a.seq;
  r.bad := false;
  assert ev_td < ev_n & r.seq = ev[ev_td] "trailing core takes the interrupt off its event";
  step(trail.a, r);
  trail.st := C_RUN;
  trail_push(r);
  td_st := D_IDLE;
  ev_td := ev_td + 1;
endrule;

rule "trailing sends read"
  trail.st = C_RUN & !trail.rwait & !trail.rdv & !at_end(trail.a)
  & kind_of(prog(cur_pos(trail.a))) = K_LOAD & trail.a.seq < trail_limit() & td_st = D_IDLE
==>
begin
  trail.rwait := true;
endrule;

rule "trailing read served"
  trail.rwait & rcv != R_HALT & lq_tp < lq_n & lq[lq_tp].filled
==>
begin
  if lq[lq_tp].addr != addr_of(prog(cur_pos(trail.a))) then
    error "load-address fault on a transient fault";
  endif;
  assert lq[lq_tp].pos = cur_pos(trail.a) "trailing read served from another read's entry";
  trail.rwait := false;
  trail.rdv := true;
  trail.rdata := lq[lq_tp].data;
  lq_tp := lq_tp + 1;
endrule;

rule "trailing halts"
  rcv = R_HALT & trail.st != C_HALTED & !trail.rwait
==>
begin
  trail.st := C_HALTED;
  trail.rdv := false;
  undefine trail.rdata;
endrule;


-- INTERRUPT SOURCE AND DELIVERY

rule "interrupt line rises"
  !irq_fired
==>
begin
  irq_fired := true;
  irq_pend := true;
endrule;

rule "delivery to trailing: line"
  rcv != R_HALT & ev_td < ev_n & td_st = D_IDLE & t_next = ev[ev_td]
==>
begin
  td_st := D_LINE;
endrule;

rule "delivery to trailing: fence opens"
  td_st = D_LINE
==>
begin
  td_st := D_OPEN;
endrule;

rule "delivery to lead: line"
  replay & rcv = R_RUN & ev_ld < ev_n & ld_st = D_IDLE & l_next = ev[ev_ld]
==>
begin
  ld_st := D_LINE;
endrule;

rule "delivery to lead: fence opens"
  ld_st = D_LINE
==>
begin
  ld_st := D_OPEN;
endrule;


-- LEAD PORT

rule "lead port takes write"
  lreq_n > 0 & lreq[0].isw & (rcv = R_HALT & !hres | sb_n < SBCAP)
==>
begin
  if rcv = R_HALT & !hres then
    -- dropped: its store is never verified
    assert lreq[0].gseq >= vseq "write of a verified store dropped";
  else
    sb[sb_n].addr := lreq[0].addr;
    sb[sb_n].data := lreq[0].data;
    sb[sb_n].st := S_HELD;
    sb[sb_n].pos := lreq[0].pos;
    sb[sb_n].gseq := lreq[0].gseq;
    sb_n := sb_n + 1;
  endif;
  lreq_pop();
endrule;

rule "lead port takes read"
  lreq_n > 0 & !lreq[0].isw & rcv != R_DRAIN
  & (rcv = R_HALT
     | lq_n < LQCAP & (lreq[0].addr = A_MEM & inf_n < INFCAP
                       | lreq[0].addr = A_DEV & (replay & se_rp < se_ret | se_n < SECAP)))
==>
var i : lqi_t;
    sv : boolean;
    sn : val_t;
begin
  if lp != LQCAP then error "second lead read while one is open"; endif;
  if rcv = R_HALT then
    -- answered locally, never sent
    lp := LQCAP;
    answer_lead(0);
  else
    i := lq_n;
    lq[i].addr := lreq[0].addr;
    lq[i].filled := false;
    undefine lq[i].data;
    lq[i].pos := lreq[0].pos;
    lq[i].sei := SECAP;
    lq_n := lq_n + 1;
    lp := i;
    l_rdo := 1;
    if lreq[0].addr = A_MEM then
      -- merge snapshot, youngest matching entry
      sv := false;
      sn := 0;
      for j : 0 .. SBCAP-1 do
        if j < sb_n & sb[j].addr = A_MEM then sv := true; sn := sb[j].data; endif;
      endfor;
      inf_push(false, i, sv, sn, lreq[0].pos, 0);
    elsif replay & se_rp < se_ret then
      -- matched against the next retained entry, never reissued
      assert se[se_rp].lqi = LQCAP "retained entry taken twice";
      lq[i].sei := se_rp;
      se[se_rp].lqi := i;
      if se[se_rp].pos != lreq[0].pos then error "replay answers a read with another read's data"; endif;
      se_rp := se_rp + 1;
      if se[lq[i].sei].filled then fill_lq(i, se[lq[i].sei].data); endif;
    else
      lq[i].sei := se_n;
      se[se_n].sent := false;
      se[se_n].filled := false;
      undefine se[se_n].data;
      se[se_n].lqi := i;
      se[se_n].pos := lreq[0].pos;
      se[se_n].need := lreq[0].need;
      se_n := se_n + 1;
    endif;
  endif;
  lreq_pop();
endrule;

-- a device read waits for every older device store to be answered
rule "device read sent"
  rcv != R_HALT & lp != LQCAP & lq[lp].addr = A_DEV & lq[lp].sei != SECAP
  & !se[lq[lp].sei].sent & inf_n < INFCAP
  & forall j : 0 .. SBCAP-1 do j >= sb_n | sb[j].addr != A_DEV endforall
==>
var s : sei_t;
begin
  s := lq[lp].sei;
  se[s].sent := true;
  inf_push(true, s, false, 0, se[s].pos, se[s].need);
endrule;

-- halt: open reads are answered at once
rule "halt answers lead read"
  rcv = R_HALT & lp != LQCAP
==>
begin
  answer_lead(0);
endrule;

rule "halt answers trailing read"
  rcv = R_HALT & trail.rwait
==>
begin
  trail.rwait := false;
endrule;


-- COMPARE

rule "compare"
  rcv != R_HALT & shim_n > 0 & tbuf_n > 0
  & (shim[0].kind != K_STORE | !rec_eq(shim[0], tbuf[0])
     | exists j : 0 .. SBCAP-1 do j < sb_n & sb[j].st = S_HELD endexists)
==>
var l : rec_t;
    t : rec_t;
    k : 0 .. SBCAP;
begin
  l := shim[0];
  t := tbuf[0];
  assert l.seq = t.seq "pair numbers differ";
  if !rec_eq(l, t) then
    -- compare fault
    if !l.bad then error "compare fault on records that agree in fact"; endif;
    rcv := R_HALT;
    hres := false;
    rp_lim := l_next;
    lf_frz := false;
    undefine lf_lim;
  else
    if l.bad then error "injected fault verified"; endif;
    if l.kind = K_STORE then
      k := SBCAP;
      for j : 0 .. SBCAP-1 do
        if k = SBCAP & j < sb_n & sb[j].st = S_HELD then k := j; endif;
      endfor;
      if sb[k].addr != addr_of(prog(l.pos)) | sb[k].data != l.val then
        error "lead-bus fault on a transient fault";
      endif;
      assert sb[k].gseq = l.seq "write paired with the wrong store";
      sb[k].st := S_VERIF;
    elsif l.kind = K_LOAD then
      if prog(l.pos) = OP_LD_MEM then
        assert l.val = golden_mem(l.pos) "verified read returned data no store gave";
      else
        assert gh_dr[l.pos] & l.val = gh_dv[l.pos] "verified device read returned data the device did not give";
      endif;
      lq_pop();
    elsif l.kind = K_TRAP then
      assert ev_n > 0 & ev[0] = l.seq "trap verified without its event";
      assert ev_td > 0 "event freed before delivery";
      for i : 0 .. EVCAP-1 do
        if i + 1 < EVCAP then ev[i] := ev[i+1]; endif;
      endfor;
      undefine ev[EVCAP-1];
      ev_n := ev_n - 1;
      ev_td := ev_td - 1;
      if ev_ld > 0 then ev_ld := ev_ld - 1; endif;
    endif;
    step(cp, l);
    vseq := vseq + 1;
    shim_pop();
    tbuf_pop();
  endif;
endrule;


-- STORE RELEASE AND MEMORY

rule "store released"
  exists j : 0 .. SBCAP-1 do j < sb_n & sb[j].st = S_VERIF
    & forall m : 0 .. SBCAP-1 do m >= j | sb[m].st = S_SENT | sb[m].st = S_ACKED endforall
  endexists
==>
begin
  for j : 0 .. SBCAP-1 do
    if j < sb_n & sb[j].st = S_VERIF
       & forall m : 0 .. SBCAP-1 do m >= j | sb[m].st = S_SENT | sb[m].st = S_ACKED endforall then
      sb[j].st := S_SENT;
    endif;
  endfor;
endrule;

rule "memory takes write"
  exists j : 0 .. SBCAP-1 do j < sb_n & sb[j].st = S_SENT endexists
==>
var k : 0 .. SBCAP;
begin
  k := SBCAP;
  for j : 0 .. SBCAP-1 do
    if k = SBCAP & j < sb_n & sb[j].st = S_SENT then k := j; endif;
  endfor;
  if sb[k].gseq >= vseq then error "store left before its pair matched"; endif;
  if sb[k].data != st_data(sb[k].pos) then error "store left with data the cores did not agree on"; endif;
  if st_ord(sb[k].pos) != m_nw then error "released stores lost, duplicated or reordered"; endif;
  m_nw := m_nw + 1;
  if sb[k].addr = A_MEM then mem_a := sb[k].data; else dev_w := dev_w + 1; endif;
  sb[k].st := S_ACKED;
endrule;

rule "write response"
  sb_n > 0 & sb[0].st = S_ACKED
==>
begin
  sb_pop();
endrule;

rule "memory answers read"
  exists j : 0 .. INFCAP-1 do j < inf_n & !inf[j].resp endexists
==>
var k : 0 .. INFCAP;
begin
  k := INFCAP;
  for j : 0 .. INFCAP-1 do
    if k = INFCAP & j < inf_n & !inf[j].resp then k := j; endif;
  endfor;
  if inf[k].se then
    if gh_dr[inf[k].pos] then error "side-effecting read reissued"; endif;
    if dev_w < inf[k].need then error "device read overtook an older device store"; endif;
    dev_n := dev_n + 1;
    gh_dr[inf[k].pos] := true;
    gh_dv[inf[k].pos] := dev_n;
    inf[k].data := dev_n;
  else
    inf[k].data := mem_a;
  endif;
  inf[k].resp := true;
endrule;

rule "read response"
  inf_n > 0 & inf[0].resp
==>
var i : 0 .. LQCAP;
begin
  i := inf[0].idx;
  if inf[0].stale then
    -- late response of a read the rollback gave up
  elsif inf[0].se then
    if !se[i].sent | se[i].filled then error "device data for a log entry that expects none"; endif;
    se[i].filled := true;
    se[i].data := inf[0].data;
    if se[i].lqi != LQCAP then fill_lq(se[i].lqi, inf[0].data); endif;
  else
    if inf[0].snapv then fill_lq(i, inf[0].snap); else fill_lq(i, inf[0].data); endif;
  endif;
  inf_pop();
endrule;


-- RECOVERY

rule "resync requested"
  RESYNC & !rs_req & !rs_done
==>
begin
  rs_req := true;
endrule;

rule "resync drain starts"
  rs_req & rcv = R_RUN & !replay
==>
begin
  rcv := R_DRAIN;
  -- the fence waits for the load of an accepted read to retire
  if l_rdo = 0 then
    lf_frz := true;
    lf_lim := l_next;
  else
    lf_frz := false;
  endif;
endrule;

rule "resync halts"
  rcv = R_DRAIN & lf_frz & vseq = l_next & t_next = l_next & sb_n = 0
  & forall i : 0 .. CHCAP-1 do i >= lreq_n | !lreq[i].isw endforall
==>
begin
  rcv := R_HALT;
  hres := true;
endrule;

rule "flush and state load"
  rcv = R_HALT & lead.st = C_HALTED & trail.st = C_HALTED & lreq_n = 0 & lp = LQCAP & !trail.rwait
==>
var k : 0 .. SBCAP + SECAP;
begin
  -- store buffer cut at the verified pointer
  k := 0;
  for j : 0 .. SBCAP-1 do
    if j < sb_n then
      if sb[j].st != S_HELD then
        sb[k] := sb[j];
        k := k + 1;
      elsif sb[j].gseq < vseq then
        error "rollback discarded a verified store";
      endif;
    endif;
  endfor;
  for j : 0 .. SBCAP-1 do
    if j >= k then undefine sb[j]; endif;
  endfor;
  sb_n := k;

  -- both FIFOs and the compare
  undefine shim;
  shim_n := 0;
  undefine tbuf;
  tbuf_n := 0;
  l_next := cp.seq;
  t_next := cp.seq;

  -- load queue emptied, ordinary reads in flight given up
  undefine lq;
  lq_n := 0;
  lq_tp := 0;
  lp := LQCAP;
  l_rdo := 0;
  for j : 0 .. INFCAP-1 do
    if j < inf_n & !inf[j].se then
      inf[j].stale := true;
      inf[j].idx := 0;
    endif;
  endfor;

  -- log kept up to the first read that was never sent
  k := 0;
  while k < se_n & se[k].sent & !hres do k := k + 1; endwhile;
  for j : 0 .. SECAP-1 do
    if j < se_n then
      if j < k then
        se[j].lqi := LQCAP;
      else
        undefine se[j];
      endif;
    endif;
  endfor;
  for j : 0 .. INFCAP-1 do
    if j < inf_n & inf[j].se & !inf[j].stale & inf[j].idx >= k then
      inf[j].stale := true;
      inf[j].idx := 0;
    endif;
  endfor;
  se_n := k;
  se_ret := k;
  se_rp := 0;

  -- event log rewound
  ev_td := 0;
  td_st := D_IDLE;
  ev_ld := 0;
  ld_st := D_IDLE;

  -- state load and resume
  lead.a := cp;
  trail.a := cp;
  lead.st := C_RUN;
  trail.st := C_RUN;
  if hres then
    assert ev_n = 0 & se_n = 0 "resync left retained entries";
    rs_req := false;
    rs_done := true;
    replay := false;
  else
    replay := true;
    -- nothing retained past the lead's last number: the replay is over at once
    if cp.seq >= rp_lim & se_ret = 0 & ev_n = 0 then replay := false; endif;
  endif;
  hres := false;
  lf_frz := false;
  undefine lf_lim;
  if !replay then undefine rp_lim; endif;
  rcv := R_RUN;
endrule;


-- END OF A RUN

procedure init();
begin
  clear lead;
  clear trail;
  clear cp;
  undefine lead.rdata;
  undefine trail.rdata;
  lead.st := C_RUN;
  trail.st := C_RUN;
  faults := 0;
  undefine lreq;
  lreq_n := 0;
  lp := LQCAP;
  l_next := 0;
  t_next := 0;
  undefine shim;
  shim_n := 0;
  undefine tbuf;
  tbuf_n := 0;
  vseq := 0;
  undefine sb;
  sb_n := 0;
  undefine lq;
  lq_n := 0;
  lq_tp := 0;
  undefine se;
  se_n := 0;
  se_ret := 0;
  se_rp := 0;
  undefine inf;
  inf_n := 0;
  irq_fired := false;
  irq_pend := false;
  undefine ev;
  ev_n := 0;
  ev_td := 0;
  td_st := D_IDLE;
  ev_ld := 0;
  ld_st := D_IDLE;
  rcv := R_RUN;
  hres := false;
  replay := false;
  undefine rp_lim;
  rs_req := false;
  rs_done := false;
  undefine lf_lim;
  lf_frz := false;
  l_rdo := 0;
  mem_a := 0;
  dev_w := 0;
  dev_n := 0;
  m_nw := 0;
  for p : pos_t do gh_dr[p] := false; undefine gh_dv[p]; endfor;
end;

function run_done() : boolean;
begin
  return rcv = R_RUN & !replay & at_end(lead.a) & at_end(trail.a)
    & lead.st != C_HALTED & trail.st != C_HALTED & !lead.rwait & !trail.rwait
    & vseq = l_next & t_next = l_next & sb_n = 0 & inf_n = 0 & lreq_n = 0
    & !rs_req;
end;

rule "run complete"
  run_done()
==>
begin
  if m_nw != nstores() then error "released stores lost"; endif;
  if mem_a != golden_mem(NPROG) then error "memory differs from the program's stores"; endif;
  if irq_fired & !lead.a.taken & !irq_pend then error "interrupt lost"; endif;
  assert ev_n = 0 & se_n = 0 & lq_n = 0 "queues not empty at the end";
  init();
endrule;

liveness "every run completes" run_done();

-- reachability of the collisions the model is sized for
cover "halt while a device read waits on a held device store"
  rcv = R_HALT & !hres & lp != LQCAP & lq[lp].addr = A_DEV & lq[lp].sei != SECAP & !se[lq[lp].sei].sent
  & exists j : 0 .. SBCAP-1 do j < sb_n & sb[j].addr = A_DEV & sb[j].st = S_HELD endexists;
cover "replay with a retained device read still filling"
  replay & se_ret > 0 & !se[0].filled;
cover "replay answers a read from a retained entry"
  replay & se_rp > 0;
cover "late ordinary response after a rollback"
  inf_n > 0 & inf[0].stale & !inf[0].se & inf[0].resp;
cover "rollback with a verified store not yet answered"
  rcv = R_HALT & !hres & exists j : 0 .. SBCAP-1 do j < sb_n & sb[j].st != S_HELD endexists;
cover "lead asleep in WFI during a replay"
  replay & lead.st = C_SLEEP;
cover "lead asleep in WFI at a replayed event"
  replay & lead.st = C_SLEEP & ld_st != D_IDLE;
cover "interrupt event replayed to the lead"
  replay & ld_st = D_OPEN;
cover "resync with a lead read accepted"
  rcv = R_DRAIN & l_rdo = 1;
cover "rollback cuts a held store behind a verified one"
  rcv = R_HALT & !hres & sb_n = 2 & sb[0].st != S_HELD & sb[1].st = S_HELD;
cover "merge from a held store"
  inf_n > 0 & !inf[0].se & inf[0].snapv & !inf[0].stale;

startstate
begin
  init();
endstartstate;
