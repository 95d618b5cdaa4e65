-- slot pipeline of the VOQs of one group G(i,j) in one IM, slot by slot

const
  VOQS: 2;
  LINKS: 2;
  CREDITS: 2;
  CELLS: 3;
  OPEN_GRANTS: true;

type
  voq_t: 0..VOQS-1;
  link_t: 0..LINKS-1;
  choice_t: 0..VOQS;
  cell_t: 0..CELLS;
  credit_t: 0..CREDITS;
  mask_t: 0..3;

var
  occupancy: array [voq_t] of cell_t;
  inflight: array [voq_t] of cell_t;
  credits: array [voq_t] of credit_t;
  listed: array [voq_t] of cell_t;
  unwritten: array [voq_t] of cell_t;
  in_om: array [voq_t] of credit_t;
  sample: array [voq_t] of boolean;
  sample_free: array [voq_t] of cell_t;
  request: array [link_t] of choice_t;
  dispatch: array [link_t] of choice_t;

function bit(mask: mask_t; position: 0..1): boolean;
begin
  if position = 0 then return mask % 2 = 1; else return mask >= 2; endif;
end;

ruleset early: mask_t; arrivals: mask_t; grants: mask_t; opens: mask_t; frees: mask_t;
        match0: choice_t; match1: choice_t do
  rule "slot"
    -- phase 1 chooses distinct eligible VOQs, or none
    (match0 = VOQS | sample[match0]) & (match1 = VOQS | sample[match1])
    & (match0 = VOQS | match0 != match1)
  ==>
  var
    next_dispatch: array [link_t] of choice_t;
    next_request: array [link_t] of choice_t;
    granted: array [voq_t] of boolean;
    open_free: array [voq_t] of cell_t;
    match: array [link_t] of choice_t;
    v: choice_t;
  begin
    match[0] := match0;
    match[1] := match1;

    -- data slot: readers pop the cells granted in the previous phase 2
    for l: link_t do
      if dispatch[l] != VOQS then
        v := dispatch[l];
        assert listed[v] > 0 "read of a cell whose write has not started";
        assert occupancy[v] > 0 & inflight[v] > 0 "dispatch beyond occupancy";
        listed[v] := listed[v] - 1;
        occupancy[v] := occupancy[v] - 1;
        inflight[v] := inflight[v] - 1;
        assert in_om[v] < CREDITS "OM above the pair's reservation";
        in_om[v] := in_om[v] + 1;
      endif;
    endfor;

    -- cells admitted in the previous slot start their writes in this one
    for w: voq_t do
      listed[w] := listed[w] + unwritten[w];
      unwritten[w] := 0;
    endfor;

    -- egress frees cells and their credits come back
    for w: voq_t do
      if bit(frees, w) & in_om[w] > 0 then
        in_om[w] := in_om[w] - 1;
        credits[w] := credits[w] + 1;
      endif;
    endfor;

    -- admissions early in the slot, before the open grants are decided
    for w: voq_t do
      if bit(early, w) & occupancy[w] < CELLS then
        occupancy[w] := occupancy[w] + 1;
        unwritten[w] := unwritten[w] + 1;
      endif;
    endfor;

    -- phase 2 of the previous matching
    for w: voq_t do
      granted[w] := false;
      open_free[w] := sample_free[w];
    endfor;
    for l: link_t do
      next_dispatch[l] := VOQS;
      if request[l] != VOQS then
        v := request[l];
        if bit(grants, l) then
          granted[v] := true;
          next_dispatch[l] := v;
        else
          inflight[v] := inflight[v] - 1;
          credits[v] := credits[v] + 1;
          open_free[v] := open_free[v] + 1;
        endif;
      endif;
    endfor;

    -- open grants on links whose request lost, lowest VOQ first, one cell each
    if OPEN_GRANTS then
      for l: link_t do
        if request[l] != VOQS & !bit(grants, l) & bit(opens, l) then
          v := VOQS;
          for w: voq_t do
            if v = VOQS & !granted[w] & open_free[w] > 0 & credits[w] > 0
               & occupancy[w] > inflight[w] then
              v := w;
            endif;
          endfor;
          if v != VOQS then
            granted[v] := true;
            if open_free[v] > 0 then
              open_free[v] := open_free[v] - 1;
            endif;
            inflight[v] := inflight[v] + 1;
            credits[v] := credits[v] - 1;
            next_dispatch[l] := v;
          endif;
        endif;
      endfor;
    endif;

    -- phase-1 matches of this slot, after the open grants
    for l: link_t do
      next_request[l] := VOQS;
      if match[l] != VOQS then
        v := match[l];
        if occupancy[v] > inflight[v] & credits[v] > 0 then
          inflight[v] := inflight[v] + 1;
          credits[v] := credits[v] - 1;
          next_request[l] := v;
        endif;
      endif;
    endfor;

    -- admissions late in the slot, still counted in its sample
    for w: voq_t do
      if bit(arrivals, w) & occupancy[w] < CELLS then
        occupancy[w] := occupancy[w] + 1;
        unwritten[w] := unwritten[w] + 1;
      endif;
    endfor;

    -- slot sample
    for w: voq_t do
      sample[w] := occupancy[w] > inflight[w] & credits[w] > 0;
      sample_free[w] := occupancy[w] - inflight[w];
    endfor;

    for l: link_t do
      dispatch[l] := next_dispatch[l];
      request[l] := next_request[l];
    endfor;
  endrule;
endruleset;

startstate
begin
  for w: voq_t do
    occupancy[w] := 0;
    inflight[w] := 0;
    credits[w] := CREDITS;
    listed[w] := 0;
    unwritten[w] := 0;
    in_om[w] := 0;
    sample[w] := false;
    sample_free[w] := 0;
  endfor;
  for l: link_t do
    request[l] := VOQS;
    dispatch[l] := VOQS;
  endfor;
endstartstate;

invariant "credits conserved per pair"
  forall w: voq_t do credits[w] + inflight[w] + in_om[w] = CREDITS endforall;

invariant "in flight never above occupancy"
  forall w: voq_t do inflight[w] <= occupancy[w] endforall;

invariant "one cell of a VOQ per data slot"
  forall l: link_t do forall k: link_t do
    l = k | dispatch[l] = VOQS | dispatch[l] != dispatch[k]
  endforall endforall;
