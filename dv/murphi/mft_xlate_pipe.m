-- cycle model of the translation miss path: miss entries, attached requests, write-hold buffer

const
  NBEAT: 2;
  EPB: 2;
  NENT: 3;
  NVAL: 2;
  NMISS: 2;
  NHOLD: 1;
  NATT: 2;
  NREQ: 3;

  -- the second stage compares again against tables changed in the last cycle
  S2_RECHECK: true;

type
  beat_t: 0..NBEAT-1;
  epos_t: 0..EPB-1;
  ent_t: 0..NENT-1;
  val_t: 0..NVAL-1;
  miss_t: 0..NMISS-1;
  hold_t: 0..NHOLD-1;
  att_t: 0..NATT-1;
  attn_t: 0..NATT;
  tag_t: 0..NREQ;

  op_t: enum { OP_LOOKUP, OP_UPDATE, OP_CAS };
  req_t: record
    ent: ent_t;
    op: op_t;
    a: val_t;
    b: val_t;
    serial: tag_t;
    expect: val_t;
  end;

  where_t: enum { W_NONE, W_MISS, W_HOLD };
  stage_t: record
    valid: boolean;
    req: req_t;
    where: where_t;
    idx: 0..1;
  end;

  line_t: array [epos_t] of val_t;
  miss_rec_t: record
    valid: boolean;
    beat: beat_t;
    back: boolean;
    data: line_t;
    changed: boolean;
    n: attn_t;
    q: array [att_t] of req_t;
  end;
  hold_rec_t: record
    valid: boolean;
    beat: beat_t;
    data: line_t;
    fly: boolean;
    landed: boolean;
    wdata: line_t;
    again: boolean;
  end;

var
  s1: stage_t;
  s2: stage_t;
  miss: array [miss_t] of miss_rec_t;
  hold: array [hold_t] of hold_rec_t;
  dram: array [beat_t] of line_t;
  nreq: tag_t;
  ref: array [ent_t] of val_t;
  issued: array [ent_t] of tag_t;
  emitted: array [ent_t] of tag_t;
  tick: boolean;

function beat_of(e: ent_t): beat_t;
begin
  return e / EPB;
end;

function pos_of(e: ent_t): epos_t;
begin
  return e % EPB;
end;

-- reference result of one request on a value
function result_of(r: req_t; cur: val_t): val_t;
begin
  return cur;
end;

function next_of(r: req_t; cur: val_t): val_t;
begin
  switch r.op
  case OP_LOOKUP: return cur;
  case OP_UPDATE: return r.a;
  case OP_CAS:
    if cur = r.a then return r.b; else return cur; endif;
  endswitch;
end;

procedure emit(r: req_t; cur: val_t);
begin
  if r.serial != emitted[r.ent] then error "results of one entry out of arrival order"; endif;
  if cur != r.expect then error "result differs from arrival-order reference"; endif;
  emitted[r.ent] := emitted[r.ent] + 1;
end;

-- table compare of the lookup stage
procedure compare(e: ent_t; var w: where_t; var i: 0..1);
begin
  w := W_NONE;
  undefine i;
  for h: hold_t do
    if hold[h].valid then
      if hold[h].beat = beat_of(e) then w := W_HOLD; i := h; endif;
    endif;
  endfor;
  for m: miss_t do
    if miss[m].valid then
      if miss[m].beat = beat_of(e) then
        if w != W_NONE then error "beat owned by a miss entry and the hold buffer"; endif;
        w := W_MISS;
        i := m;
      endif;
    endif;
  endfor;
end;

function free_miss(): 0..NMISS;
begin
  for m: miss_t do
    if !miss[m].valid then return m; endif;
  endfor;
  return NMISS;
end;

function free_hold(): 0..NHOLD;
begin
  for h: hold_t do
    if !hold[h].valid then return h; endif;
  endfor;
  return NHOLD;
end;

procedure clear_miss(m: miss_t);
begin
  undefine miss[m];
  miss[m].valid := false;
end;

procedure clear_hold(h: hold_t);
begin
  undefine hold[h];
  hold[h].valid := false;
end;

procedure clear_stage(var s: stage_t);
begin
  undefine s;
  s.valid := false;
end;

-- one clock: an optional new request and at most one DRAM event
-- d = 0 none, 1..NMISS read data returns, then write lands, then write response
ruleset e: ent_t; o: op_t; a: val_t; b: val_t; go: boolean; d: 0..NMISS + 2 * NHOLD do
  rule "cycle"
    (go -> (nreq < NREQ & (o = OP_LOOKUP -> (a = 0 & b = 0)) & (o = OP_UPDATE -> b = 0))) &
    (!go -> (e = 0 & o = OP_LOOKUP & a = 0 & b = 0)) &
    (d >= 1 & d <= NMISS -> (miss[d - 1].valid & !miss[d - 1].back)) &
    (d > NMISS & d <= NMISS + NHOLD -> (hold[d - NMISS - 1].valid & hold[d - NMISS - 1].fly & !hold[d - NMISS - 1].landed)) &
    (d > NMISS + NHOLD -> (hold[d - NMISS - NHOLD - 1].valid & hold[d - NMISS - NHOLD - 1].fly & hold[d - NMISS - NHOLD - 1].landed))
  ==>
  var
    w: where_t;
    i: 0..1;
    m: 0..NMISS;
    h: 0..NHOLD;
    s2_done: boolean;
    s2_target: 0..NMISS;
    cur: val_t;
    nxt: val_t;
    r: req_t;
    hd: hold_t;
    w1: where_t;
    i1: 0..1;
  begin
    -- stage 1 compares against the tables as they stand at the clock edge
    if s1.valid then compare(s1.req.ent, w1, i1); endif;

    -- stage 2 acts on the stage 1 compare, stalling when it cannot
    s2_done := !s2.valid;
    s2_target := NMISS;
    if s2.valid then
      w := s2.where;
      if w != W_NONE then i := s2.idx; endif;
      if S2_RECHECK then compare(s2.req.ent, w, i); endif;
      r := s2.req;
      if w = W_HOLD then
        if !hold[i].valid then error "request served from a freed hold entry"; endif;
        cur := hold[i].data[pos_of(r.ent)];
        emit(r, cur);
        nxt := next_of(r, cur);
        if nxt != cur then
          hold[i].data[pos_of(r.ent)] := nxt;
          hold[i].again := true;
        endif;
        s2_done := true;
      elsif w = W_MISS then
        if !miss[i].valid then error "request attached to a freed miss entry"; endif;
        if miss[i].n < NATT then
          miss[i].q[miss[i].n] := r;
          miss[i].n := miss[i].n + 1;
          s2_done := true;
          s2_target := i;
        endif;
      else
        m := free_miss();
        if m < NMISS then
          miss[m].valid := true;
          miss[m].beat := beat_of(r.ent);
          miss[m].back := false;
          miss[m].changed := false;
          miss[m].n := 1;
          miss[m].q[0] := r;
          s2_done := true;
          s2_target := m;
        endif;
      endif;
    endif;

    -- miss entries that have their data apply one attached request per cycle
    for x: miss_t do
      if miss[x].valid then
        if miss[x].back then
          if miss[x].n > 0 then
            r := miss[x].q[0];
            cur := miss[x].data[pos_of(r.ent)];
            emit(r, cur);
            nxt := next_of(r, cur);
            if nxt != cur then
              miss[x].data[pos_of(r.ent)] := nxt;
              miss[x].changed := true;
            endif;
            for k: att_t do
              if k + 1 < miss[x].n then miss[x].q[k] := miss[x].q[k + 1]; endif;
            endfor;
            undefine miss[x].q[miss[x].n - 1];
            miss[x].n := miss[x].n - 1;
          elsif s2_target != x then
            -- an entry is freed only in a cycle with no new attach
            if !miss[x].changed then
              clear_miss(x);
            else
              h := free_hold();
              if h < NHOLD then
                hold[h].valid := true;
                hold[h].beat := miss[x].beat;
                hold[h].data := miss[x].data;
                hold[h].fly := true;
                hold[h].landed := false;
                hold[h].wdata := miss[x].data;
                hold[h].again := false;
                clear_miss(x);
              endif;
            endif;
          endif;
        endif;
      endif;
    endfor;

    -- dram event
    if d >= 1 & d <= NMISS then
      miss[d - 1].back := true;
      miss[d - 1].data := dram[miss[d - 1].beat];
    elsif d > NMISS & d <= NMISS + NHOLD then
      hd := d - NMISS - 1;
      dram[hold[hd].beat] := hold[hd].wdata;
      hold[hd].landed := true;
    elsif d > NMISS + NHOLD then
      hd := d - NMISS - NHOLD - 1;
      if hold[hd].again then
        hold[hd].again := false;
        hold[hd].landed := false;
        hold[hd].wdata := hold[hd].data;
      else
        clear_hold(hd);
      endif;
    endif;

    -- stage 1 moves on when stage 2 took its request
    if s2_done then
      if s1.valid then
        s2 := s1;
        s2.where := w1;
        if w1 = W_NONE then undefine s2.idx; else s2.idx := i1; endif;
        clear_stage(s1);
      else
        clear_stage(s2);
      endif;
      if go then
        s1.valid := true;
        s1.req.ent := e;
        s1.req.op := o;
        s1.req.a := a;
        s1.req.b := b;
        s1.req.serial := issued[e];
        s1.req.expect := ref[e];
        issued[e] := issued[e] + 1;
        ref[e] := next_of(s1.req, ref[e]);
        nreq := nreq + 1;
      endif;
    endif;
  endrule;
endruleset;

rule "idle"
  nreq = NREQ & !s1.valid & !s2.valid &
  forall m: miss_t do !miss[m].valid endforall &
  forall h: hold_t do !hold[h].valid endforall
==>
begin
  for x: ent_t do
    if dram[beat_of(x)][pos_of(x)] != ref[x] then error "DRAM differs from the reference after the traffic"; endif;
    if emitted[x] != issued[x] then error "request without a result"; endif;
  endfor;
  tick := !tick;
endrule;

startstate
  clear_stage(s1);
  clear_stage(s2);
  for m: miss_t do clear_miss(m); endfor;
  for h: hold_t do clear_hold(h); endfor;
  for x: beat_t do
    for y: epos_t do dram[x][y] := 0; endfor;
  endfor;
  nreq := 0;
  for x: ent_t do
    ref[x] := 0;
    issued[x] := 0;
    emitted[x] := 0;
  endfor;
  tick := false;
endstartstate;

invariant "a beat has at most one miss entry"
  forall m: miss_t do forall n: miss_t do
    (m != n & miss[m].valid & miss[n].valid) -> miss[m].beat != miss[n].beat
  endforall endforall;

invariant "a held beat has no miss entry"
  forall m: miss_t do forall h: hold_t do
    (miss[m].valid & hold[h].valid) -> miss[m].beat != hold[h].beat
  endforall endforall;
