const
  -- shortened pipeline: root sample at stage 2, last region read at stage 4
  ROOT : 2;
  LAST : 4;

  PROFILES : 1;
  REGIONS : 2;
  SPILL : 1;
  ROWS : 1;
  ACTIONS : 2;

  -- commits reach the root at most every ROOT cycles, so keys between
  -- ROOT and LAST carry at most two epochs and two bits are enough
  EPOCHS : 4;

  -- parts of the protocol in this configuration
  SPILL_BANK : true;
  ROUTE : false;

  -- protocol rules, each set to the decided behaviour
  HOLD : ROOT;
  PENDING_SAME_CYCLE : true;
  RETIRING_STATE : true;
  DRAIN_AT_COMMIT : false;
  DEFAULT_STAGED : true;
  ROUTE_FLIP_AT_ROOT : true;
  ROUTE_DRAIN : true;
  ROUTE_PENDING_CHECK : true;
  ROUTE_OWN_REGION : true;
  ROUTE_CONFLICT_CHECK : true;
  CONFLICT_AFTER_COMMIT : true;
  CONFLICT_STAGED : true;

  EMPTY : REGIONS;
  NONE : REGIONS;
  NO_KEY : PROFILES;

  -- the last key to sample a region retired at T does so in T + ROOT - 1
  -- and reads it in stage LAST, so the region is FREE again by T + LAST + 1
  RECLAIM_CYCLES : LAST;

type
  profile_t : 0..PROFILES - 1;
  key_input_t : 0..PROFILES;
  region_t : 0..REGIONS - 1;
  descriptor_t : 0..REGIONS;
  request_t : 0..REGIONS;
  entry_t : 0..SPILL - 1;
  rows_t : 0..ROWS;
  action_t : 0..ACTIONS - 1;
  epoch_t : 0..EPOCHS - 1;
  pre_stage_t : 1..ROOT;
  post_stage_t : ROOT + 1..LAST;
  age_t : 0..RECLAIM_CYCLES;
  argument_t : 0..3;

  command_t : enum { NOP, DESCRIPTOR, LOAD, DISARM, DEFAULT, SELECT, COMMIT,
                     ROUTE_DESCRIPTOR, ROUTE_COMMIT };

  -- commit status codes that the model reaches, in order of precedence
  status_t : enum { OK, BAD_MASK, NOT_ARMED, REGION_BUSY, ROWS_PENDING,
                    ROUTE_CONFLICT };

  region_state_t : enum { FREE, ACTIVE, RETIRING, DRAINING };

  -- age and write_wait are reference counters for the reclaim bound
  region_entry_t : record
    state : region_state_t;
    epoch : epoch_t;
    pending : rows_t;
    age : age_t;
  end;

  spill_entry_t : record
    active : boolean;
    shadow : boolean;
    draining : boolean;
    epoch : epoch_t;
  end;

  -- banks are held as active and shadow rather than by number, which
  -- leaves out the select bit, and an idle shadow bank is undefined.
  -- route enables the table of the family that every key has.
  profile_state_t : record
    active : descriptor_t;
    shadow : descriptor_t;
    armed : boolean;
    default_live : action_t;
    default_shadow : action_t;
    route_live : boolean;
    route_shadow : boolean;
  end;

  -- active is the bank that the root reads, and moved is set while the
  -- architectural select bit has flipped and the root's has not
  route_table_t : record
    active : descriptor_t;
    shadow : descriptor_t;
    moved : boolean;
    armed : boolean;
  end;

  apply_t : record
    route : boolean;
    profile : profile_t;
    tree : boolean;
    spill : boolean;
    due : 1..ROOT;
  end;

  design_t : record
    region : array [region_t] of region_entry_t;
    profile : array [profile_t] of profile_state_t;
    table : route_table_t;
    spill : array [entry_t] of spill_entry_t;
    epoch : epoch_t;
    apply : apply_t;
    control_wait : 0..HOLD;
    write : request_t;
    write_wait : age_t;
  end;

  profile_version_t : record
    tree : descriptor_t;
    default_action : action_t;
    route : boolean;
  end;

  version_t : record
    profile : array [profile_t] of profile_version_t;
    spill : array [entry_t] of boolean;
    table : descriptor_t;
    epoch : epoch_t;
  end;

  -- the part of a version that a key of one profile samples, with the
  -- table empty unless the profile routes
  view_t : record
    tree : descriptor_t;
    default_action : action_t;
    route : boolean;
    table : descriptor_t;
    spill : array [entry_t] of boolean;
    epoch : epoch_t;
  end;

  pre_key_t : record
    valid : boolean;
    profile : profile_t;
    expected : view_t;
  end;

  -- tree is the region that the pipeline walks for the key
  post_key_t : record
    valid : boolean;
    tree : descriptor_t;
    spill : array [entry_t] of boolean;
    epoch : epoch_t;
  end;

  reference_t : record
    staged_tree : array [profile_t] of descriptor_t;
    staged_spill : array [entry_t] of boolean;
    staged_default : array [profile_t] of action_t;
    staged_route : array [profile_t] of boolean;
    staged_table : descriptor_t;
    committed : version_t;
    since_commit : 0..HOLD + 1;
    named_count : 0..2;
  end;

var
  design : design_t;
  pre : array [pre_stage_t] of pre_key_t;
  post : array [post_stage_t] of post_key_t;
  reference : reference_t;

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

-- keys that read regions in this cycle: the root key and every later stage
function older_holder(root_key : post_key_t; mark : epoch_t) : boolean;
begin
  if root_key.valid & older(root_key.epoch, mark) then
    return true;
  endif;
  for s : post_stage_t do
    if post[s].valid & older(post[s].epoch, mark) then
      return true;
    endif;
  end;
  return false;
end;

function region_holder(root_key : post_key_t; r : region_t) : boolean;
begin
  if root_key.valid & root_key.tree = r then
    return true;
  endif;
  for s : post_stage_t do
    if post[s].valid & post[s].tree = r then
      return true;
    endif;
  end;
  return false;
end;

function entry_holder(root_key : post_key_t; e : entry_t) : boolean;
begin
  if root_key.valid & root_key.spill[e] then
    return true;
  endif;
  for s : post_stage_t do
    if post[s].valid & post[s].spill[e] then
      return true;
    endif;
  end;
  return false;
end;

-- committed descriptors that name a region, the route table's included
function committed_names(v : version_t; r : region_t) : 0..PROFILES + 1;
var
  count : 0..PROFILES + 1;
begin
  count := 0;
  for q : profile_t do
    if v.profile[q].tree = r then
      count := count + 1;
    endif;
  end;
  if v.table = r then
    count := count + 1;
  endif;
  return count;
end;

function view(v : version_t; q : profile_t) : view_t;
var
  result : view_t;
begin
  result.tree := v.profile[q].tree;
  result.default_action := v.profile[q].default_action;
  result.route := v.profile[q].route;
  if result.route then
    result.table := v.table;
  else
    result.table := EMPTY;
  endif;
  result.spill := v.spill;
  result.epoch := v.epoch;
  return result;
end;

-- inputs that the host may offer in this cycle
function inputs_allowed(write_in : request_t;
                        land_in : request_t;
                        command : command_t) : boolean;
begin
  return (write_in = NONE
          | (design.write = NONE & design.region[write_in].pending < ROWS))
         & (land_in = NONE | design.region[land_in].pending > 0)
         & (command = NOP | design.control_wait = 0)
         & ((command != COMMIT & command != ROUTE_COMMIT)
            | isundefined(design.apply.due));
end;

procedure clock(key_in : key_input_t;
                write_in : request_t;
                land_in : request_t;
                command : command_t;
                p : profile_t;
                argument : argument_t);
var
  now : design_t;
  before : reference_t;
  seen : view_t;
  root_key : post_key_t;
  newest : post_key_t;
  request : request_t;
  accepted : request_t;
  fresh : descriptor_t;
  old : descriptor_t;
  after : descriptor_t;
  with_tree : boolean;
  with_spill : boolean;
  exempt : boolean;
  route_applied : boolean;
  tree_applied : boolean;
  status : status_t;
  next_epoch : epoch_t;
  q : profile_t;
begin
  now := design;
  before := reference;

  -- root sample
  undefine root_key;
  root_key.valid := false;
  if pre[ROOT].valid then
    q := pre[ROOT].profile;
    seen.tree := now.profile[q].active;
    seen.default_action := now.profile[q].default_live;
    seen.route := now.profile[q].route_live;
    if !seen.route then
      seen.table := EMPTY;
    elsif now.table.moved & !ROUTE_FLIP_AT_ROOT then
      seen.table := now.table.shadow;
    else
      seen.table := now.table.active;
    endif;
    for e : entry_t do
      seen.spill[e] := now.spill[e].active;
    end;
    seen.epoch := now.epoch;

    -- the pipeline walks the route table instead of the profile's tree
    if seen.route then
      root_key.tree := seen.table;
    else
      root_key.tree := seen.tree;
    endif;
    if root_key.tree != EMPTY then
      switch now.region[root_key.tree].state
      case ACTIVE, RETIRING:
      else
        error "key samples a region that no commit holds";
      endswitch;
    endif;
    if seen != pre[ROOT].expected then
      error "key sees a version other than the one current at its acceptance";
    endif;

    newest.valid := false;
    for s : post_stage_t do
      if !newest.valid & post[s].valid then
        newest := post[s];
      endif;
    end;
    if newest.valid & !within_window(now.epoch, newest.epoch) then
      error "key sees an older version than a key accepted before it";
    endif;

    root_key.valid := true;
    root_key.spill := seen.spill;
    root_key.epoch := now.epoch;
  endif;

  -- reclaim
  for r : region_t do
    if now.region[r].state = DRAINING
       & !older_holder(root_key, now.region[r].epoch) then
      if region_holder(root_key, r) then
        error "region freed while a key holds it";
      endif;
      design.region[r].state := FREE;
      undefine design.region[r].epoch;
      undefine design.region[r].age;
    endif;
  end;
  for e : entry_t do
    if now.spill[e].draining
       & !older_holder(root_key, now.spill[e].epoch) then
      if entry_holder(root_key, e) then
        error "spill entry freed while a key reads it";
      endif;
      design.spill[e].draining := false;
      undefine design.spill[e].epoch;
    endif;
  end;

  -- image write address
  accepted := NONE;
  if now.write != NONE then
    request := now.write;
  else
    request := write_in;
  endif;
  if request != NONE then
    switch now.region[request].state
    case FREE:
      cover "held write released in the cycle its region turns free"
        now.write != NONE;
      accepted := request;
      design.write := NONE;
      undefine design.write_wait;
    case ACTIVE:
      if committed_names(before.committed, request) = 0 then
        error "write refused to a region that is not committed";
      endif;
      design.write := NONE;
      undefine design.write_wait;
    case RETIRING, DRAINING:
      cover "write held one cycle after the commit point"
        now.region[request].state = RETIRING & before.since_commit = 1;
      cover "write held one cycle after a route commit point"
        !ROUTE
        | (now.region[request].state = RETIRING & before.since_commit = 1
           & now.apply.route);
      if now.write = NONE then
        design.write := request;
        design.write_wait := 1;
      elsif now.write_wait = RECLAIM_CYCLES then
        error "image write held longer than the reclaim bound";
      else
        design.write_wait := now.write_wait + 1;
      endif;
    endswitch;
  endif;

  -- row landing
  if land_in != NONE then
    if now.region[land_in].state != FREE then
      error "row lands in a region that is not free";
    endif;
    if region_holder(root_key, land_in) then
      error "row lands in a region that a key holds";
    endif;
  endif;
  for r : region_t do
    if accepted = r & land_in != r then
      design.region[r].pending := now.region[r].pending + 1;
    elsif accepted != r & land_in = r then
      design.region[r].pending := now.region[r].pending - 1;
    endif;
  end;

  -- commit reaches the root
  route_applied := false;
  tree_applied := false;
  if !isundefined(now.apply.due) then
    if now.apply.due = 1 then
      next_epoch := (now.epoch + 1) % EPOCHS;
      if now.apply.route then
        old := now.table.active;
        fresh := now.table.shadow;
        if old != EMPTY & old != fresh then
          if now.region[old].state != RETIRING then
            error "old region in an unexpected state at the root";
          endif;
          if ROUTE_DRAIN then
            design.region[old].state := DRAINING;
            design.region[old].epoch := next_epoch;
          else
            design.region[old].state := FREE;
            undefine design.region[old].age;
          endif;
        endif;
        route_applied := true;
        design.table.active := fresh;
        undefine design.table.shadow;
        design.table.moved := false;
      else
        q := now.apply.profile;
        alias own : now.profile[q] do
          if now.apply.tree then
            old := own.active;
            fresh := own.shadow;
            if old != EMPTY & old != fresh & !DRAIN_AT_COMMIT then
              if (RETIRING_STATE & now.region[old].state != RETIRING)
                 | (!RETIRING_STATE & now.region[old].state != ACTIVE) then
                error "old region in an unexpected state at the root";
              endif;
              design.region[old].state := DRAINING;
              design.region[old].epoch := next_epoch;
              if !RETIRING_STATE then
                design.region[old].age := ROOT - 1;
              endif;
            endif;
            design.profile[q].active := fresh;
            undefine design.profile[q].shadow;
            tree_applied := true;
          endif;
          if now.apply.spill then
            for e : entry_t do
              if now.spill[e].active & !now.spill[e].shadow then
                design.spill[e].draining := true;
                design.spill[e].epoch := next_epoch;
              endif;
              design.spill[e].active := now.spill[e].shadow;
            end;
          endif;
          cover "commit switches the default action"
            ACTIONS = 1 | own.default_live != own.default_shadow;
          cover "key accepted one cycle before the commit samples the old version"
            root_key.valid & pre[ROOT].profile = q & now.apply.tree
            & root_key.tree = own.active;
          cover "profile leaves its tree for the route table"
            !ROUTE
            | (!own.route_live & own.route_shadow & now.apply.tree
               & own.active != EMPTY);
          cover "profile leaves the route table for a tree"
            !ROUTE
            | (own.route_live & !own.route_shadow & now.apply.tree
               & own.shadow != EMPTY);
          if DEFAULT_STAGED then
            design.profile[q].default_live := own.default_shadow;
          endif;
          design.profile[q].route_live := own.route_shadow;
        endalias;
        if design.profile[q].route_live
           & design.profile[q].active != EMPTY then
          error "route select enabled beside a tree in the last pipeline";
        endif;
      endif;
      design.epoch := next_epoch;
      undefine design.apply;
    else
      design.apply.due := now.apply.due - 1;
    endif;
  endif;
  cover "key accepted one cycle before a route commit samples the old table"
    !ROUTE
    | (route_applied & root_key.valid & old != EMPTY & root_key.tree = old);

  -- control port
  if before.since_commit < HOLD + 1 then
    reference.since_commit := before.since_commit + 1;
  endif;
  if now.control_wait > 0 then
    design.control_wait := now.control_wait - 1;
  endif;
  status := OK;
  switch command
  case DESCRIPTOR:
    cover "descriptor write in the first cycle after the hold"
      before.since_commit = HOLD;
    -- the select bit of this cycle picks the bank, so a write in the cycle
    -- of the apply lands in the bank that the apply selects
    if tree_applied & now.apply.profile = p then
      design.profile[p].active := argument;
      design.profile[p].shadow := now.profile[p].active;
    else
      design.profile[p].shadow := argument;
    endif;
    design.profile[p].armed := true;
    reference.staged_tree[p] := argument;

  case ROUTE_DESCRIPTOR:
    -- the architectural select bit has already flipped in the cycle of the
    -- apply, so the write goes to the bank that stays shadow
    design.table.shadow := argument;
    design.table.armed := true;
    reference.staged_table := argument;

  case LOAD:
    if !now.spill[0].active & !now.spill[0].draining then
      if entry_holder(root_key, 0) then
        error "spill entry loaded while a key reads it";
      endif;
      design.spill[0].shadow := true;
      reference.staged_spill[0] := true;
    endif;

  case DISARM:
    design.spill[0].shadow := false;
    reference.staged_spill[0] := false;

  case DEFAULT:
    if DEFAULT_STAGED then
      design.profile[p].default_shadow := argument;
    else
      design.profile[p].default_live := argument;
    endif;
    reference.staged_default[p] := argument;

  case SELECT:
    design.profile[p].route_shadow := argument = 1;
    reference.staged_route[p] := argument = 1;

  case COMMIT:
    with_tree := argument % 2 = 1;
    with_spill := argument >= 2;
    old := now.profile[p].active;
    if !with_tree & !with_spill then
      status := BAD_MASK;
    elsif with_tree then
      if !now.profile[p].armed then
        status := NOT_ARMED;
      else
        fresh := now.profile[p].shadow;
        if fresh != EMPTY & fresh != old then
          if now.region[fresh].state != FREE then
            status := REGION_BUSY;
          elsif now.region[fresh].pending != 0
                | (PENDING_SAME_CYCLE & accepted = fresh) then
            status := ROWS_PENDING;
          endif;
        endif;
      endif;
    endif;

    -- checked last, on the descriptor that the pipeline would have after
    -- the commit
    if status = OK & ROUTE_CONFLICT_CHECK then
      if with_tree & CONFLICT_AFTER_COMMIT then
        after := fresh;
      else
        after := old;
      endif;
      if after != EMPTY
         & ((CONFLICT_STAGED & now.profile[p].route_shadow)
            | (!CONFLICT_STAGED & now.profile[p].route_live)) then
        status := ROUTE_CONFLICT;
      endif;
    endif;

    if status != OK then
      cover "row accepted in the commit cycle refuses the commit"
        status = ROWS_PENDING & accepted = fresh
        & now.region[fresh].pending = 0;
      cover "held write released in the commit cycle refuses the commit"
        status = ROWS_PENDING & accepted = fresh & now.write = fresh;
      cover "commit refused while its region drains"
        status = REGION_BUSY & now.region[fresh].state = DRAINING;
    else
      cover "key accepted in the commit cycle" key_in != NO_KEY;
      cover "key accepted two cycles before the commit in flight" pre[2].valid;
      if with_tree then
        cover "commit keeps the current region" fresh = old & old != EMPTY;
        if fresh != EMPTY & fresh != old then
          -- two regions, so the third region named reuses a drained one
          cover "update reuses a drained region" before.named_count = 2;
          if before.named_count < 2 then
            reference.named_count := before.named_count + 1;
          endif;
          design.region[fresh].state := ACTIVE;
        endif;
        if old != EMPTY & old != fresh then
          if DRAIN_AT_COMMIT then
            design.region[old].state := DRAINING;
            design.region[old].epoch := (now.epoch + 1) % EPOCHS;
            design.region[old].age := 0;
          elsif RETIRING_STATE then
            design.region[old].state := RETIRING;
            design.region[old].age := 0;
          endif;
        endif;
        design.profile[p].armed := false;
        reference.committed.profile[p].tree := before.staged_tree[p];
        undefine reference.staged_tree[p];
      endif;
      if with_spill then
        reference.committed.spill := before.staged_spill;
      endif;
      reference.committed.profile[p].default_action :=
        before.staged_default[p];
      reference.committed.profile[p].route := before.staged_route[p];
      reference.committed.epoch := (before.committed.epoch + 1) % EPOCHS;
      reference.since_commit := 1;

      design.apply.route := false;
      design.apply.profile := p;
      design.apply.tree := with_tree;
      design.apply.spill := with_spill;
      design.apply.due := ROOT - 1;
      design.control_wait := HOLD - 1;
    endif;

  case ROUTE_COMMIT:
    old := now.table.active;
    if !now.table.armed then
      status := NOT_ARMED;
    else
      fresh := now.table.shadow;
      if ROUTE_OWN_REGION then
        exempt := fresh = old;
      else
        exempt := fresh = now.profile[0].active;
      endif;
      if fresh != EMPTY & !exempt & now.region[fresh].state != FREE then
        status := REGION_BUSY;
      elsif fresh != EMPTY & fresh != old & ROUTE_PENDING_CHECK
            & (now.region[fresh].pending != 0 | accepted = fresh) then
        status := ROWS_PENDING;
      endif;
    endif;

    if status = OK then
      if fresh != EMPTY & fresh != old then
        if before.named_count < 2 then
          reference.named_count := before.named_count + 1;
        endif;
        design.region[fresh].state := ACTIVE;
      endif;
      if old != EMPTY & old != fresh then
        design.region[old].state := RETIRING;
        design.region[old].age := 0;
      endif;
      design.table.moved := true;
      design.table.armed := false;
      reference.committed.table := before.staged_table;
      undefine reference.staged_table;
      reference.committed.epoch := (before.committed.epoch + 1) % EPOCHS;
      reference.since_commit := 1;

      design.apply.route := true;
      design.apply.tree := false;
      design.apply.spill := false;
      design.apply.due := ROOT - 1;
      design.control_wait := HOLD - 1;
    endif;
  else
  endswitch;

  -- one descriptor per region
  for r : region_t do
    if committed_names(reference.committed, r) > 1 then
      error "region named by two committed descriptors";
    endif;
  end;

  -- covers of parts that a configuration can leave out, reached at once
  -- where it does
  cover "disarm of an active entry in the first cycle after the hold"
    !SPILL_BANK
    | (command = DISARM & now.spill[0].active & before.since_commit = HOLD);
  cover "route commit refused for a row accepted in its cycle"
    !ROUTE
    | (command = ROUTE_COMMIT & status = ROWS_PENDING & accepted = fresh
       & now.region[fresh].pending = 0);
  cover "held write released in the route commit cycle refuses it"
    !ROUTE
    | (command = ROUTE_COMMIT & status = ROWS_PENDING & accepted = fresh
       & now.write = fresh);
  cover "route commit refused while its region drains"
    !ROUTE
    | (command = ROUTE_COMMIT & status = REGION_BUSY
       & now.region[fresh].state = DRAINING);
  cover "route commit refused for the region of a profile tree"
    !ROUTE
    | (command = ROUTE_COMMIT & status = REGION_BUSY
       & now.region[fresh].state = ACTIVE);
  cover "route commit keeps the current region"
    !ROUTE | (command = ROUTE_COMMIT & status = OK & fresh = old);
  cover "route table takes its first region from a profile tree"
    !ROUTE
    | (command = ROUTE_COMMIT & status = OK & old = EMPTY
       & before.named_count = 2);
  cover "keys on either side of a route commit point"
    !ROUTE
    | (command = ROUTE_COMMIT & status = OK & key_in != NO_KEY & pre[1].valid
       & before.committed.profile[key_in].route
       & before.committed.profile[pre[1].profile].route);
  cover "commit refused for a route conflict"
    !ROUTE | (command = COMMIT & status = ROUTE_CONFLICT);

  -- retired regions age until reclaimed
  for r : region_t do
    if now.region[r].state = RETIRING | now.region[r].state = DRAINING then
      if now.region[r].age = RECLAIM_CYCLES then
        error "retired region not reclaimed within the bound";
      endif;
      if design.region[r].state != FREE then
        design.region[r].age := now.region[r].age + 1;
      endif;
    endif;
  end;

  -- pipeline advance
  for s := LAST to ROOT + 2 by -1 do
    post[s] := post[s - 1];
  end;
  post[ROOT + 1] := root_key;
  if !root_key.valid then
    undefine post[ROOT + 1];
    post[ROOT + 1].valid := false;
  endif;
  for s := ROOT to 2 by -1 do
    pre[s] := pre[s - 1];
  end;
  undefine pre[1];
  pre[1].valid := key_in != NO_KEY;
  if key_in != NO_KEY then
    pre[1].profile := key_in;
    pre[1].expected := view(reference.committed, key_in);
  endif;
end;

startstate "reset"
begin
  undefine design;
  for r : region_t do
    design.region[r].state := FREE;
    design.region[r].pending := 0;
  end;
  for q : profile_t do
    design.profile[q].active := EMPTY;
    design.profile[q].shadow := EMPTY;
    design.profile[q].armed := false;
    design.profile[q].default_live := 0;
    design.profile[q].default_shadow := 0;
    design.profile[q].route_live := false;
    design.profile[q].route_shadow := false;
  end;
  design.table.active := EMPTY;
  design.table.shadow := EMPTY;
  design.table.moved := false;
  design.table.armed := false;
  for e : entry_t do
    design.spill[e].active := false;
    design.spill[e].shadow := false;
    design.spill[e].draining := false;
  end;
  design.epoch := 0;
  design.control_wait := 0;
  design.write := NONE;

  undefine pre;
  for s : pre_stage_t do
    pre[s].valid := false;
  end;
  undefine post;
  for s : post_stage_t do
    post[s].valid := false;
  end;

  undefine reference;
  for e : entry_t do
    reference.staged_spill[e] := false;
    reference.committed.spill[e] := false;
  end;
  for q : profile_t do
    reference.staged_default[q] := 0;
    reference.staged_route[q] := false;
    reference.committed.profile[q].tree := EMPTY;
    reference.committed.profile[q].default_action := 0;
    reference.committed.profile[q].route := false;
  end;
  reference.committed.table := EMPTY;
  reference.committed.epoch := 0;
  reference.since_commit := HOLD + 1;
  reference.named_count := 0;
end;

ruleset key_in : key_input_t; write_in : request_t; land_in : request_t do
  rule "clock"
    inputs_allowed(write_in, land_in, NOP)
  ==>
  begin
    clock(key_in, write_in, land_in, NOP, 0, 0);
  end;

  -- an empty descriptor only where a profile can leave its tree for a table
  ruleset p : profile_t; r : descriptor_t do
    rule "clock, descriptor write"
      (ROUTE | r != EMPTY) & inputs_allowed(write_in, land_in, DESCRIPTOR)
    ==>
    begin
      clock(key_in, write_in, land_in, DESCRIPTOR, p, r);
    end;
  end;

  ruleset r : region_t do
    rule "clock, route descriptor write"
      ROUTE & inputs_allowed(write_in, land_in, ROUTE_DESCRIPTOR)
    ==>
    begin
      clock(key_in, write_in, land_in, ROUTE_DESCRIPTOR, 0, r);
    end;
  end;

  rule "clock, spill load"
    SPILL_BANK & inputs_allowed(write_in, land_in, LOAD)
  ==>
  begin
    clock(key_in, write_in, land_in, LOAD, 0, 0);
  end;

  rule "clock, spill disarm"
    SPILL_BANK & inputs_allowed(write_in, land_in, DISARM)
  ==>
  begin
    clock(key_in, write_in, land_in, DISARM, 0, 0);
  end;

  ruleset p : profile_t; a : action_t do
    rule "clock, default action write"
      ACTIONS > 1 & inputs_allowed(write_in, land_in, DEFAULT)
    ==>
    begin
      clock(key_in, write_in, land_in, DEFAULT, p, a);
    end;
  end;

  ruleset p : profile_t; enable : 0..1 do
    rule "clock, route select write"
      ROUTE & design.profile[p].route_shadow != (enable = 1)
      & inputs_allowed(write_in, land_in, SELECT)
    ==>
    begin
      clock(key_in, write_in, land_in, SELECT, p, enable);
    end;
  end;

  -- commit argument: bit 0 names the tree, bit 1 sets the spill flag
  ruleset p : profile_t; argument : 0..3 do
    rule "clock, commit"
      (SPILL_BANK | argument = 1 | argument = 2)
      & inputs_allowed(write_in, land_in, COMMIT)
    ==>
    begin
      clock(key_in, write_in, land_in, COMMIT, p, argument);
    end;
  end;

  rule "clock, route commit"
    ROUTE & inputs_allowed(write_in, land_in, ROUTE_COMMIT)
  ==>
  begin
    clock(key_in, write_in, land_in, ROUTE_COMMIT, 0, 0);
  end;
end;
