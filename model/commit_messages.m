Const
  PROFILES : 1;
  TREE_PROFILES : 1;
  TREES : 1;
  REGIONS : 2;
  SPILL : 1;
  ROWS : 1;
  ACTIONS : 2;
  EPOCHS : 4;
  INGRESS_DEPTH : 2;
  FLIGHT_DEPTH : 2;

  -- parts of the protocol in this configuration
  SPILL_BANK : true;
  ROUTE : false;

  -- protocol rules, each set to the decided behaviour
  HOLD_CONTROL : true;
  RETIRING_STATE : true;
  DRAIN_AT_COMMIT : false;
  ROUTE_FLIP_AT_ROOT : true;
  ROUTE_DRAIN : true;
  ROUTE_PENDING_CHECK : true;
  ROUTE_CONFLICT_CHECK : true;

  MASKS : 1 << TREES;
  LAST : TREES - 1;

type
  -- profiles from TREE_PROFILES on only route
  profile_t : 0..PROFILES - 1;
  tree_t : 0..TREES - 1;
  region_t : scalarset(REGIONS);
  entry_t : scalarset(SPILL);
  rows_t : 0..ROWS;
  action_t : 0..ACTIONS - 1;
  epoch_t : 0..EPOCHS - 1;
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

  -- banks are held as active and shadow rather than by number, which
  -- leaves out the select bit, and an idle shadow bank is undefined
  descriptor_set_t : record
    active : descriptor_t;
    shadow : descriptor_t;
    armed : boolean;
  end;

  -- active is the bank that the root reads, and moved is set while the
  -- architectural select bit has flipped and the root's has not
  route_table_t : record
    active : descriptor_t;
    shadow : descriptor_t;
    moved : boolean;
    armed : boolean;
  end;

  -- spill entries belong to the one profile of the spill configuration
  spill_entry_t : record
    active : boolean;
    shadow : boolean;
    draining : boolean;
    epoch : epoch_t;
  end;

  -- route enables the table of the family that every key has
  profile_version_t : record
    tree : array [tree_t] of descriptor_t;
    default_action : action_t;
    route : boolean;
  end;

  version_t : record
    profile : array [profile_t] of profile_version_t;
    spill : array [entry_t] of boolean;
    table : descriptor_t;
    epoch : epoch_t;
  end;

  message_kind_t : enum { KEY, APPLY, ROUTE_APPLY };

  ingress_message_t : record
    kind : message_kind_t;
    profile : profile_t;
    mask : mask_t;
    spill : boolean;
    installs : version_t;
  end;

  -- tree holds what each pipeline walks for the key
  flight_key_t : record
    tree : array [tree_t] of descriptor_t;
    spill : array [entry_t] of boolean;
    epoch : epoch_t;
  end;

var
  -- design state
  region : array [tree_t] of array [region_t] of region_entry_t;
  descriptor : array [profile_t] of array [tree_t] of descriptor_set_t;
  table : route_table_t;
  spill : array [entry_t] of spill_entry_t;
  default_live : array [profile_t] of action_t;
  default_shadow : array [profile_t] of action_t;
  route_live : array [profile_t] of boolean;
  route_shadow : array [profile_t] of boolean;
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
  staged_tree : array [profile_t] of array [tree_t] of descriptor_t;
  staged_spill : array [entry_t] of boolean;
  staged_default : array [profile_t] of action_t;
  staged_route : array [profile_t] of boolean;
  staged_table : descriptor_t;
  committed : version_t;
  visible : version_t;
  named_count : array [tree_t] of 0..2;

  -- host and key source have stopped for good
  quiet : boolean;

function in_mask(mask : mask_t; t : tree_t) : boolean;
begin
  return (mask >> t) % 2 = 1;
end;

function in_state(t : tree_t; d : descriptor_t;
                  state : region_state_t) : boolean;
begin
  return d.present & region[t][d.region].state = state;
end;

function has_pending(t : tree_t; d : descriptor_t) : boolean;
begin
  return d.present & region[t][d.region].pending > 0;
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

-- committed descriptors that name a region, the route table's included
function committed_names(t : tree_t; r : region_t) : 0..PROFILES + 1;
var
  count : 0..PROFILES + 1;
begin
  count := 0;
  for p : profile_t do
    if names(committed.profile[p].tree[t], r) then
      count := count + 1;
    endif;
  end;
  if t = LAST & names(committed.table, r) then
    count := count + 1;
  endif;
  return count;
end;

procedure check_ownership();
begin
  for t : tree_t do
    for r : region_t do
      if committed_names(t, r) > 1 then
        error "region named by two committed descriptors";
      endif;
    end;
  end;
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

function region_ready(t : tree_t; fresh : descriptor_t;
                      old : descriptor_t; pending_check : boolean) : boolean;
begin
  if fresh.present & !same_region(fresh, old) then
    if region[t][fresh.region].state != FREE
       | (pending_check & region[t][fresh.region].pending != 0) then
      return false;
    endif;
  endif;
  return true;
end;

-- the route conflict is checked last, on the descriptor that the last
-- pipeline would have after the commit
function commit_allowed(p : profile_t; mask : mask_t;
                        with_spill : boolean) : boolean;
var
  after : descriptor_t;
begin
  if mask = 0 & !with_spill then
    return false;
  endif;
  for t : tree_t do
    if in_mask(mask, t) then
      if !descriptor[p][t].armed then
        return false;
      endif;
      if !region_ready(t, descriptor[p][t].shadow,
                          descriptor[p][t].active, true) then
        return false;
      endif;
    endif;
  end;
  if ROUTE_CONFLICT_CHECK & route_shadow[p] then
    if in_mask(mask, LAST) then
      after := descriptor[p][LAST].shadow;
    else
      after := descriptor[p][LAST].active;
    endif;
    if after.present then
      return false;
    endif;
  endif;
  return true;
end;

function route_commit_allowed() : boolean;
begin
  return table.armed
         & region_ready(LAST, table.shadow, table.active, ROUTE_PENDING_CHECK);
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
  for i : 0..FLIGHT_DEPTH - 1 do
    if i > 0 then
      flight[i - 1] := flight[i];
    endif;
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
    for p : profile_t do
      descriptor[p][t].active.present := false;
      descriptor[p][t].shadow.present := false;
      descriptor[p][t].armed := false;
    end;
    named_count[t] := 0;
  end;

  undefine table;
  table.active.present := false;
  table.shadow.present := false;
  table.moved := false;
  table.armed := false;

  undefine spill;
  for e : entry_t do
    spill[e].active := false;
    spill[e].shadow := false;
    spill[e].draining := false;
  end;

  for p : profile_t do
    default_live[p] := 0;
    default_shadow[p] := 0;
    route_live[p] := false;
    route_shadow[p] := false;
  end;
  epoch := 0;
  control_blocked := false;

  undefine ingress;
  ingress_count := 0;
  undefine flight;
  flight_count := 0;

  undefine write_tree;
  undefine write_region;

  undefine staged_tree;
  undefine staged_table;
  undefine committed;
  for e : entry_t do
    staged_spill[e] := false;
    committed.spill[e] := false;
  end;
  for p : profile_t do
    staged_default[p] := 0;
    staged_route[p] := false;
    for t : tree_t do
      committed.profile[p].tree[t].present := false;
    end;
    committed.profile[p].default_action := 0;
    committed.profile[p].route := false;
  end;
  committed.table.present := false;
  committed.epoch := 0;
  visible := committed;

  quiet := false;
end;

-- key port

ruleset p : profile_t do
  rule "key accepted"
    !quiet & ingress_count < INGRESS_DEPTH
  ==>
  begin
    ingress[ingress_count].kind := KEY;
    ingress[ingress_count].profile := p;
    ingress_count := ingress_count + 1;
  end;
end;

rule "root samples key"
  ingress_count > 0 & ingress[0].kind = KEY & flight_count < FLIGHT_DEPTH
==>
var
  p : profile_t;
  seen : version_t;
  sampled : flight_key_t;
begin
  p := ingress[0].profile;
  for q : profile_t do
    for t : tree_t do
      seen.profile[q].tree[t] := descriptor[q][t].active;
    end;
    seen.profile[q].default_action := default_live[q];
    seen.profile[q].route := route_live[q];
  end;
  for e : entry_t do
    seen.spill[e] := spill[e].active;
  end;
  if table.moved & !ROUTE_FLIP_AT_ROOT then
    seen.table := table.shadow;
  else
    seen.table := table.active;
  endif;
  seen.epoch := epoch;

  -- a key of a profile that routes also sees the table
  if seen.profile[p] != visible.profile[p] | seen.spill != visible.spill
     | seen.epoch != visible.epoch
     | (seen.profile[p].route & seen.table != visible.table) then
    error "key sees a version other than the one current at its acceptance";
  endif;

  if flight_count > 0 then
    if !within_window(epoch, flight[flight_count - 1].epoch) then
      error "key sees an older version than a key accepted before it";
    endif;
  endif;

  -- the last pipeline walks the route table instead of the profile's tree
  sampled.tree := seen.profile[p].tree;
  if seen.profile[p].route then
    sampled.tree[LAST] := seen.table;
  endif;
  for t : tree_t do
    if sampled.tree[t].present then
      switch region[t][sampled.tree[t].region].state
      case ACTIVE, RETIRING:
      else
        error "key samples a region that no commit holds";
      endswitch;
    endif;
  end;

  cover "key accepted before a commit samples after it"
    ingress_count > 1 & ingress[1].kind = APPLY;
  cover "key accepted before a route commit samples the old table"
    !ROUTE
    | (seen.profile[p].route & seen.table.present
       & ingress_count > 1 & ingress[1].kind = ROUTE_APPLY);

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
  p : profile_t;
  next_epoch : epoch_t;
  old : descriptor_t;
begin
  p := ingress[0].profile;
  next_epoch := (epoch + 1) % EPOCHS;
  cover "commit switches the default action"
    ACTIONS = 1 | default_live[p] != default_shadow[p];
  cover "commit passes keys in flight" flight_count > 0;
  cover "profile leaves its tree for the route table"
    !ROUTE
    | (!route_live[p] & route_shadow[p] & in_mask(ingress[0].mask, LAST)
       & descriptor[p][LAST].active.present);
  cover "profile tree retires the region that the route table takes"
    !ROUTE
    | (in_mask(ingress[0].mask, LAST) & table.armed
       & !same_region(descriptor[p][LAST].shadow, descriptor[p][LAST].active)
       & same_region(descriptor[p][LAST].active, table.shadow));
  cover "profile leaves the route table for a tree"
    !ROUTE
    | (route_live[p] & !route_shadow[p] & in_mask(ingress[0].mask, LAST)
       & descriptor[p][LAST].shadow.present);

  for t : tree_t do
    if in_mask(ingress[0].mask, t) then
      old := descriptor[p][t].active;
      if old.present & !same_region(descriptor[p][t].shadow, old) then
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
      -- the bank left behind is idle unless it was written after the commit
      descriptor[p][t].active := descriptor[p][t].shadow;
      if descriptor[p][t].armed then
        descriptor[p][t].shadow := old;
      else
        undefine descriptor[p][t].shadow;
      endif;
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

  default_live[p] := default_shadow[p];
  route_live[p] := route_shadow[p];
  if route_live[p] & descriptor[p][LAST].active.present then
    error "route select enabled beside a tree in the last pipeline";
  endif;

  epoch := next_epoch;
  visible := ingress[0].installs;
  if HOLD_CONTROL then
    control_blocked := false;
  endif;
  pop_ingress();
end;

rule "root applies route commit"
  ingress_count > 0 & ingress[0].kind = ROUTE_APPLY
==>
var
  next_epoch : epoch_t;
  old : descriptor_t;
begin
  next_epoch := (epoch + 1) % EPOCHS;
  old := table.active;
  if old.present & !same_region(table.shadow, old) then
    alias entry : region[LAST][old.region] do
      if entry.state != RETIRING then
        error "old region in an unexpected state at the root";
      endif;
      if ROUTE_DRAIN then
        entry.state := DRAINING;
        entry.epoch := next_epoch;
      else
        entry.state := FREE;
      endif;
    endalias;
  endif;
  table.active := table.shadow;
  if table.armed then
    table.shadow := old;
  else
    undefine table.shadow;
  endif;
  table.moved := false;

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
      if committed_names(t, r) = 0 then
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
  if committed_names(write_tree, write_region) = 0 then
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

ruleset p : profile_t; t : tree_t; r : region_t do
  rule "descriptor write"
    p < TREE_PROFILES & !quiet & !control_blocked
  ==>
  begin
    alias bank : descriptor[p][t].shadow do
      bank.present := true;
      bank.region := r;
      staged_tree[p][t] := bank;
    endalias;
    descriptor[p][t].armed := true;
  end;
end;

ruleset p : profile_t; t : tree_t do
  rule "empty descriptor write"
    p < TREE_PROFILES & !quiet & !control_blocked
  ==>
  begin
    alias bank : descriptor[p][t].shadow do
      bank.present := false;
      undefine bank.region;
      staged_tree[p][t] := bank;
    endalias;
    descriptor[p][t].armed := true;
  end;
end;

ruleset r : region_t do
  rule "route descriptor write"
    ROUTE & !quiet & !control_blocked
  ==>
  begin
    table.shadow.present := true;
    table.shadow.region := r;
    staged_table := table.shadow;
    table.armed := true;
  end;
end;

rule "empty route descriptor write"
  ROUTE & !quiet & !control_blocked
==>
begin
  table.shadow.present := false;
  undefine table.shadow.region;
  staged_table := table.shadow;
  table.armed := true;
end;

ruleset e : entry_t do
  rule "spill load"
    SPILL_BANK & !quiet & !control_blocked
    & !spill[e].active & !spill[e].draining
  ==>
  begin
    if key_holds_entry(e) then
      error "spill entry loaded while a key reads it";
    endif;
    spill[e].shadow := true;
    staged_spill[e] := true;
  end;

  rule "spill disarm"
    SPILL_BANK & !quiet & !control_blocked
  ==>
  begin
    spill[e].shadow := false;
    staged_spill[e] := false;
  end;
end;

ruleset p : profile_t; a : action_t do
  rule "default action write"
    ACTIONS > 1 & !quiet & !control_blocked
  ==>
  begin
    default_shadow[p] := a;
    staged_default[p] := a;
  end;
end;

ruleset p : profile_t; enable : boolean do
  rule "route select write"
    ROUTE & !quiet & !control_blocked & route_shadow[p] != enable
  ==>
  begin
    route_shadow[p] := enable;
    staged_route[p] := enable;
  end;
end;

ruleset p : profile_t; mask : mask_t; with_spill : boolean do
  rule "commit accepted"
    !quiet
    & !control_blocked
    & ingress_count < INGRESS_DEPTH
    & epoch_window_ok()
    & commit_allowed(p, mask, with_spill)
  ==>
  var
    fresh : descriptor_t;
    old : descriptor_t;
  begin
    for t : tree_t do
      if in_mask(mask, t) then
        fresh := descriptor[p][t].shadow;
        old := descriptor[p][t].active;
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
        descriptor[p][t].armed := false;
        committed.profile[p].tree[t] := staged_tree[p][t];
        undefine staged_tree[p][t];
      endif;
    end;
    if with_spill then
      committed.spill := staged_spill;
    endif;
    committed.profile[p].default_action := staged_default[p];
    committed.profile[p].route := staged_route[p];
    committed.epoch := (committed.epoch + 1) % EPOCHS;
    check_ownership();

    ingress[ingress_count].kind := APPLY;
    ingress[ingress_count].profile := p;
    ingress[ingress_count].mask := mask;
    ingress[ingress_count].spill := with_spill;
    ingress[ingress_count].installs := committed;
    ingress_count := ingress_count + 1;
    if HOLD_CONTROL then
      control_blocked := true;
    endif;
  end;

  rule "commit refused"
    !quiet & !control_blocked & !commit_allowed(p, mask, with_spill)
  ==>
  begin
    cover "commit refused for pending rows"
      exists t : tree_t do
        in_mask(mask, t) & descriptor[p][t].armed
        & has_pending(t, descriptor[p][t].shadow)
      endexists;
    cover "commit refused while its region drains"
      exists t : tree_t do
        in_mask(mask, t) & descriptor[p][t].armed
        & in_state(t, descriptor[p][t].shadow, DRAINING)
      endexists;
  end;
end;

rule "route commit accepted"
  ROUTE
  & !quiet
  & !control_blocked
  & ingress_count < INGRESS_DEPTH
  & epoch_window_ok()
  & route_commit_allowed()
==>
var
  fresh : descriptor_t;
  old : descriptor_t;
begin
  fresh := table.shadow;
  old := table.active;
  if fresh.present & !same_region(fresh, old) then
    if named_count[LAST] < 2 then
      named_count[LAST] := named_count[LAST] + 1;
    endif;
    region[LAST][fresh.region].state := ACTIVE;
  endif;
  if old.present & !same_region(fresh, old) then
    region[LAST][old.region].state := RETIRING;
  endif;
  table.moved := true;
  table.armed := false;
  committed.table := staged_table;
  undefine staged_table;
  committed.epoch := (committed.epoch + 1) % EPOCHS;
  check_ownership();

  ingress[ingress_count].kind := ROUTE_APPLY;
  ingress[ingress_count].installs := committed;
  ingress_count := ingress_count + 1;
  if HOLD_CONTROL then
    control_blocked := true;
  endif;
end;

-- route covers, reached at once where the configuration has no table

cover "route commit keeps the current region"
  !ROUTE
  | (table.armed & !control_blocked
     & same_region(table.shadow, table.active));

cover "route commit refused for pending rows"
  !ROUTE
  | (table.armed
     & in_state(LAST, table.shadow, FREE) & has_pending(LAST, table.shadow));

cover "route commit refused while its region drains"
  !ROUTE
  | (table.armed & in_state(LAST, table.shadow, DRAINING));

cover "route commit refused for a region of a profile tree"
  !ROUTE
  | (table.armed
     & exists p : profile_t do
         same_region(table.shadow, descriptor[p][LAST].active)
       endexists);

cover "commit refused for a route conflict"
  !ROUTE
  | (!control_blocked
     & exists p : profile_t do
         route_shadow[p] & !descriptor[p][LAST].armed
         & descriptor[p][LAST].active.present
       endexists);

cover "route commit retires a region that keys hold"
  !ROUTE
  | (ingress_count > 0 & ingress[0].kind = ROUTE_APPLY
     & exists i : 0..FLIGHT_DEPTH - 1 do
         i < flight_count & in_state(LAST, flight[i].tree[LAST], RETIRING)
       endexists);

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
