const
  TREES : 1;
  REGIONS : 2;
  SPILL : 1;
  ROWS : 1;
  ACTIONS : 2;
  EPOCHS : 4;
  INGRESS_DEPTH : 2;
  FLIGHT_DEPTH : 2;

  -- protocol rules, each set to the decided behaviour
  HOLD_CONTROL : true;
  RETIRING_STATE : true;
  DRAIN_AT_COMMIT : false;

  MASKS : 1 << TREES;

type
  tree_t : 0..TREES - 1;
  region_t : scalarset(REGIONS);
  entry_t : scalarset(SPILL);
  rows_t : 0..ROWS;
  action_t : 0..ACTIONS - 1;
  epoch_t : 0..EPOCHS - 1;
  bank_t : 0..1;
  mask_t : 0..MASKS - 1;

  -- an empty descriptor leaves its region undefined
  descriptor_t : record
    present : boolean;
    region : region_t;
  end;

  region_state_t : enum { FREE, ACTIVE, RETIRING, DRAINING };

  region_entry_t : record
    state : region_state_t;
    epoch : epoch_t;
    pending : rows_t;
  end;

  descriptor_set_t : record
    bank : array [bank_t] of descriptor_t;
    select : bank_t;
    armed : boolean;
  end;

  spill_entry_t : record
    active : boolean;
    shadow : boolean;
    draining : boolean;
    epoch : epoch_t;
  end;

  version_t : record
    tree : array [tree_t] of descriptor_t;
    spill : array [entry_t] of boolean;
    default_action : action_t;
    epoch : epoch_t;
  end;

  message_kind_t : enum { KEY, APPLY };

  ingress_message_t : record
    kind : message_kind_t;
    mask : mask_t;
    spill : boolean;
    installs : version_t;
  end;

  flight_key_t : record
    tree : array [tree_t] of descriptor_t;
    spill : array [entry_t] of boolean;
    epoch : epoch_t;
  end;

var
  -- design state
  region : array [tree_t] of array [region_t] of region_entry_t;
  descriptor : array [tree_t] of descriptor_set_t;
  spill : array [entry_t] of spill_entry_t;
  default_live : action_t;
  default_shadow : action_t;
  epoch : epoch_t;
  control_blocked : boolean;

  -- keys and commits on their way to the root, keys past it
  ingress : array [0..INGRESS_DEPTH - 1] of ingress_message_t;
  ingress_count : 0..INGRESS_DEPTH;
  flight : array [0..FLIGHT_DEPTH - 1] of flight_key_t;
  flight_count : 0..FLIGHT_DEPTH;

  -- image write held at the head of the address channel
  write_tree : tree_t;
  write_region : region_t;

  -- reference: what the host staged and committed, what keys must see
  staged_tree : array [tree_t] of descriptor_t;
  staged_spill : array [entry_t] of boolean;
  staged_default : action_t;
  committed : version_t;
  visible : version_t;
  named_count : array [tree_t] of 0..2;

  -- host and key source have stopped for good
  quiet : boolean;

function in_mask(mask : mask_t; t : tree_t) : boolean;
begin
  return (mask >> t) % 2 = 1;
end;

function names(d : descriptor_t; r : region_t) : boolean;
begin
  return d.present & d.region = r;
end;

-- a descriptor that names the tree's current region keeps it
function same_region(fresh : descriptor_t; old : descriptor_t) : boolean;
begin
  return fresh.present & old.present & fresh.region = old.region;
end;

function older(key_epoch : epoch_t; mark : epoch_t) : boolean;
var
  distance : epoch_t;
begin
  distance := (mark + EPOCHS - key_epoch) % EPOCHS;
  return distance >= 1 & distance <= EPOCHS / 2;
end;

function within_window(newer : epoch_t; older_epoch : epoch_t) : boolean;
begin
  return (newer + EPOCHS - older_epoch) % EPOCHS < EPOCHS / 2;
end;

function older_key_in_flight(mark : epoch_t) : boolean;
begin
  for i := 0 to FLIGHT_DEPTH - 1 do
    if i < flight_count & older(flight[i].epoch, mark) then
      return true;
    endif;
  end;
  return false;
end;

function key_holds_region(t : tree_t; r : region_t) : boolean;
begin
  for i := 0 to FLIGHT_DEPTH - 1 do
    if i < flight_count & names(flight[i].tree[t], r) then
      return true;
    endif;
  end;
  return false;
end;

function key_holds_entry(e : entry_t) : boolean;
begin
  for i := 0 to FLIGHT_DEPTH - 1 do
    if i < flight_count & flight[i].spill[e] then
      return true;
    endif;
  end;
  return false;
end;

-- there is no clock here, so the bound on key lifetime is assumed by
-- letting a commit through only while every key in flight is less than
-- half the epoch range behind the epoch that the commit installs
function epoch_window_ok() : boolean;
begin
  for i := 0 to FLIGHT_DEPTH - 1 do
    if i < flight_count
       & !within_window((epoch + 1) % EPOCHS, flight[i].epoch) then
      return false;
    endif;
  end;
  return true;
end;

function commit_allowed(mask : mask_t; with_spill : boolean) : boolean;
var
  fresh : descriptor_t;
begin
  if mask = 0 & !with_spill then
    return false;
  endif;
  for t : tree_t do
    if in_mask(mask, t) then
      if !descriptor[t].armed then
        return false;
      endif;
      fresh := descriptor[t].bank[1 - descriptor[t].select];
      if fresh.present
         & !same_region(fresh, descriptor[t].bank[descriptor[t].select]) then
        if region[t][fresh.region].state != FREE
           | region[t][fresh.region].pending != 0 then
          return false;
        endif;
      endif;
    endif;
  end;
  return true;
end;

procedure pop_ingress();
begin
  for i := 0 to INGRESS_DEPTH - 2 do
    ingress[i] := ingress[i + 1];
  end;
  undefine ingress[INGRESS_DEPTH - 1];
  ingress_count := ingress_count - 1;
end;

procedure pop_flight();
begin
  for i := 0 to FLIGHT_DEPTH - 2 do
    flight[i] := flight[i + 1];
  end;
  undefine flight[FLIGHT_DEPTH - 1];
  flight_count := flight_count - 1;
end;

startstate "reset"
begin
  undefine region;
  undefine descriptor;
  for t : tree_t do
    for r : region_t do
      region[t][r].state := FREE;
      region[t][r].pending := 0;
    end;
    descriptor[t].bank[0].present := false;
    descriptor[t].bank[1].present := false;
    descriptor[t].select := 0;
    descriptor[t].armed := false;
    named_count[t] := 0;
  end;

  undefine spill;
  for e : entry_t do
    spill[e].active := false;
    spill[e].shadow := false;
    spill[e].draining := false;
  end;

  default_live := 0;
  default_shadow := 0;
  epoch := 0;
  control_blocked := false;

  undefine ingress;
  ingress_count := 0;
  undefine flight;
  flight_count := 0;

  undefine write_tree;
  undefine write_region;

  undefine staged_tree;
  undefine committed;
  for e : entry_t do
    staged_spill[e] := false;
    committed.spill[e] := false;
  end;
  staged_default := 0;
  for t : tree_t do
    committed.tree[t].present := false;
  end;
  committed.default_action := 0;
  committed.epoch := 0;
  visible := committed;

  quiet := false;
end;

-- key port

rule "key accepted"
  !quiet & ingress_count < INGRESS_DEPTH
==>
begin
  ingress[ingress_count].kind := KEY;
  ingress_count := ingress_count + 1;
end;

rule "root samples key"
  ingress_count > 0 & ingress[0].kind = KEY & flight_count < FLIGHT_DEPTH
==>
var
  seen : version_t;
  sampled : flight_key_t;
begin
  for t : tree_t do
    seen.tree[t] := descriptor[t].bank[descriptor[t].select];
    if seen.tree[t].present then
      switch region[t][seen.tree[t].region].state
      case ACTIVE, RETIRING:
      else
        error "key samples a region that no commit holds";
      endswitch;
    endif;
  end;
  for e : entry_t do
    seen.spill[e] := spill[e].active;
  end;
  seen.default_action := default_live;
  seen.epoch := epoch;

  if seen != visible then
    error "key sees a version other than the one current at its acceptance";
  endif;

  if flight_count > 0 then
    if !within_window(epoch, flight[flight_count - 1].epoch) then
      error "key sees an older version than a key accepted before it";
    endif;
  endif;

  cover "key accepted before a commit samples after it"
    ingress_count > 1 & ingress[1].kind = APPLY;

  sampled.tree := seen.tree;
  sampled.spill := seen.spill;
  sampled.epoch := epoch;
  flight[flight_count] := sampled;
  flight_count := flight_count + 1;
  pop_ingress();
end;

rule "key leaves"
  flight_count > 0
==>
begin
  pop_flight();
end;

-- commit reaches the root

rule "root applies commit"
  ingress_count > 0 & ingress[0].kind = APPLY
==>
var
  next_epoch : epoch_t;
  old : descriptor_t;
begin
  next_epoch := (epoch + 1) % EPOCHS;
  for t : tree_t do
    if in_mask(ingress[0].mask, t) then
      old := descriptor[t].bank[descriptor[t].select];
      if old.present
         & !same_region(descriptor[t].bank[1 - descriptor[t].select], old) then
        alias entry : region[t][old.region] do
          if DRAIN_AT_COMMIT then
            if entry.state != DRAINING & entry.state != FREE then
              error "old region in an unexpected state at the root";
            endif;
          else
            if (RETIRING_STATE & entry.state != RETIRING)
               | (!RETIRING_STATE & entry.state != ACTIVE) then
              error "old region in an unexpected state at the root";
            endif;
            entry.state := DRAINING;
            entry.epoch := next_epoch;
          endif;
        endalias;
      endif;
      descriptor[t].select := 1 - descriptor[t].select;
    endif;
  end;

  if ingress[0].spill then
    for e : entry_t do
      if spill[e].active & !spill[e].shadow then
        spill[e].draining := true;
        spill[e].epoch := next_epoch;
      endif;
      spill[e].active := spill[e].shadow;
    end;
  endif;

  cover "commit switches the default action" default_live != default_shadow;
  cover "commit passes keys in flight" flight_count > 0;

  default_live := default_shadow;
  epoch := next_epoch;
  visible := ingress[0].installs;
  if HOLD_CONTROL then
    control_blocked := false;
  endif;
  pop_ingress();
end;

-- reclaim

ruleset t : tree_t; r : region_t do
  rule "region drained"
    region[t][r].state = DRAINING & !older_key_in_flight(region[t][r].epoch)
  ==>
  begin
    if key_holds_region(t, r) then
      error "region freed while a key holds it";
    endif;
    region[t][r].state := FREE;
    undefine region[t][r].epoch;
  end;
end;

ruleset e : entry_t do
  rule "spill entry drained"
    spill[e].draining & !older_key_in_flight(spill[e].epoch)
  ==>
  begin
    if key_holds_entry(e) then
      error "spill entry freed while a key reads it";
    endif;
    spill[e].draining := false;
    undefine spill[e].epoch;
  end;
end;

-- image port

ruleset t : tree_t; r : region_t do
  rule "image write arrives"
    !quiet & isundefined(write_region) & region[t][r].pending < ROWS
  ==>
  begin
    switch region[t][r].state
    case FREE:
      region[t][r].pending := region[t][r].pending + 1;
    case ACTIVE:
      if !names(committed.tree[t], r) then
        error "write refused to a region that is not committed";
      endif;
    case RETIRING, DRAINING:
      cover "write held on a retiring region" region[t][r].state = RETIRING;
      write_tree := t;
      write_region := r;
    endswitch;
  end;
end;

rule "held image write accepted"
  !isundefined(write_region)
  & region[write_tree][write_region].state = FREE
==>
begin
  cover "held write accepted once its region is free" true;
  region[write_tree][write_region].pending :=
    region[write_tree][write_region].pending + 1;
  undefine write_tree;
  undefine write_region;
end;

rule "held image write refused"
  !isundefined(write_region)
  & region[write_tree][write_region].state = ACTIVE
==>
begin
  if !names(committed.tree[write_tree], write_region) then
    error "write refused to a region that is not committed";
  endif;
  undefine write_tree;
  undefine write_region;
end;

ruleset t : tree_t; r : region_t do
  rule "row lands"
    region[t][r].pending > 0
  ==>
  begin
    if region[t][r].state != FREE then
      error "row lands in a region that is not free";
    endif;
    if key_holds_region(t, r) then
      error "row lands in a region that a key holds";
    endif;
    region[t][r].pending := region[t][r].pending - 1;
  end;
end;

-- control port

ruleset t : tree_t; r : region_t do
  rule "descriptor write"
    !quiet & !control_blocked
  ==>
  begin
    alias shadow : descriptor[t].bank[1 - descriptor[t].select] do
      shadow.present := true;
      shadow.region := r;
      staged_tree[t] := shadow;
    endalias;
    descriptor[t].armed := true;
  end;
end;

ruleset t : tree_t do
  rule "empty descriptor write"
    !quiet & !control_blocked
  ==>
  begin
    alias shadow : descriptor[t].bank[1 - descriptor[t].select] do
      shadow.present := false;
      undefine shadow.region;
      staged_tree[t] := shadow;
    endalias;
    descriptor[t].armed := true;
  end;
end;

ruleset e : entry_t do
  rule "spill load"
    !quiet & !control_blocked & !spill[e].active & !spill[e].draining
  ==>
  begin
    if key_holds_entry(e) then
      error "spill entry loaded while a key reads it";
    endif;
    spill[e].shadow := true;
    staged_spill[e] := true;
  end;

  rule "spill disarm"
    !quiet & !control_blocked
  ==>
  begin
    spill[e].shadow := false;
    staged_spill[e] := false;
  end;
end;

ruleset a : action_t do
  rule "default action write"
    !quiet & !control_blocked
  ==>
  begin
    default_shadow := a;
    staged_default := a;
  end;
end;

ruleset mask : mask_t; with_spill : boolean do
  rule "commit accepted"
    !quiet
    & !control_blocked
    & ingress_count < INGRESS_DEPTH
    & epoch_window_ok()
    & commit_allowed(mask, with_spill)
  ==>
  var
    fresh : descriptor_t;
    old : descriptor_t;
  begin
    for t : tree_t do
      if in_mask(mask, t) then
        fresh := descriptor[t].bank[1 - descriptor[t].select];
        old := descriptor[t].bank[descriptor[t].select];
        cover "commit keeps the current region" same_region(fresh, old);
        if fresh.present & !same_region(fresh, old) then
          -- two regions, so the third region named reuses a drained one
          cover "update reuses a drained region" named_count[t] = 2;
          if named_count[t] < 2 then
            named_count[t] := named_count[t] + 1;
          endif;
          region[t][fresh.region].state := ACTIVE;
        endif;
        if old.present & !same_region(fresh, old) then
          if DRAIN_AT_COMMIT then
            region[t][old.region].state := DRAINING;
            region[t][old.region].epoch := (epoch + 1) % EPOCHS;
          elsif RETIRING_STATE then
            region[t][old.region].state := RETIRING;
          endif;
        endif;
        descriptor[t].armed := false;
        committed.tree[t] := staged_tree[t];
        undefine staged_tree[t];
      endif;
    end;
    if with_spill then
      committed.spill := staged_spill;
    endif;
    committed.default_action := staged_default;
    committed.epoch := (committed.epoch + 1) % EPOCHS;

    ingress[ingress_count].kind := APPLY;
    ingress[ingress_count].mask := mask;
    ingress[ingress_count].spill := with_spill;
    ingress[ingress_count].installs := committed;
    ingress_count := ingress_count + 1;
    if HOLD_CONTROL then
      control_blocked := true;
    endif;
  end;

  rule "commit refused"
    !quiet & !control_blocked & !commit_allowed(mask, with_spill)
  ==>
  begin
    cover "commit refused for pending rows"
      exists t : tree_t do
        in_mask(mask, t) & descriptor[t].armed
        & descriptor[t].bank[1 - descriptor[t].select].present
        & region[t][descriptor[t].bank[1 - descriptor[t].select].region]
            .pending > 0
      endexists;
    cover "commit refused while its region drains"
      exists t : tree_t do
        in_mask(mask, t) & descriptor[t].armed
        & descriptor[t].bank[1 - descriptor[t].select].present
        & region[t][descriptor[t].bank[1 - descriptor[t].select].region]
            .state = DRAINING
      endexists;
  end;
end;

-- progress

-- once quiet, every rule left moves the protocol forward, so a state in
-- which no rule but this one could fire is a deadlock
rule "traffic stops"
  !quiet
==>
begin
  quiet := true;
end;

rule "idle"
  quiet
  & isundefined(write_region)
  & !control_blocked
  & ingress_count = 0
  & flight_count = 0
  & (forall t : tree_t do
       forall r : region_t do
         region[t][r].state != RETIRING
         & region[t][r].state != DRAINING
         & region[t][r].pending = 0
       endforall
     endforall)
  & (forall e : entry_t do !spill[e].draining endforall)
==>
begin
end;
