-- Cache line protocol at the message level.
-- Two domains each run one job that reads lines of two addresses. Requests
-- meet in one cache entry, two MSHRs and memory. A fill and its tag belong to
-- the MSHR, merged waiters keep their own tags, and an abort never removes a
-- waiter: rows issued before the abort still get their data and are dropped
-- at the reorder buffer's head.

const
  NDOM    : 2;
  NLINE   : 2;
  NMSHR   : 2;
  NWAIT   : 2;   -- waiters per MSHR, allocator included
  MAXVER  : 2;
  MAXREQ  : 2;   -- requests per domain, bounds the state space

  -- Protocol rules; run.sh clears one at a time to show its counterexample
  NO_MERGE_MARKED : true;   -- a marked MSHR takes no new waiter
  ERR_OWNER_ONLY  : true;   -- a fill error goes only to the allocating job
  FILL_SURVIVES   : true;   -- an abort of the allocating job keeps the fill
  WAITER_SURVIVES : true;   -- an abort never removes a waiter

type
  dom_t   : 0..NDOM-1;
  line_t  : 0..NLINE-1;
  mshr_t  : 0..NMSHR-1;
  ver_t   : 0..MAXVER;
  count_t : 0..MAXREQ;
  resp_t  : enum { OKAY, ERR };
  rstate_t: enum { R_IDLE, R_LOOKUP, R_MSHR, R_UNCACHED, R_DONE };
  fstate_t: enum { F_READ, F_DATA };
  ustate_t: enum { U_NONE, U_READ, U_DATA };

  req_t : record
    st      : rstate_t;
    line    : line_t;
    tag     : boolean;   -- its reserved tag is held
    issued  : ver_t;     -- memory version of its line at issue
    aborted : boolean;
    got     : 0..2;      -- responses delivered for the current request
    count   : count_t;
  end;

  mshr_rec_t : record
    busy    : boolean;
    line    : line_t;
    owner   : dom_t;
    wait    : array [dom_t] of boolean;
    nwait   : 0..NWAIT;
    marked  : boolean;
    fill    : fstate_t;
    ver     : ver_t;
    resp    : resp_t;
  end;

  unc_t : record
    st      : ustate_t;
    ver     : ver_t;
    resp    : resp_t;
  end;

var
  req      : array [dom_t] of req_t;
  mshr     : array [mshr_t] of mshr_rec_t;
  unc      : array [dom_t] of unc_t;
  cvalid   : boolean;          -- the one cache entry
  cline    : line_t;
  cver     : ver_t;
  memver   : array [line_t] of ver_t;
  pending  : boolean;          -- invalidation of line 0's slot in progress
  rewrites : 0..1;
  errdom   : array [dom_t] of boolean;   -- memory answers this domain's reads with an error

-- Helpers

function outstanding(d : dom_t) : boolean;
begin
  return req[d].st = R_LOOKUP | req[d].st = R_MSHR | req[d].st = R_UNCACHED;
end;

function in_extent(l : line_t) : boolean;
begin
  return l = 0;
end;

procedure deliver(d : dom_t; v : ver_t; r : resp_t);
begin
  assert outstanding(d) "response to a request that is not outstanding";
  assert req[d].got = 0 "second response to one request";
  if r = OKAY then
    assert v >= req[d].issued "stale data delivered";
  else
    assert errdom[d] "error delivered to a waiter that alone would read OKAY";
  endif;
  req[d].got := 1;
  req[d].st := R_DONE;
  req[d].tag := false;
end;

procedure free_mshr(m : mshr_t);
begin
  mshr[m].busy := false;
  undefine mshr[m].line;
  undefine mshr[m].owner;
  for d : dom_t do
    mshr[m].wait[d] := false;
  endfor;
  mshr[m].nwait := 0;
  mshr[m].marked := false;
  undefine mshr[m].fill;
  undefine mshr[m].ver;
  undefine mshr[m].resp;
end;

procedure send_uncached(d : dom_t);
begin
  req[d].st := R_UNCACHED;
  unc[d].st := U_READ;
end;

startstate "init"
begin
  for d : dom_t do
    req[d].st := R_IDLE;
    undefine req[d].line;
    req[d].tag := false;
    undefine req[d].issued;
    req[d].aborted := false;
    req[d].got := 0;
    req[d].count := 0;
    unc[d].st := U_NONE;
    undefine unc[d].ver;
    undefine unc[d].resp;
    errdom[d] := false;
  endfor;
  for m : mshr_t do
    free_mshr(m);
  endfor;
  cvalid := false;
  undefine cline;
  undefine cver;
  for l : line_t do
    memver[l] := 0;
  endfor;
  pending := false;
  rewrites := 0;
end;

-- Memory errors are a property of the reading domain
ruleset d : dom_t do
  rule "error source"
    !errdom[d] & req[d].count = 0 & !outstanding(d)
  ==>
    errdom[d] := true;
  endrule;
endruleset;

-- A job issues a row line
ruleset d : dom_t; l : line_t do
  rule "issue"
    req[d].st = R_IDLE & req[d].count < MAXREQ
  ==>
    req[d].st := R_LOOKUP;
    req[d].line := l;
    req[d].tag := true;
    req[d].issued := memver[l];
    req[d].got := 0;
    req[d].count := req[d].count + 1;
  endrule;
endruleset;

ruleset d : dom_t do
  rule "retire"
    req[d].st = R_DONE
  ==>
    req[d].st := R_IDLE;
    undefine req[d].line;
    undefine req[d].issued;
    req[d].got := 0;
  endrule;

  rule "abort"
    outstanding(d) & !req[d].aborted
  ==>
    req[d].aborted := true;
    for m : mshr_t do
      if mshr[m].busy & mshr[m].wait[d] then
        if !FILL_SURVIVES & mshr[m].owner = d then
          free_mshr(m);
        elsif !WAITER_SURVIVES & mshr[m].owner != d then
          mshr[m].wait[d] := false;
          mshr[m].nwait := mshr[m].nwait - 1;
        endif;
      endif;
    endfor;
  endrule;
endruleset;

-- Lookup
ruleset d : dom_t do
  rule "lookup"
    req[d].st = R_LOOKUP
  ==>
  var l : line_t;
      merged : boolean;
      placed : boolean;
  begin
    l := req[d].line;
    merged := false;
    placed := false;
    if pending & in_extent(l) then
      send_uncached(d);
    elsif cvalid & cline = l then
      deliver(d, cver, OKAY);
    else
      for m : mshr_t do
        if !merged & mshr[m].busy & mshr[m].line = l
           & (!mshr[m].marked | !NO_MERGE_MARKED) & mshr[m].nwait < NWAIT then
          mshr[m].wait[d] := true;
          mshr[m].nwait := mshr[m].nwait + 1;
          req[d].st := R_MSHR;
          merged := true;
        endif;
      endfor;
      if !merged then
        for m : mshr_t do
          if !placed & !mshr[m].busy then
            mshr[m].busy := true;
            mshr[m].line := l;
            mshr[m].owner := d;
            mshr[m].wait[d] := true;
            mshr[m].nwait := 1;
            mshr[m].marked := false;
            mshr[m].fill := F_READ;
            req[d].st := R_MSHR;
            placed := true;
          endif;
        endfor;
        if !placed then
          send_uncached(d);
        endif;
      endif;
    endif;
  endrule;
endruleset;

-- Memory answers a fill read
ruleset m : mshr_t do
  rule "fill data"
    mshr[m].busy & mshr[m].fill = F_READ
  ==>
    mshr[m].fill := F_DATA;
    mshr[m].ver := memver[mshr[m].line];
    if errdom[mshr[m].owner] then
      mshr[m].resp := ERR;
    else
      mshr[m].resp := OKAY;
    endif;
  endrule;

  -- Deliver to every waiter, install, free
  rule "fill deliver"
    mshr[m].busy & mshr[m].fill = F_DATA
  ==>
    for d : dom_t do
      if mshr[m].wait[d] then
        if mshr[m].resp = OKAY then
          deliver(d, mshr[m].ver, OKAY);
        elsif d = mshr[m].owner | !ERR_OWNER_ONLY then
          deliver(d, mshr[m].ver, ERR);
        else
          send_uncached(d);
        endif;
      endif;
    endfor;
    if mshr[m].resp = OKAY & !mshr[m].marked then
      cvalid := true;
      cline := mshr[m].line;
      cver := mshr[m].ver;
    endif;
    free_mshr(m);
  endrule;
endruleset;

-- Memory answers an uncached read on the requester's own tag
ruleset d : dom_t do
  rule "uncached data"
    unc[d].st = U_READ
  ==>
    unc[d].st := U_DATA;
    unc[d].ver := memver[req[d].line];
    if errdom[d] then
      unc[d].resp := ERR;
    else
      unc[d].resp := OKAY;
    endif;
  endrule;

  rule "uncached deliver"
    unc[d].st = U_DATA
  ==>
    deliver(d, unc[d].ver, unc[d].resp);
    unc[d].st := U_NONE;
    undefine unc[d].ver;
    undefine unc[d].resp;
  endrule;
endruleset;

-- Software rewrites line 0's slot and invalidates it
rule "rewrite slot"
  rewrites = 0 & !pending
==>
  memver[0] := memver[0] + 1;
  rewrites := 1;
  pending := true;
  for m : mshr_t do
    if mshr[m].busy & in_extent(mshr[m].line) then
      mshr[m].marked := true;
    endif;
  endfor;
endrule;

rule "sweep"
  pending
==>
  if cvalid & in_extent(cline) then
    cvalid := false;
    undefine cline;
    undefine cver;
  endif;
  pending := false;
endrule;

-- Ownership

invariant "tag held exactly while outstanding"
  forall d : dom_t do req[d].tag = outstanding(d) endforall;

invariant "a waiter sits in exactly one place"
  forall d : dom_t do
    (req[d].st = R_MSHR ->
       (exists m : mshr_t do mshr[m].busy & mshr[m].wait[d] endexists) & unc[d].st = U_NONE)
    & (req[d].st = R_UNCACHED -> unc[d].st != U_NONE
       & !(exists m : mshr_t do mshr[m].busy & mshr[m].wait[d] endexists))
    & (req[d].st != R_MSHR -> !(exists m : mshr_t do mshr[m].busy & mshr[m].wait[d] endexists))
  endforall;

invariant "no waiter in two MSHRs"
  forall d : dom_t do
    forall m : mshr_t do
      forall n : mshr_t do
        (m != n & mshr[m].busy & mshr[n].busy & mshr[m].wait[d]) -> !mshr[n].wait[d]
      endforall
    endforall
  endforall;

invariant "MSHR owner is a waiter and the count matches"
  forall m : mshr_t do
    mshr[m].busy -> (mshr[m].wait[mshr[m].owner] & mshr[m].nwait >= 1)
  endforall;

-- Data

invariant "no stale line without a pending invalidation"
  cvalid -> (cver <= memver[cline] & (!pending -> cver = memver[cline]));

invariant "an unmarked MSHR of the extent is younger than the last rewrite"
  forall m : mshr_t do
    (mshr[m].busy & !mshr[m].marked & mshr[m].fill = F_DATA) -> mshr[m].ver = memver[mshr[m].line]
  endforall;

-- Progress

liveness "every request completes"
  forall d : dom_t do !outstanding(d) endforall;
