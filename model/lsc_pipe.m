const
  SBN   : 3;               -- store buffer entries
  LQN   : 2;               -- load queue entries
  SEN   : 2;               -- retained side-effecting read log
  NOUT  : 2;               -- lead reads in flight
  NACC  : 4;               -- lead data accesses per run, in program order
  MAXF  : 1;               -- bad lead writes per run
  VBAD  : 8;               -- offset of the data of a bad write

type
  sbp_t  : 0 .. SBN-1;
  sbc_t  : 0 .. SBN;
  lqp_t  : 0 .. LQN-1;
  lqc_t  : 0 .. LQN;
  sei_t  : 0 .. SEN;       -- SEN means none
  acc_t  : 0 .. NACC;
  val_t  : 0 .. 15;
  akind_t: enum { W_MEM, W_DEV, R_MEM, R_DEV };
  addr_t : enum { A_MEM, A_DEV };

  sbe_t : record
    addr : addr_t;
    val  : val_t;
    ai   : acc_t;          -- access number, checker only
  end;

  wchk_t : record
    v    : boolean;
    val  : val_t;
    ai   : acc_t;
  end;

  lqe_t : record
    filled : boolean;      -- flops
    data   : val_t;        -- RAM, written once per fill
    sei    : sei_t;
    ai     : acc_t;
  end;

  see_t : record
    sent   : boolean;
    filled : boolean;
    data   : val_t;
    lqv    : boolean;      -- linked to a load queue entry
    lqi    : lqp_t;
    ai     : acc_t;
  end;

  inf_t : record
    stale : boolean;
    se    : boolean;
    lqi   : lqp_t;         -- ordinary read
    sei   : 0 .. SEN-1;    -- side-effecting read
    resp  : boolean;
    data  : val_t;
    mst   : 0 .. 3;        -- merge stages done
    mvec  : array [sbp_t] of boolean;
    mrel  : sbp_t;         -- release head seen by stage 1
    selv  : boolean;
    sel   : sbp_t;
    snap  : val_t;
    ai    : acc_t;
  end;

var
  -- program and lead core
  acc    : array [0 .. NACC-1] of akind_t;
  acc_n  : acc_t;
  li     : acc_t;          -- next access the lead presents
  lwait  : boolean;        -- lead read open
  lsend  : boolean;        -- open side-effecting read not yet sent
  lrq    : lqp_t;          -- load queue entry of the open read
  faults : 0 .. MAXF;
  halt   : boolean;

  -- compare
  vc     : acc_t;          -- accesses verified, in order

  -- store buffer: release head and counts of sent, verified and held entries
  sb     : array [sbp_t] of sbe_t;
  rel    : sbp_t;
  ns     : sbc_t;
  nv     : sbc_t;
  nh     : sbc_t;
  wchk   : array [0 .. 1] of wchk_t;

  -- load queue
  lq     : array [lqp_t] of lqe_t;
  lqh    : lqp_t;
  lqc    : lqc_t;
  tp     : lqc_t;          -- entries the trailing core has read
  trv    : boolean;        -- trailing RAM read issued last cycle
  trs    : lqp_t;

  -- retained side-effecting reads
  se     : array [0 .. SEN-1] of see_t;
  se_n   : 0 .. SEN;
  se_ret : 0 .. SEN;
  se_rp  : 0 .. SEN;

  -- reads in flight, in order
  inf    : array [0 .. NOUT-1] of inf_t;
  inf_n  : 0 .. NOUT;

  -- memory and device
  mem    : val_t;
  dev    : 0 .. 7;
  m_nw   : acc_t;          -- next store expected by memory, checker only
  gh_dr  : array [0 .. NACC-1] of boolean;
  gh_dv  : array [0 .. NACC-1] of val_t;


function sbslot(k : 0 .. SBN) : sbp_t;
begin
  return (rel + k) % SBN;
end;

function lqslot(k : 0 .. LQN) : lqp_t;
begin
  return (lqh + k) % LQN;
end;

function is_store(k : akind_t) : boolean;
begin
  return k = W_MEM | k = W_DEV;
end;

function wval(ai : acc_t) : val_t;
begin
  return ai + 1;
end;

-- value an ordinary read at access a must return
function golden(a : acc_t) : val_t;
var v : val_t;
begin
  v := 0;
  for i : 0 .. NACC-1 do
    if i < a & acc[i] = W_MEM then v := wval(i); endif;
  endfor;
  return v;
end;

function next_store(a : acc_t) : acc_t;
var n : acc_t;
begin
  n := NACC;
  for i : 0 .. NACC-1 do
    if n = NACC & i >= a & i < acc_n & is_store(acc[i]) then n := i; endif;
  endfor;
  return n;
end;

function dev_store_pending() : boolean;
begin
  return exists k : 0 .. SBN-1 do k < ns + nv + nh & sb[sbslot(k)].addr = A_DEV endexists;
end;

-- WRITE CHECK REGISTERS, from the next state
procedure load_wchk();
begin
  for i : 0 .. 1 do
    if i < nh then
      wchk[i].v := true;
      wchk[i].val := sb[sbslot(ns + nv + i)].val;
      wchk[i].ai := sb[sbslot(ns + nv + i)].ai;
    else
      wchk[i].v := false;
      undefine wchk[i].val;
      undefine wchk[i].ai;
    endif;
  endfor;
end;

procedure inf_pop();
begin
  for i : 0 .. NOUT-1 do
    if i + 1 < NOUT then inf[i] := inf[i+1]; endif;
  endfor;
  undefine inf[NOUT-1];
  inf_n := inf_n - 1;
end;

procedure fill(s : lqp_t; v : val_t);
begin
  if lq[s].filled then error "load queue entry written twice"; endif;
  lq[s].filled := true;
  lq[s].data := v;
end;

procedure init();
begin
  undefine acc;
  acc_n := 0;
  li := 0;
  lwait := false;
  lsend := false;
  undefine lrq;
  faults := 0;
  halt := false;
  vc := 0;
  undefine sb;
  rel := 0;
  ns := 0;
  nv := 0;
  nh := 0;
  for i : 0 .. 1 do
    wchk[i].v := false;
    undefine wchk[i].val;
    undefine wchk[i].ai;
  endfor;
  for s : lqp_t do
    lq[s].filled := false;
    undefine lq[s].data;
    undefine lq[s].sei;
    undefine lq[s].ai;
  endfor;
  lqh := 0;
  lqc := 0;
  tp := 0;
  trv := false;
  undefine trs;
  undefine se;
  se_n := 0;
  se_ret := 0;
  se_rp := 0;
  undefine inf;
  inf_n := 0;
  mem := 0;
  dev := 0;
  m_nw := 0;
  for i : 0 .. NACC-1 do gh_dr[i] := false; undefine gh_dv[i]; endfor;
end;


-- ONE CLOCK CYCLE
-- op: lead request (0 none, 1 store, 2 device store, 3 read, 4 device read, 5 bad store)
-- cv: records the compare offers; aw: interconnect takes a write; wb: write response; rr: read data; tr: trailing read;
-- fl: flush at the end of the halt

ruleset op : 0 .. 5; cv : 0 .. 2; aw : boolean; wb : boolean; rr : boolean; tr : boolean; fl : boolean do
rule "cycle"
  -- lead request legal in program order and accepted this cycle
  (op = 0
   | !halt & !lwait & li < NACC
     & (li < acc_n -> (op = 1 | op = 5) & acc[li] = W_MEM | op = 2 & acc[li] = W_DEV
                      | op = 3 & acc[li] = R_MEM | op = 4 & acc[li] = R_DEV)
     & (op = 5 -> faults < MAXF)
     & (op = 1 | op = 2 | op = 5 -> ns + nv + nh < SBN)
     & (op = 3 | op = 4 -> lqc < LQN & inf_n < NOUT)
     & (op = 4 -> se_rp < se_ret | se_n < SEN))
  & (cv > 0 -> !halt & vc + cv <= li)
  & (aw -> nv > 0)
  & (wb -> ns > 0)
  & (rr -> exists i : 0 .. NOUT-1 do i < inf_n & !inf[i].resp endexists)
  & (tr -> !halt & !trv & tp < lqc & lq[lqslot(tp)].filled)
  & (fl -> halt & !lwait)
  & !(fl & (op != 0 | wb | rr))
==>
var
  take_s : 0 .. 2;         -- stores verified
  take_l : 0 .. 2;         -- loads verified
  stop   : boolean;
  r      : acc_t;
  k      : 0 .. SBN;
  sel    : sbp_t;
  found  : boolean;
  nsent  : boolean;
  s      : sei_t;
  q      : lqp_t;
  x      : 0 .. NOUT;
  keep   : 0 .. SEN;
begin
  -- COMPARE, against the write check registers of this cycle
  take_s := 0;
  take_l := 0;
  stop := false;
  for j : 0 .. 1 do
    if j < cv & !stop then
      r := vc + take_s + take_l;
      if is_store(acc[r]) then
        if !wchk[take_s].v then
          -- write not yet captured: verification holds here
          stop := true;
        elsif wchk[take_s].ai != r then
          error "write check paired a record with another store";
        elsif wchk[take_s].val != wval(r) then
          -- lead-bus fault: the rollback starts
          halt := true;
          stop := true;
        else
          take_s := take_s + 1;
        endif;
      else
        if tp <= take_l then
          stop := true;            -- trailing core has not read it yet: hold
        else
          q := lqslot(take_l);
          assert lq[q].ai = r "load queue out of step with the records";
          if acc[r] = R_MEM then
            assert lq[q].data = golden(r) "verified read returned data no store gave";
          else
            assert gh_dr[r] & lq[q].data = gh_dv[r] "verified device read returned data the device did not give";
          endif;
          take_l := take_l + 1;
        endif;
      endif;
    endif;
  endfor;

  -- STORE BUFFER: release, response, verify, capture
  if wb then
    -- oldest released write answered: it leaves the array
    rel := (rel + 1) % SBN;
    ns := ns - 1;
  endif;
  if aw then
    -- one verified store issued per cycle, applied by memory in order
    k := sbslot(ns);
    if sb[k].ai >= vc then error "store left before its pair matched"; endif;
    if sb[k].val != wval(sb[k].ai) then error "store left with data the cores did not agree on"; endif;
    if sb[k].ai != next_store(m_nw) then error "released stores lost, duplicated or reordered"; endif;
    m_nw := sb[k].ai + 1;
    if sb[k].addr = A_MEM then mem := sb[k].val; endif;
    ns := ns + 1;
    nv := nv - 1;
  endif;
  nv := nv + take_s;
  nh := nh - take_s;
  if op = 1 | op = 2 | op = 5 then
    k := sbslot(ns + nv + nh);
    sb[k].ai := li;
    if op = 2 then sb[k].addr := A_DEV; else sb[k].addr := A_MEM; endif;
    if op = 5 then sb[k].val := wval(li) + VBAD; faults := faults + 1; else sb[k].val := wval(li); endif;
    nh := nh + 1;
    if li = acc_n then
      if op = 2 then acc[li] := W_DEV; else acc[li] := W_MEM; endif;
      acc_n := acc_n + 1;
    endif;
    li := li + 1;
  endif;

  -- READS IN FLIGHT: merge stages, memory data, completion of the oldest
  for i : 0 .. NOUT-1 do
    if i < inf_n & !inf[i].se & inf[i].mst < 3 then
      if inf[i].mst = 1 then
        -- stage 2: youngest match
        found := false;
        for m : 0 .. SBN-1 do
          if inf[i].mvec[(inf[i].mrel + m) % SBN] then
            found := true;
            sel := (inf[i].mrel + m) % SBN;
          endif;
        endfor;
        inf[i].selv := found;
        if found then inf[i].sel := sel; endif;
        inf[i].mst := 2;
      elsif inf[i].mst = 2 then
        -- stage 3: byte mux reads the array
        if inf[i].selv then inf[i].snap := sb[inf[i].sel].val; endif;
        inf[i].mst := 3;
      endif;
    endif;
  endfor;
  if rr then
    x := NOUT;
    for i : 0 .. NOUT-1 do
      if x = NOUT & i < inf_n & !inf[i].resp then x := i; endif;
    endfor;
    if inf[x].se then
      if gh_dr[inf[x].ai] then error "side-effecting read reissued"; endif;
      dev := dev + 1;
      gh_dr[inf[x].ai] := true;
      gh_dv[inf[x].ai] := dev;
      inf[x].data := dev;
    else
      inf[x].data := mem;
    endif;
    inf[x].resp := true;
  endif;

  -- LOAD QUEUE: verified entries leave, trailing read, fills
  for j : 0 .. 1 do
    if j < take_l then
      q := lqh;
      if lq[q].sei != SEN then
        assert lq[q].sei = 0 "log entry freed out of order";
        for i : 0 .. SEN-1 do
          if i + 1 < SEN then se[i] := se[i+1]; endif;
        endfor;
        undefine se[SEN-1];
        se_n := se_n - 1;
        if se_ret > 0 then se_ret := se_ret - 1; endif;
        if se_rp > 0 then se_rp := se_rp - 1; endif;
        for i : 0 .. NOUT-1 do
          if i < inf_n & inf[i].se & !inf[i].stale then
            assert inf[i].sei > 0 "device read in flight for a freed log entry";
            inf[i].sei := inf[i].sei - 1;
          endif;
        endfor;
        for m : 1 .. LQN-1 do
          if m < lqc & lq[lqslot(m)].sei != SEN then
            lq[lqslot(m)].sei := lq[lqslot(m)].sei - 1;
          endif;
        endfor;
      endif;
      lq[q].filled := false;
      undefine lq[q].sei;
      undefine lq[q].ai;
      lqh := (lqh + 1) % LQN;
      lqc := lqc - 1;
      tp := tp - 1;
    endif;
  endfor;
  if trv then
    -- RAM data of last cycle's trailing read
    tp := tp + 1;
    trv := false;
    undefine trs;
  endif;
  if tr then
    trv := true;
    trs := lqslot(tp);
  endif;
  if inf_n > 0 & inf[0].resp & (inf[0].se | inf[0].mst = 3) then
    if inf[0].stale then
      -- late response of a read the rollback gave up
    elsif inf[0].se then
      s := inf[0].sei;
      if !se[s].sent | se[s].filled then error "device data for a log entry that expects none"; endif;
      se[s].filled := true;
      se[s].data := inf[0].data;
      if se[s].lqv then fill(se[s].lqi, inf[0].data); endif;
    else
      if inf[0].selv then fill(inf[0].lqi, inf[0].snap); else fill(inf[0].lqi, inf[0].data); endif;
    endif;
    inf_pop();
  endif;

  -- LEAD PORT
  if lwait & lq[lrq].filled & !halt then
    -- answered; the load retires
    lwait := false;
    undefine lrq;
    li := li + 1;
  elsif lwait & halt then
    -- halt answers the open read at once
    lwait := false;
    lsend := false;
    undefine lrq;
  endif;
  if lsend & !dev_store_pending() & inf_n < NOUT then
    s := lq[lrq].sei;
    se[s].sent := true;
    inf[inf_n].stale := false;
    inf[inf_n].se := true;
    undefine inf[inf_n].lqi;
    inf[inf_n].sei := s;
    inf[inf_n].resp := false;
    undefine inf[inf_n].data;
    inf[inf_n].mst := 0;
    undefine inf[inf_n].mvec;
    undefine inf[inf_n].mrel;
    inf[inf_n].selv := false;
    undefine inf[inf_n].sel;
    undefine inf[inf_n].snap;
    inf[inf_n].ai := se[s].ai;
    inf_n := inf_n + 1;
    lsend := false;
  endif;
  if op = 3 | op = 4 then
    q := lqslot(lqc);
    lq[q].filled := false;
    undefine lq[q].data;
    lq[q].ai := li;
    lq[q].sei := SEN;
    lqc := lqc + 1;
    lwait := true;
    lrq := q;
    if li = acc_n then
      if op = 4 then acc[li] := R_DEV; else acc[li] := R_MEM; endif;
      acc_n := acc_n + 1;
    endif;
    if op = 3 then
      -- sent at once, stage 1 of the merge sees the array of this cycle
      inf[inf_n].stale := false;
      inf[inf_n].se := false;
      inf[inf_n].lqi := q;
      undefine inf[inf_n].sei;
      inf[inf_n].resp := false;
      undefine inf[inf_n].data;
      inf[inf_n].mst := 1;
      for m : sbp_t do inf[inf_n].mvec[m] := false; endfor;
      for m : 0 .. SBN-1 do
        if m < ns + nv + nh & sb[sbslot(m)].addr = A_MEM then inf[inf_n].mvec[sbslot(m)] := true; endif;
      endfor;
      inf[inf_n].mrel := rel;
      inf[inf_n].selv := false;
      undefine inf[inf_n].sel;
      undefine inf[inf_n].snap;
      inf[inf_n].ai := li;
      inf_n := inf_n + 1;
    elsif se_rp < se_ret then
      -- replay: answered from the retained entry, never reissued
      assert se[se_rp].ai = li "replay answers a read with another read's data";
      lq[q].sei := se_rp;
      se[se_rp].lqv := true;
      se[se_rp].lqi := q;
      if se[se_rp].filled then fill(q, se[se_rp].data); endif;
      se_rp := se_rp + 1;
    else
      lq[q].sei := se_n;
      se[se_n].sent := false;
      se[se_n].filled := false;
      undefine se[se_n].data;
      se[se_n].lqv := true;
      se[se_n].lqi := q;
      se[se_n].ai := li;
      se_n := se_n + 1;
      lsend := true;
    endif;
  endif;

  -- FLUSH at the end of the halt
  if fl then
    for m : 0 .. SBN-1 do
      if m >= ns + nv & m < ns + nv + nh then
        if sb[sbslot(m)].ai < vc then error "rollback discarded a verified store"; endif;
        undefine sb[sbslot(m)];
      endif;
    endfor;
    nh := 0;
    -- load queue cut back to its oldest unverified entry
    for t : lqp_t do
      lq[t].filled := false;
      undefine lq[t].data;
      undefine lq[t].sei;
      undefine lq[t].ai;
    endfor;
    lqc := 0;
    tp := 0;
    trv := false;
    undefine trs;
    -- log kept up to the first read never sent
    keep := 0;
    nsent := false;
    for i : 0 .. SEN-1 do
      if i < se_n then
        if !se[i].sent then nsent := true; endif;
        if nsent then
          undefine se[i];
        else
          keep := keep + 1;
          se[i].lqv := false;
          undefine se[i].lqi;
        endif;
      endif;
    endfor;
    for i : 0 .. NOUT-1 do
      if i < inf_n then
        if !inf[i].se | inf[i].sei >= keep then
          inf[i].stale := true;
          undefine inf[i].lqi;
          undefine inf[i].sei;
        endif;
      endif;
    endfor;
    se_n := keep;
    se_ret := keep;
    se_rp := 0;
    li := vc;
    halt := false;
  endif;

  vc := vc + take_s + take_l;
  load_wchk();

  -- end of a run
  if vc = NACC & ns + nv + nh = 0 & inf_n = 0 & !halt then
    if next_store(m_nw) != NACC then error "released stores lost"; endif;
    init();
  endif;
endrule;
endruleset;

liveness "every run completes" acc_n = 0;

cover "write verified in the cycle after capture" nh > 0 & wchk[0].v;
cover "two stores verified in one cycle" nv = 2;
cover "rollback with a released store unanswered" halt & ns > 0 & nh > 0;
cover "ordinary read still in flight after the flush" inf_n > 0 & inf[0].stale & !inf[0].se;
cover "retained device read still filling" se_ret > 0 & !se[0].filled;
cover "replay takes a retained entry" se_rp > 0;
cover "load queue full" lqc = LQN;
cover "store buffer full" ns + nv + nh = SBN;
cover "merge from a held store" inf_n > 0 & !inf[0].se & inf[0].mst = 3 & inf[0].selv;

startstate
begin
  init();
endstartstate;
