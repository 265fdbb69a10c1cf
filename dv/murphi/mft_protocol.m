-- message-level model of host commit, relocation, journal, checkpoint and rebuild

const
  NLBA: 2;
  NSB: 3;
  SLOTS: 2;
  NPPA: 6;
  NUNIT: 2;
  MAXSEQ: 10;
  NPAGE: 10;
  NJLOC: 12;
  RPP: 2;
  NCUT: 2;
  NPFAIL: 0;
  NMFAIL: 0;
  NRFAIL: 1;
  NVICTIM: 0;
  NCKPT: 0;
  NFLUSH: 1;
  RESERVE: 1;

  -- design rules added after review, false gives the plan as first written
  REBUILD_HOLDS_SLOW: true;
  RELOC_OPEN_DURABLE: true;
  DROP_KEEPS_RING: true;
  SCAN_SKIPS_FAILED: true;
  REBUILD_GENERATION: true;

type
  lba_t: 0..NLBA-1;
  sb_t: 1..NSB;
  sbz_t: 0..NSB;
  slot_t: 0..SLOTS-1;
  wptr_t: 0..SLOTS;
  ppa_t: 0..NPPA;
  rppa_t: 1..NPPA;
  seq_t: 0..MAXSEQ;
  pg_t: 0..NPAGE;
  unit_t: 1..NUNIT;
  uz_t: 0..NUNIT;
  gen_t: 0..NCUT;
  gid_t: 1..NCUT;
  jloc_t: 0..NJLOC-1;
  jlz_t: 0..NJLOC;
  rix_t: 0..RPP-1;
  rcnt_t: 0..RPP;
  q_t: 0..1;
  qcnt_t: 0..2;
  ck_t: 0..1;

  slotst_t: enum { ERASED, WRITTEN, TORN };
  nslot_t: record
    st: slotst_t;
    lba: lba_t;
    seq: seq_t;
    host: boolean;
    gseq: seq_t;
  end;

  gst_t: enum { G_NONE, G_WAIT, G_ISSUED, G_OK, G_FAIL };
  group_t: record
    st: gst_t;
    host: boolean;
    unit: unit_t;
    lba: lba_t;
    src: ppa_t;
    gseq: seq_t;
    seq: seq_t;
  end;

  ust_t: enum { U_NONE, U_PEND, U_SEQ, U_PROGD, U_DONE, U_DROP };
  ukind_t: enum { K_WRITE, K_DEALLOC };
  unitrec_t: record
    st: ust_t;
    kind: ukind_t;
    lba: lba_t;
    seq: seq_t;
    hold: seq_t;
    ppa: ppa_t;
    rep: unit_t;
  end;

  sbst_t: enum { SB_FREE, SB_OPEN, SB_CLOSED, SB_VICTIM, SB_ERASING, SB_PARKED };
  use_t: enum { USE_FREE, USE_HOST, USE_RELOC };

  jk_t: enum { JR_DELTA, JR_DEALLOC, JR_OPEN, JR_ERASE, JR_CKPT };
  jrec_t: record
    k: jk_t;
    a: 0..NSB;
    b: 0..NPAGE;
  end;
  page_t: record
    num: pg_t;
    gen: gen_t;
    slow: seq_t;
    head: seq_t;
    scan: array [sb_t] of boolean;
    n: rcnt_t;
    r: array [rix_t] of jrec_t;
  end;
  jlst_t: enum { JL_EMPTY, JL_OK, JL_BAD };
  jloc_rec_t: record
    st: jlst_t;
    pg: page_t;
  end;

  ckst_t: enum { CK_EMPTY, CK_TORN, CK_DONE };
  ckcopy_t: record
    st: ckst_t;
    j: pg_t;
    map: array [lba_t] of ppa_t;
    use: array [sb_t] of use_t;
  end;

  phase_t: enum { PH_RUN, PH_DOWN, PH_STEP6, PH_HOLD };
  gcst_t: enum { GC_IDLE, GC_SCAN, GC_WAITJ, GC_ERASE, GC_EDONE };
  flst_t: enum { FL_IDLE, FL_WAIT };
  ak_t: enum { A_WRITE, A_DEALLOC };
  arr_t: record
    k: ak_t;
    lba: lba_t;
    ppa: ppa_t;
  end;
  exp_t: record
    mapped: boolean;
    gseq: seq_t;
  end;

var
  -- nand and anchor
  nand: array [rppa_t] of nslot_t;
  jl: array [jloc_t] of jloc_rec_t;
  jwp: jlz_t;
  anchor: array [gid_t] of pg_t;
  ck: array [ck_t] of ckcopy_t;

  -- block state, lost at power cut
  phase: phase_t;
  map: array [lba_t] of ppa_t;
  u: array [unit_t] of unitrec_t;
  nalloc: uz_t;
  g: array [rppa_t] of group_t;
  sbt: array [sb_t] of sbst_t;
  sbhost: array [sb_t] of boolean;
  wptr: array [sb_t] of wptr_t;
  sbmax: array [sb_t] of seq_t;
  sbopenpg: array [sb_t] of pg_t;
  hs: sbz_t;
  rs: sbz_t;
  seqnext: seq_t;
  jopen_n: rcnt_t;
  jopen_r: array [rix_t] of jrec_t;
  jnext: pg_t;
  jq: array [q_t] of page_t;
  jqn: qcnt_t;
  jfly: qcnt_t;
  gen: gen_t;
  lastdealpg: pg_t;
  gc_st: gcst_t;
  gc_v: sb_t;
  gc_idx: wptr_t;
  gc_pend: 0..SLOTS;
  gc_wpg: pg_t;
  ckp_busy: boolean;
  ckp_c: ck_t;
  ckflip: ck_t;
  fl_st: flst_t;
  fl_h: seq_t;
  fl_pend: array [lba_t] of seq_t;
  arr: array [seq_t] of arr_t;
  rslow: seq_t;
  rscan: array [sb_t] of boolean;
  rwait: pg_t;

  -- budgets
  nused: uz_t;
  ncut: 0..NCUT;
  npfail: 0..NPFAIL;
  nmfail: 0..NMFAIL;
  nrfail: 0..NRFAIL;
  nvict: 0..NVICTIM;
  nckpt: 0..NCKPT;
  nflush: 0..NFLUSH;

  -- checker state
  exp: array [lba_t] of exp_t;
  lastack: array [lba_t] of seq_t;
  fseq: array [lba_t] of seq_t;
  dmax: array [lba_t] of seq_t;
  lost: array [lba_t] of boolean;
  tick: boolean;

-- addresses

function ppa_of(s: sb_t; i: slot_t): rppa_t;
begin
  return (s - 1) * SLOTS + i + 1;
end;

function sb_of(p: rppa_t): sb_t;
begin
  return (p - 1) / SLOTS + 1;
end;

function slot_of(p: rppa_t): slot_t;
begin
  return (p - 1) % SLOTS;
end;

function pow2(i: 0..2): 1..4;
begin
  if i = 0 then return 1; elsif i = 1 then return 2; else return 4; endif;
end;

function bit(m: 0..3; i: 0..1): boolean;
begin
  if i = 0 then return m % 2 = 1; else return m / 2 = 1; endif;
end;

-- journal staging

function frontier(): pg_t;
var f: pg_t;
begin
  f := jnext;
  for i: q_t do
    if i < jqn then
      if jq[i].num < f then f := jq[i].num; endif;
    endif;
  endfor;
  return f;
end;

function gen_for(n: pg_t): gen_t;
var r: gen_t;
begin
  r := 0;
  if REBUILD_GENERATION then
    for i: gid_t do
      if i <= gen then
        if anchor[i] != NPAGE & anchor[i] <= n then r := i; endif;
      endif;
    endfor;
  endif;
  return r;
end;

function find_page(n: pg_t): jlz_t;
var r: jlz_t;
begin
  r := NJLOC;
  for i: jloc_t do
    if jl[i].st = JL_OK then
      if jl[i].pg.num = n & jl[i].pg.gen = gen_for(n) then r := i; endif;
    endif;
  endfor;
  return r;
end;

-- S_low of the newest durable page
function durable_slow(): seq_t;
var f: pg_t; l: jlz_t;
begin
  f := frontier();
  if f = 0 then return 0; endif;
  l := find_page(f - 1);
  if l = NJLOC then return 0; endif;
  return jl[l].pg.slow;
end;

procedure append(k: jk_t; a: 0..NSB; b: 0..NPAGE);
begin
  assert jopen_n < RPP "journal staging overflow";
  jopen_r[jopen_n].k := k;
  jopen_r[jopen_n].a := a;
  jopen_r[jopen_n].b := b;
  jopen_n := jopen_n + 1;
end;

-- S_low ring

function holding(): boolean;
begin
  return REBUILD_HOLDS_SLOW & (phase = PH_STEP6 | phase = PH_HOLD);
end;

function ring_slow(): seq_t;
var m: seq_t;
begin
  m := seqnext;
  for i: unit_t do
    if u[i].st = U_SEQ | u[i].st = U_PROGD then
      if u[i].hold < m then m := u[i].hold; endif;
    elsif u[i].st = U_DROP & DROP_KEEPS_RING then
      if u[u[i].rep].st != U_DONE & u[i].hold < m then m := u[i].hold; endif;
    endif;
  endfor;
  return m;
end;

function hdr_slow(): seq_t;
begin
  if holding() then return rslow; endif;
  return ring_slow();
end;

function in_scan(s: sb_t; lo: seq_t): boolean;
begin
  if holding() then return rscan[s]; endif;
  if sbt[s] = SB_FREE then return false; endif;
  if !sbhost[s] then return false; endif;
  return sbt[s] = SB_OPEN | sbmax[s] >= lo;
end;

-- superblocks

function free_count(): 0..NSB;
var c: 0..NSB;
begin
  c := 0;
  for s: sb_t do
    if sbt[s] = SB_FREE then c := c + 1; endif;
  endfor;
  return c;
end;

function valid_in(s: sb_t): boolean;
begin
  for l: lba_t do
    if map[l] != 0 then
      if sb_of(map[l]) = s then return true; endif;
    endif;
  endfor;
  return false;
end;

function groups_idle(s: sb_t): boolean;
begin
  for i: slot_t do
    if g[ppa_of(s, i)].st != G_NONE then return false; endif;
  endfor;
  return true;
end;

function open_durable(p: rppa_t): boolean;
begin
  if !g[p].host & !RELOC_OPEN_DURABLE then return true; endif;
  return frontier() > sbopenpg[sb_of(p)];
end;

procedure open_sb(s: sb_t; host: boolean);
begin
  sbt[s] := SB_OPEN;
  sbhost[s] := host;
  wptr[s] := 0;
  sbmax[s] := 0;
  sbopenpg[s] := jnext;
  if host then
    hs := s;
    append(JR_OPEN, s, 1);
  else
    rs := s;
    append(JR_OPEN, s, 0);
  endif;
end;

-- place one slot as its own group on the host or relocation stream
procedure place(host: boolean; i: uz_t; l: lba_t; src: ppa_t; gs: seq_t; var p: rppa_t);
var s: sb_t;
begin
  if host then s := hs; else s := rs; endif;
  p := ppa_of(s, wptr[s]);
  assert g[p].st = G_NONE "placement over a live group";
  g[p].st := G_WAIT;
  g[p].host := host;
  if host then g[p].unit := i; else g[p].src := src; endif;
  g[p].lba := l;
  g[p].seq := seqnext;
  if host then g[p].gseq := seqnext; else g[p].gseq := gs; endif;
  if host then sbmax[s] := seqnext; endif;
  seqnext := seqnext + 1;
  wptr[s] := wptr[s] + 1;
  if wptr[s] = SLOTS then
    sbt[s] := SB_CLOSED;
    if host then hs := 0; else rs := 0; endif;
  endif;
end;

function host_room(): boolean;
begin
  return hs != 0 & seqnext < MAXSEQ;
end;

function reloc_room(): boolean;
begin
  return rs != 0 & seqnext < MAXSEQ;
end;

function earlier_have_seq(i: unit_t): boolean;
begin
  for j: unit_t do
    if j < i then
      if u[j].st = U_PEND & u[j].lba = u[i].lba then return false; endif;
    endif;
  endfor;
  return true;
end;

function earlier_done(i: unit_t): boolean;
begin
  for j: unit_t do
    if j < i then
      if u[j].st = U_PEND | u[j].st = U_SEQ | u[j].st = U_PROGD then
        if u[j].lba = u[i].lba then return false; endif;
      endif;
    endif;
  endfor;
  return true;
end;

function later_with_seq(i: unit_t): uz_t;
begin
  for j: unit_t do
    if j > i then
      if u[j].st = U_SEQ | u[j].st = U_PROGD | u[j].st = U_DROP then
        if u[j].lba = u[i].lba then return j; endif;
      endif;
    endif;
  endfor;
  return 0;
end;

function need_host_sb(): boolean;
begin
  for i: unit_t do
    if u[i].st = U_PEND then
      if u[i].kind = K_WRITE then return true; endif;
    endif;
  endfor;
  for p: rppa_t do
    if g[p].st = G_FAIL then
      if g[p].host then return true; endif;
    endif;
  endfor;
  return false;
end;

function victim_slot_live(): boolean;
var p: rppa_t;
begin
  if gc_st = GC_SCAN then
    if gc_idx < SLOTS then
      p := ppa_of(gc_v, gc_idx);
      if nand[p].st = WRITTEN then
        return map[nand[p].lba] = p;
      endif;
    endif;
  endif;
  return false;
end;

function need_reloc_sb(): boolean;
begin
  for q: rppa_t do
    if g[q].st = G_FAIL then
      if !g[q].host then return true; endif;
    endif;
  endfor;
  return victim_slot_live();
end;

procedure clear_unit(i: unit_t);
begin
  undefine u[i];
  u[i].st := U_NONE;
end;

procedure clear_group(p: rppa_t);
begin
  undefine g[p];
  g[p].st := G_NONE;
end;

-- rebuild

procedure rebuild(fail: ppa_t);
var
  start: pg_t;
  last: pg_t;
  have: boolean;
  n: pg_t;
  l: jlz_t;
  c: 0..2;
  cj: pg_t;
  use: array [sb_t] of use_t;
  lo: seq_t;
  hd: seq_t;
  scan: array [sb_t] of boolean;
  stop: boolean;
  p: rppa_t;
  r: jrec_t;
  found: boolean;
begin
  -- generation from the anchor
  if REBUILD_GENERATION then
    gen := 0;
    for i: gid_t do
      if anchor[i] != NPAGE then gen := i; endif;
    endfor;
  endif;

  -- contiguous run of durable pages from page 0, newest checkpoint record in it
  have := false;
  last := 0;
  c := 2;
  cj := 0;
  n := 0;
  found := true;
  while found & n < NPAGE do
    l := find_page(n);
    if l = NJLOC then
      found := false;
    else
      have := true;
      last := n;
      for k: rix_t do
        if k < jl[l].pg.n then
          r := jl[l].pg.r[k];
          if r.k = JR_CKPT then
            if ck[r.a].st = CK_DONE & ck[r.a].j = r.b then
              c := r.a;
              cj := r.b;
            endif;
          endif;
        endif;
      endfor;
      n := n + 1;
    endif;
  endwhile;

  -- checkpoint copy
  if c = 2 then
    start := 0;
    for x: lba_t do map[x] := 0; endfor;
    for s: sb_t do use[s] := USE_FREE; endfor;
  else
    start := cj;
    for x: lba_t do map[x] := ck[c].map[x]; endfor;
    for s: sb_t do use[s] := ck[c].use[s]; endfor;
  endif;

  -- header of the last durable page
  if have then
    l := find_page(last);
    lo := jl[l].pg.slow;
    hd := jl[l].pg.head;
    for s: sb_t do scan[s] := jl[l].pg.scan[s]; endfor;
  else
    lo := 1;
    hd := 1;
    for s: sb_t do scan[s] := false; endfor;
  endif;

  -- replay
  for i: seq_t do undefine arr[i]; endfor;
  if have then
    for m: pg_t do
      if m >= start & m <= last & m < NPAGE then
        l := find_page(m);
        for k: rix_t do
          if k < jl[l].pg.n then
            r := jl[l].pg.r[k];
            switch r.k
            case JR_DELTA:
              map[r.a] := r.b;
            case JR_DEALLOC:
              map[r.a] := 0;
              if r.b >= lo then
                arr[r.b].k := A_DEALLOC;
                arr[r.b].lba := r.a;
              endif;
            case JR_OPEN:
              if r.b = 1 then use[r.a] := USE_HOST; else use[r.a] := USE_RELOC; endif;
            case JR_ERASE:
              use[r.a] := USE_FREE;
            case JR_CKPT:
            endswitch;
          endif;
        endfor;
      endif;
    endfor;
  endif;

  -- superblock table
  for s: sb_t do
    undefine sbhost[s];
    undefine sbopenpg[s];
    sbmax[s] := 0;
    if use[s] = USE_FREE then
      sbt[s] := SB_FREE;
      wptr[s] := 0;
    else
      sbt[s] := SB_CLOSED;
      sbhost[s] := use[s] = USE_HOST;
      wptr[s] := SLOTS;
    endif;
  endfor;

  -- oob scan of the scan set
  seqnext := hd;
  for s: sb_t do
    if scan[s] then
      stop := false;
      for i: slot_t do
        p := ppa_of(s, i);
        if !stop then
          if p = fail then
            lost[nand[p].lba] := true;
            if !SCAN_SKIPS_FAILED then stop := true; endif;
          elsif nand[p].st != WRITTEN then
            if !SCAN_SKIPS_FAILED then stop := true; endif;
          elsif nand[p].host & nand[p].seq >= lo then
            assert isundefined(arr[nand[p].seq].k) "two records with one sequence number";
            arr[nand[p].seq].k := A_WRITE;
            arr[nand[p].seq].lba := nand[p].lba;
            arr[nand[p].seq].ppa := p;
            if nand[p].seq > sbmax[s] then sbmax[s] := nand[p].seq; endif;
            if nand[p].seq >= seqnext then seqnext := nand[p].seq + 1; endif;
          endif;
        endif;
      endfor;
    endif;
  endfor;

  -- journal position and generation
  if have then jnext := last + 1; else jnext := 0; endif;
  if REBUILD_GENERATION then
    gen := gen + 1;
    anchor[gen] := jnext;
  endif;
  rslow := lo;
  for s: sb_t do rscan[s] := scan[s]; endfor;
  phase := PH_STEP6;
end;

procedure power_cut(m: 0..3);
begin
  -- programs and erases in flight are torn
  for p: rppa_t do
    if g[p].st = G_ISSUED then
      undefine nand[p];
      nand[p].st := TORN;
    endif;
  endfor;
  if gc_st = GC_ERASE then
    for i: slot_t do
      undefine nand[ppa_of(gc_v, i)];
      nand[ppa_of(gc_v, i)].st := TORN;
    endfor;
  endif;
  for i: q_t do
    if i < jfly then
      if bit(m, i) then
        jl[jwp].st := JL_OK;
        jl[jwp].pg := jq[i];
      else
        jl[jwp].st := JL_BAD;
      endif;
      jwp := jwp + 1;
    endif;
  endfor;
  if ckp_busy then
    undefine ck[ckp_c];
    ck[ckp_c].st := CK_TORN;
  endif;

  -- on-chip and DRAM state is lost
  undefine map;
  for i: unit_t do clear_unit(i); endfor;
  nalloc := 0;
  for p: rppa_t do clear_group(p); endfor;
  undefine sbt;
  undefine sbhost;
  undefine wptr;
  undefine sbmax;
  undefine sbopenpg;
  hs := 0;
  rs := 0;
  undefine seqnext;
  jopen_n := 0;
  undefine jopen_r;
  undefine jnext;
  undefine jq;
  jqn := 0;
  jfly := 0;
  if REBUILD_GENERATION then undefine gen; endif;
  lastdealpg := NPAGE;
  gc_st := GC_IDLE;
  undefine gc_v;
  undefine gc_idx;
  undefine gc_pend;
  undefine gc_wpg;
  ckp_busy := false;
  undefine ckp_c;
  fl_st := FL_IDLE;
  undefine fl_h;
  undefine fl_pend;
  undefine arr;
  undefine rslow;
  undefine rscan;
  undefine rwait;
  undefine exp;
  ncut := ncut + 1;
  phase := PH_DOWN;
end;

-- start after format

startstate "format"
  for p: rppa_t do
    undefine nand[p];
    nand[p].st := ERASED;
  endfor;
  for i: jloc_t do
    undefine jl[i];
    jl[i].st := JL_EMPTY;
  endfor;
  jwp := 0;
  for i: gid_t do anchor[i] := NPAGE; endfor;
  for c: ck_t do
    undefine ck[c];
    ck[c].st := CK_EMPTY;
  endfor;
  phase := PH_RUN;
  for l: lba_t do map[l] := 0; endfor;
  for i: unit_t do clear_unit(i); endfor;
  nalloc := 0;
  for p: rppa_t do clear_group(p); endfor;
  for s: sb_t do
    sbt[s] := SB_FREE;
    undefine sbhost[s];
    wptr[s] := 0;
    sbmax[s] := 0;
    undefine sbopenpg[s];
  endfor;
  hs := 0;
  rs := 0;
  seqnext := 1;
  jopen_n := 0;
  undefine jopen_r;
  jnext := 0;
  undefine jq;
  jqn := 0;
  jfly := 0;
  gen := 0;
  lastdealpg := NPAGE;
  gc_st := GC_IDLE;
  undefine gc_v;
  undefine gc_idx;
  undefine gc_pend;
  undefine gc_wpg;
  ckp_busy := false;
  undefine ckp_c;
  ckflip := 0;
  fl_st := FL_IDLE;
  undefine fl_h;
  undefine fl_pend;
  undefine arr;
  undefine rslow;
  undefine rscan;
  undefine rwait;
  nused := 0;
  ncut := 0;
  npfail := 0;
  nmfail := 0;
  nrfail := 0;
  nvict := 0;
  nckpt := 0;
  nflush := 0;
  for l: lba_t do
    exp[l].mapped := false;
    undefine exp[l].gseq;
    lastack[l] := 0;
    fseq[l] := 0;
    dmax[l] := 0;
    lost[l] := false;
  endfor;
  tick := false;
endstartstate;

-- host commands

ruleset k: ukind_t; l: lba_t do
  rule "host unit"
    phase = PH_RUN & nused < NUNIT
  ==>
  begin
    nalloc := nalloc + 1;
    nused := nused + 1;
    u[nalloc].st := U_PEND;
    u[nalloc].kind := k;
    u[nalloc].lba := l;
  endrule;
endruleset;

ruleset i: unit_t do
  rule "place write"
    u[i].st = U_PEND & u[i].kind = K_WRITE & earlier_have_seq(i) & host_room()
  ==>
  var p: rppa_t;
  begin
    u[i].seq := seqnext;
    u[i].hold := seqnext;
    lastack[u[i].lba] := seqnext;
    place(true, i, u[i].lba, 0, 0, p);
    u[i].ppa := p;
    u[i].st := U_SEQ;
  endrule;

  rule "deallocate takes its number"
    u[i].st = U_PEND & u[i].kind = K_DEALLOC & earlier_have_seq(i) & seqnext < MAXSEQ
  ==>
  begin
    u[i].seq := seqnext;
    u[i].hold := seqnext;
    seqnext := seqnext + 1;
    u[i].st := U_SEQ;
  endrule;

  rule "commit"
    phase = PH_RUN & jopen_n < RPP &
    ((u[i].st = U_PROGD & u[i].kind = K_WRITE) | (u[i].st = U_SEQ & u[i].kind = K_DEALLOC)) &
    earlier_done(i)
  ==>
  var l: lba_t;
  begin
    l := u[i].lba;
    if u[i].kind = K_WRITE then
      map[l] := u[i].ppa;
      append(JR_DELTA, l, u[i].ppa);
      exp[l].mapped := true;
      exp[l].gseq := u[i].seq;
    else
      map[l] := 0;
      append(JR_DEALLOC, l, u[i].seq);
      lastdealpg := jnext;
      exp[l].mapped := false;
      undefine exp[l].gseq;
      lastack[l] := u[i].seq;
      if u[i].seq > dmax[l] then dmax[l] := u[i].seq; endif;
    endif;
    clear_unit(i);
    u[i].st := U_DONE;
  endrule;
endruleset;

ruleset s: sb_t do
  rule "open host superblock"
    phase = PH_RUN & hs = 0 & sbt[s] = SB_FREE & free_count() > RESERVE &
    jopen_n < RPP & need_host_sb()
  ==>
  begin
    open_sb(s, true);
  endrule;

  rule "open relocation superblock"
    phase = PH_RUN & rs = 0 & sbt[s] = SB_FREE & jopen_n < RPP & need_reloc_sb()
  ==>
  begin
    open_sb(s, false);
  endrule;
endruleset;

-- die queue and sequencer

ruleset p: rppa_t do
  rule "issue program"
    g[p].st = G_WAIT & open_durable(p) &
    (slot_of(p) = 0 | g[p - 1].st != G_WAIT)
  ==>
  begin
    g[p].st := G_ISSUED;
  endrule;

  rule "sequencer programs"
    g[p].st = G_ISSUED & (slot_of(p) = 0 | g[p - 1].st != G_ISSUED)
  ==>
  begin
    if nand[p].st != ERASED then error "program of a page that is not erased"; endif;
    if slot_of(p) != 0 then
      if nand[p - 1].st = ERASED then error "program out of page order"; endif;
    endif;
    nand[p].st := WRITTEN;
    nand[p].lba := g[p].lba;
    nand[p].seq := g[p].seq;
    nand[p].host := g[p].host;
    nand[p].gseq := g[p].gseq;
    g[p].st := G_OK;
  endrule;

  rule "sequencer program fails"
    g[p].st = G_ISSUED & npfail < NPFAIL & (slot_of(p) = 0 | g[p - 1].st != G_ISSUED)
  ==>
  begin
    if nand[p].st != ERASED then error "program of a page that is not erased"; endif;
    undefine nand[p];
    nand[p].st := TORN;
    npfail := npfail + 1;
    g[p].st := G_FAIL;
  endrule;

  rule "program completes"
    g[p].st = G_OK & (g[p].host | jopen_n < RPP)
  ==>
  var i: unit_t; l: lba_t;
  begin
    if g[p].host then
      i := g[p].unit;
      if u[i].st != U_SEQ then error "program completion for a unit not waiting"; endif;
      if u[i].ppa != p then error "program completion for a moved unit"; endif;
      u[i].st := U_PROGD;
    else
      if gc_st != GC_SCAN & gc_st != GC_WAITJ then error "relocation completion outside a victim"; endif;
      if gc_pend = 0 then error "relocation completion with none pending"; endif;
      l := g[p].lba;
      if map[l] = g[p].src then
        map[l] := p;
        append(JR_DELTA, l, p);
      endif;
      gc_pend := gc_pend - 1;
    endif;
    clear_group(p);
  endrule;

  rule "program failure"
    g[p].st = G_FAIL &
    (g[p].host -> (later_with_seq(g[p].unit) != 0 | host_room())) &
    (!g[p].host -> reloc_room())
  ==>
  var i: unit_t; j: uz_t; q: rppa_t;
  begin
    if g[p].host then
      i := g[p].unit;
      if u[i].st != U_SEQ then error "program failure for a unit not waiting"; endif;
      j := later_with_seq(i);
      if j != 0 then
        -- superseded slot is dropped
        for w: unit_t do
          if u[w].st = U_DROP then
            if u[w].rep = i then u[w].rep := j; endif;
          endif;
        endfor;
        u[i].st := U_DROP;
        u[i].rep := j;
        undefine u[i].ppa;
        undefine u[i].seq;
        if !DROP_KEEPS_RING then undefine u[i].hold; endif;
      else
        -- placed again, the ring place stays at the first number
        u[i].seq := seqnext;
        place(true, i, u[i].lba, 0, 0, q);
        u[i].ppa := q;
      endif;
    else
      place(false, 0, g[p].lba, g[p].src, g[p].gseq, q);
    endif;
    clear_group(p);
  endrule;
endruleset;

-- journal

-- a page may be sealed at any record, as if filled by traffic outside the model
rule "seal journal page"
  jopen_n > 0 & jqn < 2 & jnext < NPAGE
==>
var lo: seq_t;
begin
  lo := hdr_slow();
  jq[jqn].num := jnext;
  jq[jqn].gen := gen;
  jq[jqn].slow := lo;
  jq[jqn].head := seqnext;
  for s: sb_t do jq[jqn].scan[s] := in_scan(s, lo); endfor;
  jq[jqn].n := jopen_n;
  for k: rix_t do
    if k < jopen_n then
      jq[jqn].r[k] := jopen_r[k];
    else
      undefine jq[jqn].r[k];
    endif;
  endfor;
  jqn := jqn + 1;
  jnext := jnext + 1;
  jopen_n := 0;
  undefine jopen_r;
endrule;

rule "program journal group"
  jfly = 0 & jqn > 0 & jwp + jqn <= NJLOC
==>
begin
  jfly := jqn;
endrule;

rule "journal group programmed"
  jfly > 0
==>
begin
  for i: q_t do
    if i < jfly then
      jl[jwp].st := JL_OK;
      jl[jwp].pg := jq[i];
      jwp := jwp + 1;
    endif;
  endfor;
  if jfly = 2 then
    jqn := 0;
    undefine jq;
  elsif jqn = 2 then
    jq[0] := jq[1];
    undefine jq[1];
    jqn := 1;
  else
    undefine jq;
    jqn := 0;
  endif;
  jfly := 0;
endrule;

ruleset m: 1..3 do
  rule "journal group fails"
    jfly > 0 & m < pow2(jfly) & nmfail < NMFAIL
  ==>
  var keep: array [q_t] of page_t; kn: qcnt_t;
  begin
    kn := 0;
    undefine keep;
    for i: q_t do
      if i < jfly then
        if bit(m, i) then
          jl[jwp].st := JL_BAD;
          keep[kn] := jq[i];
          kn := kn + 1;
        else
          jl[jwp].st := JL_OK;
          jl[jwp].pg := jq[i];
        endif;
        jwp := jwp + 1;
      endif;
    endfor;
    if jqn > jfly then
      keep[kn] := jq[1];
      kn := kn + 1;
    endif;
    jq := keep;
    jqn := kn;
    jfly := 0;
    nmfail := nmfail + 1;
  endrule;
endruleset;

-- flush

rule "flush"
  phase = PH_RUN & fl_st = FL_IDLE & nflush < NFLUSH
==>
begin
  fl_st := FL_WAIT;
  fl_h := seqnext;
  for l: lba_t do fl_pend[l] := lastack[l]; endfor;
end;

rule "flush completes"
  phase = PH_RUN & fl_st = FL_WAIT & ring_slow() >= fl_h &
  (lastdealpg = NPAGE | frontier() > lastdealpg)
==>
begin
  for l: lba_t do
    if fl_pend[l] > fseq[l] then fseq[l] := fl_pend[l]; endif;
  endfor;
  nflush := nflush + 1;
  fl_st := FL_IDLE;
  undefine fl_h;
  undefine fl_pend;
end;

-- garbage collection

ruleset v: sb_t do
  rule "choose victim"
    phase = PH_RUN & gc_st = GC_IDLE & nvict < NVICTIM & sbt[v] = SB_CLOSED &
    groups_idle(v) & (sbhost[v] -> sbmax[v] < durable_slow())
  ==>
  begin
    sbt[v] := SB_VICTIM;
    gc_st := GC_SCAN;
    gc_v := v;
    gc_idx := 0;
    gc_pend := 0;
  endrule;
endruleset;

rule "victim slot is dead"
  gc_st = GC_SCAN & gc_idx < SLOTS & !victim_slot_live()
==>
begin
  gc_idx := gc_idx + 1;
end;

rule "victim slot is relocated"
  gc_st = GC_SCAN & gc_idx < SLOTS & victim_slot_live() & reloc_room()
==>
var p: rppa_t; q: rppa_t;
begin
  p := ppa_of(gc_v, gc_idx);
  if map[nand[p].lba] = p then
    place(false, 0, nand[p].lba, p, nand[p].gseq, q);
    gc_pend := gc_pend + 1;
  endif;
  gc_idx := gc_idx + 1;
end;

rule "victim checked"
  gc_st = GC_SCAN & gc_idx = SLOTS & gc_pend = 0
==>
begin
  gc_st := GC_WAITJ;
  if jopen_n > 0 then
    gc_wpg := jnext;
  elsif jnext > 0 then
    gc_wpg := jnext - 1;
  else
    gc_wpg := NPAGE;
  endif;
  undefine gc_idx;
end;

rule "erase decision"
  gc_st = GC_WAITJ & (gc_wpg = NPAGE | frontier() > gc_wpg)
==>
begin
  undefine gc_wpg;
  undefine gc_pend;
  if valid_in(gc_v) then
    sbt[gc_v] := SB_PARKED;
    gc_st := GC_IDLE;
    undefine gc_v;
    nvict := nvict + 1;
  else
    sbt[gc_v] := SB_ERASING;
    gc_st := GC_ERASE;
  endif;
end;

rule "sequencer erases"
  gc_st = GC_ERASE
==>
begin
  if valid_in(gc_v) then error "erase of a superblock with valid data"; endif;
  for i: slot_t do
    undefine nand[ppa_of(gc_v, i)];
    nand[ppa_of(gc_v, i)].st := ERASED;
  endfor;
  gc_st := GC_EDONE;
end;

rule "erase completes"
  gc_st = GC_EDONE & jopen_n < RPP
==>
begin
  if sbt[gc_v] != SB_ERASING then error "erase completion for a superblock not erasing"; endif;
  sbt[gc_v] := SB_FREE;
  undefine sbhost[gc_v];
  undefine sbopenpg[gc_v];
  sbmax[gc_v] := 0;
  wptr[gc_v] := 0;
  append(JR_ERASE, gc_v, 0);
  gc_st := GC_IDLE;
  undefine gc_v;
  nvict := nvict + 1;
end;

-- checkpoint

rule "checkpoint copy"
  phase = PH_RUN & !ckp_busy & nckpt < NCKPT
==>
begin
  ckp_busy := true;
  ckp_c := ckflip;
  ck[ckflip].st := CK_TORN;
  ck[ckflip].j := jnext;
  for l: lba_t do ck[ckflip].map[l] := map[l]; endfor;
  for s: sb_t do
    if sbt[s] = SB_FREE then
      ck[ckflip].use[s] := USE_FREE;
    elsif sbhost[s] then
      ck[ckflip].use[s] := USE_HOST;
    else
      ck[ckflip].use[s] := USE_RELOC;
    endif;
  endfor;
end;

rule "checkpoint programmed"
  ckp_busy & jopen_n < RPP
==>
begin
  ck[ckp_c].st := CK_DONE;
  append(JR_CKPT, ckp_c, ck[ckp_c].j);
  ckflip := 1 - ckp_c;
  ckp_busy := false;
  undefine ckp_c;
  nckpt := nckpt + 1;
end;

-- power cut and rebuild

ruleset m: 0..3 do
  rule "power cut"
    ncut < NCUT & phase != PH_DOWN & m < pow2(jfly)
  ==>
  begin
    power_cut(m);
  endrule;
endruleset;

ruleset f: ppa_t do
  rule "rebuild"
    phase = PH_DOWN &
    (f = 0 | (nrfail < NRFAIL & nand[f].st = WRITTEN & nand[f].host))
  ==>
  begin
    if f != 0 then nrfail := nrfail + 1; endif;
    rebuild(f);
  endrule;
endruleset;

rule "rebuild applies next scanned number"
  phase = PH_STEP6 & jopen_n < RPP & exists s: seq_t do !isundefined(arr[s].k) endexists
==>
var s: seq_t; found: boolean;
begin
  found := false;
  for t: seq_t do
    if !found & !isundefined(arr[t].k) then
      s := t;
      found := true;
    endif;
  endfor;
  if arr[s].k = A_WRITE then
    map[arr[s].lba] := arr[s].ppa;
    append(JR_DELTA, arr[s].lba, arr[s].ppa);
  else
    map[arr[s].lba] := 0;
    append(JR_DEALLOC, arr[s].lba, s);
    lastdealpg := jnext;
  endif;
  undefine arr[s];
end;

rule "rebuild walk ends"
  phase = PH_STEP6 & forall s: seq_t do isundefined(arr[s].k) endforall
==>
begin
  undefine arr;
  phase := PH_HOLD;
  if jopen_n > 0 then
    rwait := jnext;
  elsif jnext > 0 then
    rwait := jnext - 1;
  else
    rwait := NPAGE;
  endif;
end;

rule "enable"
  phase = PH_HOLD & (!REBUILD_HOLDS_SLOW | rwait = NPAGE | frontier() > rwait)
==>
var p: ppa_t;
begin
  for l: lba_t do
    p := map[l];
    if p = 0 then
      if fseq[l] != 0 & dmax[l] < fseq[l] & !lost[l] then
        error "flushed write lost after rebuild";
      endif;
      exp[l].mapped := false;
      undefine exp[l].gseq;
      lastack[l] := 0;
    else
      if nand[p].st != WRITTEN then error "rebuilt entry points to an unwritten page"; endif;
      if nand[p].lba != l then error "rebuilt entry points to another LBA's data"; endif;
      if nand[p].gseq < fseq[l] & !lost[l] then error "rebuilt entry older than a flushed write"; endif;
      exp[l].mapped := true;
      exp[l].gseq := nand[p].gseq;
      lastack[l] := nand[p].gseq;
    endif;
  endfor;
  undefine rslow;
  undefine rscan;
  undefine rwait;
  phase := PH_RUN;
end;

-- nothing left to do, or the journal space of the model is used up

rule "quiescent"
  phase != PH_DOWN & (jnext = NPAGE | jwp + jqn > NJLOC) |
  phase = PH_RUN & gc_st = GC_IDLE & !ckp_busy & fl_st = FL_IDLE & jfly = 0 & jqn = 0 &
  forall i: unit_t do u[i].st = U_NONE | u[i].st = U_DONE | u[i].st = U_DROP endforall &
  forall p: rppa_t do g[p].st = G_NONE endforall
==>
begin
  tick := !tick;
end;

-- properties

invariant "every LBA reads its last committed write"
  phase = PH_RUN ->
  forall l: lba_t do
    (exp[l].mapped ->
      (map[l] != 0 & nand[map[l]].st = WRITTEN & nand[map[l]].lba = l &
       nand[map[l]].gseq = exp[l].gseq)) &
    (!exp[l].mapped -> map[l] = 0)
  endforall;

invariant "no two LBAs own one slot"
  phase != PH_DOWN ->
  forall a: lba_t do forall b: lba_t do
    (a != b & map[a] != 0) -> map[a] != map[b]
  endforall endforall;
