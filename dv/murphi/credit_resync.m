-- credit and resynchronization messages of one egress port shared by two IMs

const
  IMS: 2;
  CREDITS: 2;
  BUS_DEPTH: 3;
  EPOCHS: 4;

type
  im_t: 0..IMS-1;
  count_t: 0..CREDITS;
  epoch_t: 0..EPOCHS-1;
  message_t: record
    reply: boolean;
    source: im_t;
    epoch: epoch_t;
    count: count_t;
  end;

var
  credits: array [im_t] of count_t;
  reserved: array [im_t] of count_t;
  in_link: array [im_t] of count_t;
  frozen: array [im_t] of boolean;
  im_epoch: array [im_t] of epoch_t;
  occupancy: array [im_t] of count_t;
  pending: array [im_t] of count_t;
  om_epoch: epoch_t;
  resync_epoch: epoch_t;
  resync_active: boolean;
  snapshot_done: boolean;
  resync_request: boolean;
  bus: array [0..BUS_DEPTH-1] of message_t;
  bus_count: 0..BUS_DEPTH;

function next_epoch(e: epoch_t): epoch_t;
begin
  if e = EPOCHS-1 then return 0; else return e+1; endif;
end;

procedure push(m: message_t);
begin
  assert bus_count < BUS_DEPTH "credit bus overflow";
  bus[bus_count] := m;
  bus_count := bus_count + 1;
end;

procedure pop();
begin
  for k: 0..BUS_DEPTH-2 do
    bus[k] := bus[k+1];
  endfor;
  undefine bus[BUS_DEPTH-1];
  bus_count := bus_count - 1;
end;

function messages_in_flight(i: im_t): 0..BUS_DEPTH*CREDITS;
var total: 0..BUS_DEPTH*CREDITS;
begin
  total := 0;
  for k: 0..BUS_DEPTH-1 do
    if k < bus_count then
      if !bus[k].reply & bus[k].source = i & bus[k].epoch = im_epoch[i] then
        total := total + bus[k].count;
      endif;
    endif;
  endfor;
  return total;
end;

function reply_in_flight(): boolean;
begin
  for k: 0..BUS_DEPTH-1 do
    if k < bus_count then
      if bus[k].reply & bus[k].epoch = resync_epoch then return true; endif;
    endif;
  endfor;
  return false;
end;

ruleset i: im_t do

  rule "phase-1 match reserves a credit"
    credits[i] > 0 & !frozen[i] & reserved[i] < CREDITS
  ==>
    credits[i] := credits[i] - 1;
    reserved[i] := reserved[i] + 1;
  endrule;

  rule "phase 2 lost, credit returned"
    reserved[i] > 0
  ==>
    reserved[i] := reserved[i] - 1;
    credits[i] := credits[i] + 1;
  endrule;

  rule "phase 2 granted, cell sent"
    reserved[i] > 0
  ==>
    reserved[i] := reserved[i] - 1;
    in_link[i] := in_link[i] + 1;
  endrule;

  rule "cell lands in the OM"
    in_link[i] > 0
  ==>
    in_link[i] := in_link[i] - 1;
    assert occupancy[i] < CREDITS "OM holds more than the pair's reservation";
    occupancy[i] := occupancy[i] + 1;
  endrule;

  rule "egress frees a cell"
    occupancy[i] > 0
  ==>
    occupancy[i] := occupancy[i] - 1;
    pending[i] := pending[i] + 1;
  endrule;

  rule "OM sends pending credits"
    pending[i] > 0 & bus_count < BUS_DEPTH
  ==>
  var m: message_t;
  begin
    m.reply := false;
    m.source := i;
    m.epoch := om_epoch;
    m.count := pending[i];
    push(m);
    pending[i] := 0;
  endrule;

endruleset;

rule "IM receives the bus head"
  bus_count > 0
==>
var m: message_t;
begin
  m := bus[0];
  pop();
  if m.reply then
    if frozen[m.source] & m.epoch = im_epoch[m.source] then
      credits[m.source] := CREDITS - m.count;
      frozen[m.source] := false;
    endif;
  else
    if !frozen[m.source] & m.epoch = im_epoch[m.source] then
      assert credits[m.source] + m.count <= CREDITS "credits above the reservation";
      credits[m.source] := credits[m.source] + m.count;
    endif;
  endif;
endrule;

rule "bus head corrupted, dropped and resync requested"
  bus_count > 0
==>
begin
  pop();
  resync_request := true;
endrule;

rule "resync starts at the agreed slot"
  (resync_request | !resync_active)
==>
begin
  resync_request := false;
  resync_epoch := next_epoch(resync_epoch);
  resync_active := true;
  snapshot_done := false;
  for i: im_t do
    frozen[i] := true;
    im_epoch[i] := resync_epoch;
  endfor;
endrule;

rule "OM snapshot once every granted cell has landed"
  resync_active & !snapshot_done & bus_count + IMS <= BUS_DEPTH
==>
var m: message_t;
begin
  -- frozen VOQs make no new match; matches before the freeze finish phase 2 first
  if forall i: im_t do reserved[i] = 0 & in_link[i] = 0 endforall then
    om_epoch := resync_epoch;
    for i: im_t do
      pending[i] := 0;
      m.reply := true;
      m.source := i;
      m.epoch := resync_epoch;
      m.count := occupancy[i];
      push(m);
    endfor;
    snapshot_done := true;
  endif;
endrule;

rule "resync complete"
  resync_active & snapshot_done & forall i: im_t do !frozen[i] endforall
==>
  resync_active := false;
endrule;

rule "reply timeout restarts the resync"
  resync_active & snapshot_done & !reply_in_flight()
  & exists i: im_t do frozen[i] endexists
==>
  resync_request := true;
endrule;

startstate
begin
  for i: im_t do
    credits[i] := CREDITS;
    reserved[i] := 0;
    in_link[i] := 0;
    frozen[i] := false;
    im_epoch[i] := 0;
    occupancy[i] := 0;
    pending[i] := 0;
  endfor;
  om_epoch := 0;
  resync_epoch := 0;
  resync_active := false;
  snapshot_done := false;
  resync_request := false;
  bus_count := 0;
  undefine bus;
endstartstate;

invariant "credit conservation outside a resync"
  resync_active | resync_request |
  forall i: im_t do
    credits[i] + reserved[i] + in_link[i] + occupancy[i] + pending[i] + messages_in_flight(i) = CREDITS
  endforall;

invariant "credits never above the reservation"
  forall i: im_t do credits[i] + reserved[i] + in_link[i] <= CREDITS endforall;
