const
  REGIONS : 2;
  ROWS : 1;

  -- image writes that may pass a waiting scrub entry (15 in the design)
  TURN : 2;

  -- protocol rules, each set to the decided behaviour
  PENDING_SAME_CYCLE : true;
  RETIRING_STATE : true;
  COMMIT_COUNTS_SENT : true;
  B_AFTER_COUNT : true;
  DISCARD_RELEASES : true;
  BOUNDS_SAME_CYCLE : true;
  SCRUB_TURN : true;
  WRITE_BACK_DROP : true;

  EMPTY : REGIONS;
  NONE : REGIONS;

type
  region_t : 0..REGIONS - 1;
  descriptor_t : 0..REGIONS;
  request_t : 0..REGIONS;
  rows_t : 0..ROWS;
  bank_t : 0..1;
  turn_t : 0..TURN;

  -- 0 none, then a whole row and a partial-strobe row for each region
  finish_t : 0..2 * REGIONS;

  -- 0 no free cycle, 1 free, 2 free with the other outcome: a scrub read
  -- that finds a corrected error, or an image row on the scrub entry's row
  free_t : 0..2;

  command_t : enum { NOP, DESCRIPTOR, COMMIT, BOUNDS };

  region_state_t : enum { FREE, ACTIVE, RETIRING, DRAINING };

  -- a row accepted in a, last beat in f, head register from h, slot write in w:
  -- ASSEMBLING a+1..f, FINISHED f+1..h-1, BUS h, TREE h+1, INPUT h+2,
  -- SLOT h+3..w, STATUS w+1, REPORT w+2, LANDED w+3, COUNTED w+4
  row_stage_t : enum { IDLE, ASSEMBLING, FINISHED, BUS, TREE, INPUT, SLOT,
                       STATUS, REPORT, LANDED, COUNTED, DISCARDED };

  scrub_stage_t : enum { SCRUB_EMPTY, SCRUB_READ, SCRUB_WRITE_BACK };

  region_entry_t : record
    state : region_state_t;
    pending : rows_t;
    burst : boolean;
    bounds : boolean;
  end;

  row_t : record
    stage : row_stage_t;
    bounds : boolean;
  end;

  scrub_entry_t : record
    stage : scrub_stage_t;
    stale : boolean;
    passed : turn_t;
  end;

  design_t : record
    region : array [region_t] of region_entry_t;
    bank : array [bank_t] of descriptor_t;
    select : bank_t;
    armed : boolean;
    apply_due : boolean;
    control_wait : boolean;
    write : request_t;
    row : array [region_t] of row_t;
    scrub : scrub_entry_t;
  end;

  reference_t : record
    committed : descriptor_t;
    answered : array [region_t] of boolean;
  end;

var
  design : design_t;
  reference : reference_t;

-- rows between the head register and the head's copy of their report
function holds_credit(row : row_t) : boolean;
begin
  switch row.stage
  case BUS, TREE, INPUT, SLOT, STATUS, REPORT:
    return true;
  else
    return false;
  endswitch;
end;

function credit_free(state : design_t) : boolean;
begin
  for r : region_t do
    if holds_credit(state.row[r]) then
      return false;
    endif;
  end;
  return true;
end;

-- the pending view that commits and bounds writes read
function counted(state : design_t; r : region_t; sent : boolean) : boolean;
begin
  if sent then
    return state.region[r].pending > 0;
  endif;
  switch state.row[r].stage
  case ASSEMBLING, FINISHED, DISCARDED:
    return true;
  else
    return false;
  endswitch;
end;

function finish_region(finish_in : finish_t) : region_t;
begin
  return (finish_in - 1) % REGIONS;
end;

function slot_row(state : design_t) : request_t;
begin
  for r : region_t do
    if state.row[r].stage = SLOT then
      return r;
    endif;
  end;
  return NONE;
end;

-- inputs that the host, the scrubber and the key pipeline may offer
function inputs_allowed(write_in : request_t;
                        finish_in : finish_t;
                        free_in : free_t;
                        scrub_in : boolean;
                        drain_in : boolean;
                        command : command_t) : boolean;
var
  r : region_t;
  draining : boolean;
  image_write : boolean;
begin
  if finish_in != 0 then
    -- WREADY stays low while the finished-row register cannot be emptied
    r := finish_region(finish_in);
    if design.row[r].stage != ASSEMBLING then
      return false;
    endif;
    if design.row[1 - r].stage = FINISHED & !credit_free(design) then
      return false;
    endif;
  endif;

  -- a free cycle only matters to a full entry, the outcome only to a
  -- scrub read or to an image write that may meet the scrub entry's row
  if free_in != 0 & slot_row(design) = NONE
     & design.scrub.stage = SCRUB_EMPTY then
    return false;
  endif;
  if free_in = 2 then
    image_write := slot_row(design) != NONE
                   & !(SCRUB_TURN & design.scrub.stage != SCRUB_EMPTY
                       & design.scrub.passed = TURN);
    if image_write & design.scrub.stage != SCRUB_WRITE_BACK then
      return false;
    endif;
    if !image_write & design.scrub.stage != SCRUB_READ then
      return false;
    endif;
  endif;

  -- the scrubber holds one credit and sends only into an empty entry
  if scrub_in & design.scrub.stage != SCRUB_EMPTY then
    return false;
  endif;

  draining := false;
  for q : region_t do
    if design.region[q].state = DRAINING then
      draining := true;
    endif;
  end;
  if drain_in & !draining then
    return false;
  endif;

  return (write_in = NONE
          | (design.write = NONE & design.region[write_in].pending < ROWS))
         & (command = NOP | !design.control_wait)
         & (command != COMMIT | !design.apply_due);
end;

procedure clock(write_in : request_t;
                finish_in : finish_t;
                free_in : free_t;
                scrub_in : boolean;
                drain_in : boolean;
                command : command_t;
                argument : request_t);
var
  now : design_t;
  before : reference_t;
  request : request_t;
  accepted : request_t;
  landing : request_t;
  fresh : descriptor_t;
  old : descriptor_t;
  allowed : boolean;
  credit : boolean;
  released : boolean;
  waiting : boolean;
begin
  now := design;
  before := reference;

  -- every region counts exactly the row it has in flight
  for r : region_t do
    if now.row[r].stage = IDLE & now.region[r].pending > 0 then
      error "region counts a row that is no longer in flight";
    endif;
    if now.row[r].stage != IDLE & now.region[r].pending = 0 then
      error "row in flight that its region does not count";
    endif;
    reference.answered[r] := false;
  end;

  -- drain at any time, the commit pipeline model bounds it
  if drain_in then
    for r : region_t do
      if now.region[r].state = DRAINING then
        design.region[r].state := FREE;
      endif;
    end;
  endif;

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
    case ACTIVE:
      if before.committed != request then
        error "write refused to a region that is not committed";
      endif;
      design.write := NONE;
    case RETIRING, DRAINING:
      cover "write held on a retiring region"
        now.region[request].state = RETIRING;
      design.write := request;
    endswitch;
  endif;

  -- write response, in the cycle the burst count reads zero
  for r : region_t do
    if now.region[r].burst
       & (now.region[r].pending = 0
          | (!B_AFTER_COUNT & now.row[r].stage = LANDED)) then
      design.region[r].burst := false;
      reference.answered[r] := true;
    endif;
  end;

  -- slot: the image entry first, the scrub entry after TURN image writes
  landing := NONE;
  waiting := now.scrub.stage != SCRUB_EMPTY;
  if free_in != 0 then
    if slot_row(now) != NONE
       & !(SCRUB_TURN & waiting & now.scrub.passed = TURN) then
      landing := slot_row(now);
      if waiting then
        if now.scrub.passed = TURN then
          error "scrub entry passed over after its turn";
        endif;
        design.scrub.passed := now.scrub.passed + 1;
      endif;
      if now.scrub.stage = SCRUB_WRITE_BACK & free_in = 2 then
        design.scrub.stale := true;
      endif;
    elsif now.scrub.stage = SCRUB_READ then
      cover "scrub read takes its turn after image writes"
        now.scrub.passed = TURN;
      if free_in = 2 then
        design.scrub.stage := SCRUB_WRITE_BACK;
        design.scrub.stale := false;
        design.scrub.passed := 0;
      else
        undefine design.scrub;
        design.scrub.stage := SCRUB_EMPTY;
      endif;
    elsif now.scrub.stage = SCRUB_WRITE_BACK then
      cover "write-back takes its turn after image writes"
        now.scrub.passed = TURN;
      cover "write-back dropped after an image row on its row"
        now.scrub.stale;
      if now.scrub.stale & !WRITE_BACK_DROP then
        error "scrub write-back overwrites a newer image row";
      endif;
      undefine design.scrub;
      design.scrub.stage := SCRUB_EMPTY;
    endif;
  endif;
  if scrub_in then
    design.scrub.stage := SCRUB_READ;
    design.scrub.passed := 0;
  endif;

  -- maintenance network, one register a cycle
  credit := credit_free(now);
  for r : region_t do
    released := false;
    switch now.row[r].stage
    case IDLE:
    case ASSEMBLING:
      if finish_in != 0 & finish_region(finish_in) = r then
        if finish_in > REGIONS then
          design.row[r].stage := DISCARDED;
        else
          design.row[r].stage := FINISHED;
        endif;
      endif;
    case FINISHED:
      if credit then
        cover "row sent in the cycle its credit comes back"
          now.row[1 - r].stage = LANDED;
        design.row[r].stage := BUS;
      endif;
    case BUS:
      design.row[r].stage := TREE;
    case TREE:
      design.row[r].stage := INPUT;
    case INPUT:
      design.row[r].stage := SLOT;
    case SLOT:
      if landing = r then
        if now.region[r].state != FREE then
          error "row lands in a region that is not free";
        endif;
        if now.row[r].bounds != now.region[r].bounds then
          error "row lands outside the bounds it was accepted for";
        endif;
        design.row[r].stage := STATUS;
      endif;
    case STATUS:
      design.row[r].stage := REPORT;
    case REPORT:
      design.row[r].stage := LANDED;
    case LANDED:
      design.row[r].stage := COUNTED;
    case COUNTED:
      released := true;
    case DISCARDED:
      cover "partial-strobe row releases its region" DISCARD_RELEASES;
      released := DISCARD_RELEASES;
      design.row[r].stage := IDLE;
      undefine design.row[r].bounds;
    endswitch;

    if released then
      design.row[r].stage := IDLE;
      undefine design.row[r].bounds;
    endif;
    if accepted = r then
      if now.row[r].stage != IDLE then
        error "second row accepted for one region";
      endif;
      design.row[r].stage := ASSEMBLING;
      design.row[r].bounds := now.region[r].bounds;
      design.region[r].burst := true;
    endif;
    if accepted = r & !released then
      design.region[r].pending := now.region[r].pending + 1;
    elsif accepted != r & released then
      design.region[r].pending := now.region[r].pending - 1;
    endif;
  end;

  -- commit reaches the root
  if now.apply_due then
    old := now.bank[now.select];
    if old != EMPTY & old != now.bank[1 - now.select] then
      if RETIRING_STATE then
        if now.region[old].state != RETIRING then
          error "old region in an unexpected state at the root";
        endif;
        design.region[old].state := DRAINING;
      else
        if now.region[old].state != ACTIVE then
          error "old region in an unexpected state at the root";
        endif;
        design.region[old].state := DRAINING;
      endif;
    endif;
    design.select := 1 - now.select;
    design.apply_due := false;
  endif;

  -- control port
  design.control_wait := false;
  switch command
  case DESCRIPTOR:
    design.bank[1 - now.select] := argument;
    design.armed := true;

  case COMMIT:
    fresh := now.bank[1 - now.select];
    old := now.bank[now.select];
    allowed := now.armed;
    if allowed & fresh != EMPTY & fresh != old then
      if now.region[fresh].state != FREE
         | counted(now, fresh, COMMIT_COUNTS_SENT)
         | (PENDING_SAME_CYCLE & accepted = fresh) then
        allowed := false;
      endif;
      if !allowed & now.region[fresh].state = FREE & counted(now, fresh, COMMIT_COUNTS_SENT)
         & !now.region[fresh].burst & accepted != fresh then
        error "commit refused for rows of a burst already answered";
      endif;
      if !allowed & now.region[fresh].state = FREE & accepted != fresh then
        cover "row in assembly refuses the commit"
          now.row[fresh].stage = ASSEMBLING | now.row[fresh].stage = FINISHED;
        cover "row on the bus refuses the commit"
          now.row[fresh].stage = BUS | now.row[fresh].stage = TREE
          | now.row[fresh].stage = INPUT;
        cover "row waiting in its slot refuses the commit"
          now.row[fresh].stage = SLOT;
        cover "report on its way back refuses the commit"
          now.row[fresh].stage = STATUS | now.row[fresh].stage = REPORT;
        cover "report in the head's count pipeline refuses the commit"
          now.row[fresh].stage = LANDED | now.row[fresh].stage = COUNTED;
        cover "discarded row refuses the commit until released"
          now.row[fresh].stage = DISCARDED;
      endif;
      cover "row accepted in the commit cycle refuses the commit"
        !allowed & now.region[fresh].state = FREE & !counted(now, fresh, COMMIT_COUNTS_SENT)
        & accepted = fresh;
    endif;

    if allowed then
      if fresh != EMPTY & fresh != old then
        cover "commit in the cycle after the B of its region's burst"
          before.answered[fresh];
        design.region[fresh].state := ACTIVE;
      endif;
      if old != EMPTY & old != fresh & RETIRING_STATE then
        design.region[old].state := RETIRING;
      endif;
      design.armed := false;
      reference.committed := fresh;
      design.apply_due := true;
      design.control_wait := true;
    endif;

  case BOUNDS:
    if now.region[argument].state = FREE & !counted(now, argument, true)
       & !(BOUNDS_SAME_CYCLE & accepted = argument) then
      cover "bounds write while a row of another region is in flight"
        now.row[1 - argument].stage != IDLE;
      design.region[argument].bounds := !now.region[argument].bounds;
    else
      cover "address handshake in its cycle refuses a bounds write"
        now.region[argument].state = FREE & !counted(now, argument, true);
      cover "row on the bus refuses a bounds write"
        now.row[argument].stage = BUS | now.row[argument].stage = TREE
        | now.row[argument].stage = INPUT;
    endif;
  else
  endswitch;
end;

startstate "reset"
begin
  undefine design;
  for r : region_t do
    design.region[r].state := FREE;
    design.region[r].pending := 0;
    design.region[r].burst := false;
    design.region[r].bounds := false;
    design.row[r].stage := IDLE;
  end;
  design.bank[0] := EMPTY;
  design.bank[1] := EMPTY;
  design.select := 0;
  design.armed := false;
  design.apply_due := false;
  design.control_wait := false;
  design.write := NONE;
  design.scrub.stage := SCRUB_EMPTY;

  reference.committed := EMPTY;
  for r : region_t do
    reference.answered[r] := false;
  end;
end;

ruleset write_in : request_t; finish_in : finish_t; free_in : free_t;
        scrub_in : boolean; drain_in : boolean do
  rule "clock"
    inputs_allowed(write_in, finish_in, free_in, scrub_in, drain_in, NOP)
  ==>
  begin
    clock(write_in, finish_in, free_in, scrub_in, drain_in, NOP, 0);
  end;

  rule "clock, commit"
    inputs_allowed(write_in, finish_in, free_in, scrub_in, drain_in, COMMIT)
  ==>
  begin
    clock(write_in, finish_in, free_in, scrub_in, drain_in, COMMIT, 0);
  end;

  ruleset r : region_t do
    rule "clock, descriptor write"
      inputs_allowed(write_in, finish_in, free_in, scrub_in, drain_in,
                     DESCRIPTOR)
    ==>
    begin
      clock(write_in, finish_in, free_in, scrub_in, drain_in, DESCRIPTOR, r);
    end;

    rule "clock, bounds write"
      inputs_allowed(write_in, finish_in, free_in, scrub_in, drain_in, BOUNDS)
    ==>
    begin
      clock(write_in, finish_in, free_in, scrub_in, drain_in, BOUNDS, r);
    end;
  end;
end;
