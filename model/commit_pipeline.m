const
  -- shortened pipeline: root sample at stage 2, last region read at stage 4
  ROOT : 2;
  LAST : 4;

  REGIONS : 2;
  SPILL : 1;
  ROWS : 1;
  ACTIONS : 2;

  -- commits reach the root at most every ROOT cycles, so keys between
  -- ROOT and LAST carry at most two epochs and two bits are enough
  EPOCHS : 4;

  -- protocol rules, each set to the decided behaviour
  HOLD : ROOT;
  PENDING_SAME_CYCLE : true;
  RETIRING_STATE : true;
  DRAIN_AT_COMMIT : false;
  DEFAULT_STAGED : true;

  EMPTY : REGIONS;
  NONE : REGIONS;

  -- the last key to sample a region retired at T does so in T + ROOT - 1
  -- and reads it in stage LAST, so the region is FREE again by T + LAST + 1
  RECLAIM_CYCLES : LAST;

type
  region_t : 0..REGIONS - 1;
  descriptor_t : 0..REGIONS;
  request_t : 0..REGIONS;
  entry_t : 0..SPILL - 1;
  rows_t : 0..ROWS;
  action_t : 0..ACTIONS - 1;
  epoch_t : 0..EPOCHS - 1;
  bank_t : 0..1;
  pre_stage_t : 1..ROOT;
  post_stage_t : ROOT + 1..LAST;
  age_t : 0..RECLAIM_CYCLES;
  argument_t : 0..3;

  command_t : enum { NOP, DESCRIPTOR, LOAD, DISARM, DEFAULT, COMMIT };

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

  apply_t : record
    tree : boolean;
    spill : boolean;
    due : 1..ROOT;
  end;

  design_t : record
    region : array [region_t] of region_entry_t;
    bank : array [bank_t] of descriptor_t;
    select : bank_t;
    armed : boolean;
    spill : array [entry_t] of spill_entry_t;
    default_live : action_t;
    default_shadow : action_t;
    epoch : epoch_t;
    apply : apply_t;
    control_wait : 0..HOLD;
    write : request_t;
    write_wait : age_t;
  end;

  version_t : record
    tree : descriptor_t;
    spill : array [entry_t] of boolean;
    default_action : action_t;
    epoch : epoch_t;
  end;

  pre_key_t : record
    valid : boolean;
    expected : version_t;
  end;

  post_key_t : record
    valid : boolean;
    tree : descriptor_t;
    spill : array [entry_t] of boolean;
    epoch : epoch_t;
  end;

  reference_t : record
    staged_tree : descriptor_t;
    staged_spill : array [entry_t] of boolean;
    staged_default : action_t;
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

-- inputs that the host may offer in this cycle
function inputs_allowed(write_in : request_t;
                        land_in : request_t;
                        command : command_t) : boolean;
begin
  return (write_in = NONE
          | (design.write = NONE & design.region[write_in].pending < ROWS))
         & (land_in = NONE | design.region[land_in].pending > 0)
         & (command = NOP | design.control_wait = 0)
         & (command != COMMIT | isundefined(design.apply.due));
end;

procedure clock(key_in : boolean;
                write_in : request_t;
                land_in : request_t;
                command : command_t;
                argument : argument_t);
var
  now : design_t;
  before : reference_t;
  seen : version_t;
  root_key : post_key_t;
  newest : post_key_t;
  request : request_t;
  accepted : request_t;
  fresh : descriptor_t;
  old : descriptor_t;
  with_tree : boolean;
  with_spill : boolean;
  allowed : boolean;
  next_epoch : epoch_t;
begin
  now := design;
  before := reference;

  -- root sample
  undefine root_key;
  root_key.valid := false;
  if pre[ROOT].valid then
    seen.tree := now.bank[now.select];
    if seen.tree != EMPTY then
      switch now.region[seen.tree].state
      case ACTIVE, RETIRING:
      else
        error "key samples a region that no commit holds";
      endswitch;
    endif;
    for e : entry_t do
      seen.spill[e] := now.spill[e].active;
    end;
    seen.default_action := now.default_live;
    seen.epoch := now.epoch;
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
    root_key.tree := seen.tree;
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
      if before.committed.tree != request then
        error "write refused to a region that is not committed";
      endif;
      design.write := NONE;
      undefine design.write_wait;
    case RETIRING, DRAINING:
      cover "write held one cycle after the commit point"
        now.region[request].state = RETIRING & before.since_commit = 1;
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
  if !isundefined(now.apply.due) then
    if now.apply.due = 1 then
      next_epoch := (now.epoch + 1) % EPOCHS;
      if now.apply.tree then
        old := now.bank[now.select];
        if old != EMPTY & old != now.bank[1 - now.select]
           & !DRAIN_AT_COMMIT then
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
        design.select := 1 - now.select;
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
        now.default_live != now.default_shadow;
      cover "key accepted one cycle before the commit samples the old version"
        root_key.valid & now.apply.tree & root_key.tree = now.bank[now.select];
      if DEFAULT_STAGED then
        design.default_live := now.default_shadow;
      endif;
      design.epoch := next_epoch;
      undefine design.apply;
    else
      design.apply.due := now.apply.due - 1;
    endif;
  endif;

  -- control port
  if before.since_commit < HOLD + 1 then
    reference.since_commit := before.since_commit + 1;
  endif;
  if now.control_wait > 0 then
    design.control_wait := now.control_wait - 1;
  endif;
  switch command
  case DESCRIPTOR:
    cover "descriptor write in the first cycle after the hold"
      before.since_commit = HOLD;
    design.bank[1 - now.select] := argument;
    design.armed := true;
    reference.staged_tree := argument;

  case LOAD:
    if !now.spill[0].active & !now.spill[0].draining then
      if entry_holder(root_key, 0) then
        error "spill entry loaded while a key reads it";
      endif;
      design.spill[0].shadow := true;
      reference.staged_spill[0] := true;
    endif;

  case DISARM:
    cover "disarm of an active entry in the first cycle after the hold"
      now.spill[0].active & before.since_commit = HOLD;
    design.spill[0].shadow := false;
    reference.staged_spill[0] := false;

  case DEFAULT:
    if DEFAULT_STAGED then
      design.default_shadow := argument;
    else
      design.default_live := argument;
    endif;
    reference.staged_default := argument;

  case COMMIT:
    with_tree := argument % 2 = 1;
    with_spill := argument >= 2;
    fresh := now.bank[1 - now.select];
    old := now.bank[now.select];
    allowed := with_tree | with_spill;
    if with_tree then
      if !now.armed then
        allowed := false;
      elsif fresh != EMPTY & fresh != old then
        if now.region[fresh].state != FREE
           | now.region[fresh].pending != 0
           | (PENDING_SAME_CYCLE & accepted = fresh) then
          allowed := false;
        endif;
      endif;
    endif;

    if !allowed then
      cover "row accepted in the commit cycle refuses the commit"
        with_tree & now.armed & fresh != EMPTY & accepted = fresh
        & now.region[fresh].pending = 0;
      cover "held write released in the commit cycle refuses the commit"
        with_tree & now.armed & fresh != EMPTY & accepted = fresh
        & now.write = fresh;
      cover "commit refused while its region drains"
        with_tree & now.armed & fresh != EMPTY
        & now.region[fresh].state = DRAINING;
    else
      cover "key accepted in the commit cycle" key_in;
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
        design.armed := false;
        reference.committed.tree := before.staged_tree;
        undefine reference.staged_tree;
      endif;
      if with_spill then
        reference.committed.spill := before.staged_spill;
      endif;
      reference.committed.default_action := before.staged_default;
      reference.committed.epoch := (before.committed.epoch + 1) % EPOCHS;
      reference.since_commit := 1;

      design.apply.tree := with_tree;
      design.apply.spill := with_spill;
      design.apply.due := ROOT - 1;
      design.control_wait := HOLD - 1;
    endif;
  else
  endswitch;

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
  pre[1].valid := key_in;
  if key_in then
    pre[1].expected := reference.committed;
  endif;
end;

startstate "reset"
begin
  undefine design;
  for r : region_t do
    design.region[r].state := FREE;
    design.region[r].pending := 0;
  end;
  design.bank[0] := EMPTY;
  design.bank[1] := EMPTY;
  design.select := 0;
  design.armed := false;
  for e : entry_t do
    design.spill[e].active := false;
    design.spill[e].shadow := false;
    design.spill[e].draining := false;
  end;
  design.default_live := 0;
  design.default_shadow := 0;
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
  reference.staged_default := 0;
  reference.committed.tree := EMPTY;
  reference.committed.default_action := 0;
  reference.committed.epoch := 0;
  reference.since_commit := HOLD + 1;
  reference.named_count := 0;
end;

ruleset key_in : boolean; write_in : request_t; land_in : request_t do
  rule "clock"
    inputs_allowed(write_in, land_in, NOP)
  ==>
  begin
    clock(key_in, write_in, land_in, NOP, 0);
  end;

  ruleset r : region_t do
    rule "clock, descriptor write"
      inputs_allowed(write_in, land_in, DESCRIPTOR)
    ==>
    begin
      clock(key_in, write_in, land_in, DESCRIPTOR, r);
    end;
  end;

  rule "clock, spill load"
    inputs_allowed(write_in, land_in, LOAD)
  ==>
  begin
    clock(key_in, write_in, land_in, LOAD, 0);
  end;

  rule "clock, spill disarm"
    inputs_allowed(write_in, land_in, DISARM)
  ==>
  begin
    clock(key_in, write_in, land_in, DISARM, 0);
  end;

  ruleset a : action_t do
    rule "clock, default action write"
      inputs_allowed(write_in, land_in, DEFAULT)
    ==>
    begin
      clock(key_in, write_in, land_in, DEFAULT, a);
    end;
  end;

  -- commit argument: bit 0 names the tree, bit 1 sets the spill flag
  ruleset argument : argument_t do
    rule "clock, commit"
      inputs_allowed(write_in, land_in, COMMIT)
    ==>
    begin
      clock(key_in, write_in, land_in, COMMIT, argument);
    end;
  end;
end;
