-- Cache lookup pipeline, cycle by cycle.
-- One set of two ways, two line addresses, two MSHRs and two domains. A
-- lookup reads the tag RAM in stage 0 and decides in stage 1 from the read
-- tags, the valid flops and the MSHR table. The tag RAM has one read and one
-- write port and returns old contents for a same-cycle write. The pipeline
-- has exactly three bypasses: the install of the previous cycle overrides the
-- tags read in stage 0 (hit under fill), a merge into an MSHR whose fill
-- arrives in the same cycle joins that fill (merge during install), and a
-- lookup inside an extent with an invalidation pending goes uncached.

const
  NDOM    : 2;
  NLINE   : 2;
  NWAY    : 2;
  NMSHR   : 2;
  MAXVER  : 2;
  MAXREQ  : 2;

  FILL_BYPASS  : true;
  MERGE_BYPASS : true;
  INVAL_BYPASS : true;

type
  dom_t   : 0..NDOM-1;
  line_t  : 0..NLINE-1;
  way_t   : 0..NWAY-1;
  mshr_t  : 0..NMSHR-1;
  ver_t   : 0..MAXVER;
  count_t : 0..MAXREQ;
  rstate_t: enum { R_IDLE, R_PIPE, R_MSHR, R_UNCACHED, R_DONE };

  -- Cycle inputs, 0 meaning none
  newreq_t: 0..NDOM*NLINE;
  fillin_t: 0..NMSHR;
  uncin_t : 0..NDOM;

  mshr_rec_t : record
    busy    : boolean;
    line    : line_t;
    owner   : dom_t;
    wait    : array [dom_t] of boolean;
    marked  : boolean;
  end;

var
  -- Requesters
  rst      : array [dom_t] of rstate_t;
  rline    : array [dom_t] of line_t;
  rissued  : array [dom_t] of ver_t;
  rcount   : array [dom_t] of count_t;

  -- Stage registers
  s0_valid : boolean;
  s0_dom   : dom_t;
  s1_valid : boolean;
  s1_dom   : dom_t;
  s1_tag   : array [way_t] of line_t;

  -- Tag store
  tagram   : array [way_t] of line_t;
  verram   : array [way_t] of ver_t;
  valid    : array [way_t] of boolean;
  inst_valid : boolean;
  inst_way : way_t;
  inst_line: line_t;

  mshr     : array [mshr_t] of mshr_rec_t;

  memver   : array [line_t] of ver_t;
  pending  : boolean;
  rewrites : 0..1;

function in_extent(l : line_t) : boolean;
begin
  return l = 0;
end;

function allowed(d : dom_t; w : way_t) : boolean;
begin
  -- Domain 0 may install only into way 0, domain 1 into both
  return d = 1 | w = 0;
end;

procedure deliver(d : dom_t; l : line_t; v : ver_t);
begin
  assert rst[d] = R_PIPE | rst[d] = R_MSHR | rst[d] = R_UNCACHED "response to a request that is not outstanding";
  assert l = rline[d] "data of another line delivered";
  assert v >= rissued[d] "stale data delivered";
  rst[d] := R_DONE;
end;

procedure free_mshr(m : mshr_t);
begin
  mshr[m].busy := false;
  undefine mshr[m].line;
  undefine mshr[m].owner;
  for d : dom_t do
    mshr[m].wait[d] := false;
  endfor;
  mshr[m].marked := false;
end;

startstate "init"
begin
  for d : dom_t do
    rst[d] := R_IDLE;
    undefine rline[d];
    undefine rissued[d];
    rcount[d] := 0;
  endfor;
  s0_valid := false;
  undefine s0_dom;
  s1_valid := false;
  undefine s1_dom;
  for w : way_t do
    undefine s1_tag[w];
    tagram[w] := 0;
    verram[w] := 0;
    valid[w] := false;
  endfor;
  inst_valid := false;
  undefine inst_way;
  undefine inst_line;
  for m : mshr_t do
    free_mshr(m);
  endfor;
  for l : line_t do
    memver[l] := 0;
  endfor;
  pending := false;
  rewrites := 0;
end;

-- One clock cycle. The inputs are a new request, a fill arriving for an MSHR
-- with its victim way, an uncached read returning, and a slot rewrite.
ruleset nr : newreq_t; fi : fillin_t; vw : way_t; ui : uncin_t; rw : boolean do
  rule "cycle"
    (nr = 0 | (rst[(nr - 1) / NLINE] = R_IDLE & rcount[(nr - 1) / NLINE] < MAXREQ
               & !(s0_valid & s0_dom = (nr - 1) / NLINE)))
    & (fi = 0 | (mshr[fi - 1].busy & allowed(mshr[fi - 1].owner, vw)))
    & (fi != 0 | vw = 0)
    & (ui = 0 | rst[ui - 1] = R_UNCACHED)
    & (!rw | (rewrites = 0 & !pending))
  ==>
  var tagnow  : array [way_t] of line_t;
      vernow  : array [way_t] of ver_t;
      validnow: array [way_t] of boolean;
      eff_tag : array [way_t] of line_t;
      hitway  : way_t;
      hit     : boolean;
      done1   : boolean;
      fm      : mshr_t;
      fline   : line_t;
      fver    : ver_t;
      fwait   : array [dom_t] of boolean;
      install : boolean;
      d       : dom_t;
      l       : line_t;
      sweep_ok: boolean;
  begin
    tagnow := tagram;
    vernow := verram;
    validnow := valid;
    sweep_ok := nr = 0 & !s0_valid;

    -- Fill arrival: capture before stage 1 edits the table
    if fi != 0 then
      fm := fi - 1;
      fline := mshr[fm].line;
      fver := memver[fline];
      fwait := mshr[fm].wait;
    endif;

    -- Stage 1 decision
    if s1_valid then
      d := s1_dom;
      l := rline[d];
      done1 := false;
      for w : way_t do
        if FILL_BYPASS & inst_valid & inst_way = w then
          eff_tag[w] := inst_line;
        else
          eff_tag[w] := s1_tag[w];
        endif;
      endfor;
      hit := false;
      for w : way_t do
        if !hit & validnow[w] & eff_tag[w] = l then
          hit := true;
          hitway := w;
        endif;
      endfor;
      if INVAL_BYPASS & pending & in_extent(l) then
        rst[d] := R_UNCACHED;
        done1 := true;
      elsif hit then
        -- The data RAM is read now, so it holds the way's current line
        deliver(d, tagnow[hitway], vernow[hitway]);
        done1 := true;
      endif;
      if !done1 then
        for m : mshr_t do
          if !done1 & mshr[m].busy & mshr[m].line = l & !mshr[m].marked then
            if fi != 0 & fm = m & !MERGE_BYPASS then
              -- The merge is written into an entry the fill frees this cycle
              rst[d] := R_MSHR;
            else
              mshr[m].wait[d] := true;
              rst[d] := R_MSHR;
              if fi != 0 & fm = m then
                fwait[d] := true;
              endif;
            endif;
            done1 := true;
          endif;
        endfor;
      endif;
      if !done1 then
        for m : mshr_t do
          if !done1 & !mshr[m].busy then
            mshr[m].busy := true;
            mshr[m].line := l;
            mshr[m].owner := d;
            mshr[m].wait[d] := true;
            mshr[m].marked := false;
            rst[d] := R_MSHR;
            done1 := true;
          endif;
        endfor;
      endif;
      if !done1 then
        rst[d] := R_UNCACHED;
      endif;
    endif;

    -- Fill delivery and install
    inst_valid := false;
    undefine inst_way;
    undefine inst_line;
    if fi != 0 then
      install := !mshr[fm].marked;
      for w : dom_t do
        if fwait[w] then
          deliver(w, fline, fver);
        endif;
      endfor;
      if install then
        tagram[vw] := fline;
        verram[vw] := fver;
        valid[vw] := true;
        inst_valid := true;
        inst_way := vw;
        inst_line := fline;
      endif;
      free_mshr(fm);
    endif;

    -- Uncached read on the requester's own tag
    if ui != 0 then
      deliver(ui - 1, rline[ui - 1], memver[rline[ui - 1]]);
    endif;

    -- Stage 0 to stage 1, tags as read before this cycle's write
    s1_valid := s0_valid;
    if s0_valid then
      s1_dom := s0_dom;
      s1_tag := tagnow;
    else
      undefine s1_dom;
      for w : way_t do
        undefine s1_tag[w];
      endfor;
    endif;

    -- New request into stage 0
    if nr != 0 then
      d := (nr - 1) / NLINE;
      l := (nr - 1) % NLINE;
      s0_valid := true;
      s0_dom := d;
      rst[d] := R_PIPE;
      rline[d] := l;
      rissued[d] := memver[l];
      rcount[d] := rcount[d] + 1;
    else
      s0_valid := false;
      undefine s0_dom;
    endif;

    -- Invalidation sweep in an idle lookup cycle
    if pending & sweep_ok then
      for w : way_t do
        if in_extent(tagnow[w]) then
          valid[w] := false;
        endif;
      endfor;
      pending := false;
    endif;

    -- Slot rewrite: memory changes and every MSHR of the extent is marked
    if rw then
      memver[0] := memver[0] + 1;
      rewrites := 1;
      pending := true;
      for m : mshr_t do
        if mshr[m].busy & in_extent(mshr[m].line) then
          mshr[m].marked := true;
        endif;
      endfor;
    endif;

    -- Finished requests return to idle
    for r : dom_t do
      if rst[r] = R_DONE then
        rst[r] := R_IDLE;
        undefine rline[r];
        undefine rissued[r];
      endif;
    endfor;
  endrule;
endruleset;

invariant "a line sits in at most one valid way"
  forall v : way_t do
    forall w : way_t do
      (v != w & valid[v] & valid[w]) -> tagram[v] != tagram[w]
    endforall
  endforall;

invariant "no stale line without a pending invalidation"
  forall w : way_t do
    (valid[w] & !pending) -> verram[w] = memver[tagram[w]]
  endforall;

invariant "an MSHR waiter is in a busy MSHR"
  forall d : dom_t do
    rst[d] = R_MSHR -> exists m : mshr_t do mshr[m].busy & mshr[m].wait[d] endexists
  endforall;

invariant "one MSHR per unmarked line"
  forall m : mshr_t do
    forall n : mshr_t do
      (m != n & mshr[m].busy & mshr[n].busy & !mshr[m].marked & !mshr[n].marked)
        -> mshr[m].line != mshr[n].line
    endforall
  endforall;

liveness "every request completes"
  forall d : dom_t do rst[d] = R_IDLE endforall;
